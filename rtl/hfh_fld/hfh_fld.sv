// Message decoder: type lookup, field extraction and decimal price normalization.
module hfh_fld #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    parameter type msg_t = hfh_pkg::msg_t,
    parameter type dec_t = hfh_pkg::dec_t,
    parameter type host_req_t = hfh_pkg::host_req_t,
    parameter type host_rsp_t = hfh_pkg::host_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input  logic msg_valid,
    output logic msg_ready,
    input  msg_t msg,

    output logic dec_valid,
    input  logic dec_ready,
    output dec_t dec,

    input hfh_pkg::template_t templates[hfh_pkg::MAX_TEMPLATES],

    input  logic      host_req_valid,
    output logic      host_req_ready,
    input  host_req_t host_req,
    output logic      host_rsp_valid,
    output host_rsp_t host_rsp,

    output hfh_pkg::stat_inc_t stat_inc
);

  import hfh_pkg::*;

  localparam int unsigned ACTION_W = $bits(action_e);
  localparam int unsigned CODES_PER_ROW = 8;
  localparam int unsigned SLOT_W = $clog2(CODES_PER_ROW);
  localparam int unsigned TMPL_IDX_W = clog2_min1(CFG.templates);
  localparam int unsigned ROW_ADDR_W = TMPL_IDX_W + TYPE_CODE_W - SLOT_W;
  localparam int unsigned ROWS = 1 << ROW_ADDR_W;
  localparam int unsigned ROW_W = CODES_PER_ROW * ACTION_W;
  localparam int unsigned TYPE_ADDR_W = TMPL_W + TYPE_CODE_W;
  localparam int unsigned HOST_WAIT_LIMIT = 8;
  localparam int unsigned HOST_WAIT_W = $clog2(HOST_WAIT_LIMIT + 1);

  typedef logic [ROW_ADDR_W-1:0] row_addr_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [TYPE_CODE_W-1:0] type_code_t;

  // Wire bytes of one field, first byte in [7:0], and how many of them are used
  typedef struct packed {
    logic [63:0] bytes;
    logic [3:0]  count;
  } gathered_t;

  function automatic action_e row_action(input row_t row, input logic [SLOT_W-1:0] slot);
    return action_e'(row[ACTION_W*slot+:ACTION_W]);
  endfunction

  // Wire byte 0 is the most significant byte unless the layout is little-endian
  function automatic logic [63:0] assemble(input gathered_t field, input logic little_endian);
    logic [63:0] reversed;
    for (int unsigned byte_index = 0; byte_index < 8; byte_index++) begin
      reversed[8*byte_index+:8] = field.bytes[8*(7-byte_index)+:8];
    end
    if (little_endian) begin
      return field.bytes;
    end
    return reversed >> {4'(8) - field.count, 3'b000};
  endfunction

  function automatic logic [3:0] field_count(input logic [3:0] bytes);
    return (bytes > 4'd8) ? 4'd8 : bytes;
  endfunction

  function automatic size_t saturate(input logic [63:0] value);
    return (value[63:SIZE_W] != '0) ? '1 : value[SIZE_W-1:0];
  endfunction

  // RESET INITIALIZATION
  // The type table has no reset of its own, so every row is written to ACT_IGNORE before traffic.
  logic      init_busy;
  row_addr_t init_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy <= 1'b1;
      init_row  <= '0;
    end else if (init_busy) begin
      init_row <= init_row + 1'b1;
      if (init_row == row_addr_t'(ROWS - 1)) begin
        init_busy <= 1'b0;
      end
    end
  end

  // INPUT SELECT
  // Framing fields of the layout and most of the channel configuration belong to other units
  /* verilator lint_off UNUSEDSIGNAL */
  template_t                 in_template;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [WINDOW_W-1:0] in_window;
  type_code_t                in_type_code;

  assign in_template = templates[msg.template_id];

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < WINDOW_BYTES; byte_index++) begin
      in_window[8*byte_index+:8] =
          (7'(byte_index) < msg.window_bytes) ? msg.window[8*byte_index+:8] : 8'h00;
    end
  end

  hfh_fld_gather #(
      .BYTES(1)
  ) u_gather_type (
      .window(in_window),
      .field (in_template.msg_type),
      .bytes (in_type_code)
  );

  // FIELD GATHER
  gathered_t in_bid_price;
  gathered_t in_bid_size;
  gathered_t in_ask_price;
  gathered_t in_ask_size;
  gathered_t in_key;
  logic [63:0] in_halt;
  logic [7:0] in_side;

  assign in_bid_price.count = field_count(in_template.bid_price.bytes);
  assign in_bid_size.count  = field_count(in_template.bid_size.bytes);
  assign in_ask_price.count = field_count(in_template.ask_price.bytes);
  assign in_ask_size.count  = field_count(in_template.ask_size.bytes);
  assign in_key.count       = field_count(in_template.key.bytes);

  hfh_fld_gather u_gather_bid_price (
      .window(in_window),
      .field (in_template.bid_price),
      .bytes (in_bid_price.bytes)
  );

  hfh_fld_gather u_gather_bid_size (
      .window(in_window),
      .field (in_template.bid_size),
      .bytes (in_bid_size.bytes)
  );

  hfh_fld_gather u_gather_ask_price (
      .window(in_window),
      .field (in_template.ask_price),
      .bytes (in_ask_price.bytes)
  );

  hfh_fld_gather u_gather_ask_size (
      .window(in_window),
      .field (in_template.ask_size),
      .bytes (in_ask_size.bytes)
  );

  hfh_fld_gather u_gather_key (
      .window(in_window),
      .field (in_template.key),
      .bytes (in_key.bytes)
  );

  hfh_fld_gather #(
      .BYTES(1)
  ) u_gather_side (
      .window(in_window),
      .field (in_template.side),
      .bytes (in_side)
  );

  hfh_fld_gather u_gather_halt (
      .window(in_window),
      .field (in_template.halt),
      .bytes (in_halt)
  );

  // TYPE TABLE PORT
  typedef enum logic [2:0] {
    HOST_IDLE,
    HOST_READ,
    HOST_CAPTURE,
    HOST_WRITE,
    HOST_DONE
  } host_state_e;

  host_state_e                   host_state;
  host_op_e                      host_op;
  logic        [TYPE_ADDR_W-1:0] host_addr;
  action_e                       host_action;
  row_t                          host_row;
  logic        [HOST_WAIT_W-1:0] host_wait;
  logic                          host_want;
  logic                          host_force;
  logic                          host_access;
  logic                          lookup_read;
  logic                          ram_enable;
  logic                          ram_write;
  row_addr_t                     ram_addr;
  row_addr_t                     host_row_addr;
  row_addr_t                     lookup_row_addr;
  row_t                          ram_wdata;
  row_t                          ram_rdata;
  logic                          a_free;

  // A waiting host access takes the port after HOST_WAIT_LIMIT cycles, holding off one message
  assign host_want = (host_state == HOST_READ) || (host_state == HOST_WRITE);
  assign host_force = host_want && (host_wait == HOST_WAIT_W'(HOST_WAIT_LIMIT));
  assign msg_ready = a_free && !init_busy && !host_force;
  assign lookup_read = msg_valid && msg_ready && !msg.token;
  assign host_access = host_want && !lookup_read;

  assign host_row_addr = {host_addr[TYPE_CODE_W+:TMPL_IDX_W], host_addr[TYPE_CODE_W-1:SLOT_W]};
  assign lookup_row_addr = {msg.template_id[TMPL_IDX_W-1:0], in_type_code[TYPE_CODE_W-1:SLOT_W]};

  assign ram_enable = init_busy || lookup_read || host_access;
  assign ram_write = init_busy || (host_access && (host_state == HOST_WRITE));
  assign ram_wdata = init_busy ? '0 : host_row;
  assign ram_addr = init_busy ? init_row : (lookup_read ? lookup_row_addr : host_row_addr);

  hfh_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(ROW_W)
  ) u_type_table (
      .clk   (clk),
      .enable(ram_enable),
      .write (ram_write),
      .addr  (ram_addr),
      .wdata (ram_wdata),
      .rdata (ram_rdata)
  );

  // HOST ACCESS
  logic host_accept;
  logic host_legal;

  assign host_req_ready = (host_state == HOST_IDLE) && !init_busy;
  assign host_accept    = host_req_valid && host_req_ready;

  always_comb begin
    host_legal = (host_req.addr[HOST_ADDR_W-1:TMPL_IDX_W+TYPE_CODE_W] == '0);
    unique case (host_req.op)
      HOST_TYPE_READ: ;
      HOST_TYPE_WRITE: host_legal = host_legal && (host_req.data[ACTION_W-1:0] <= ACT_HALT);
      default: host_legal = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_state     <= HOST_IDLE;
      host_wait      <= '0;
      host_rsp_valid <= 1'b0;
    end else begin
      host_rsp_valid <= 1'b0;
      if (host_want) begin
        host_wait <= host_access ? '0 : host_wait + 1'b1;
      end
      unique case (host_state)
        HOST_IDLE: begin
          if (host_accept) begin
            host_state <= host_legal ? HOST_READ : HOST_DONE;
          end
        end
        HOST_READ: begin
          if (host_access) begin
            host_state <= HOST_CAPTURE;
          end
        end
        HOST_CAPTURE: begin
          host_state <= (host_op == HOST_TYPE_WRITE) ? HOST_WRITE : HOST_DONE;
        end
        HOST_WRITE: begin
          if (host_access) begin
            host_state <= HOST_DONE;
          end
        end
        default: begin
          host_state     <= HOST_IDLE;
          host_rsp_valid <= 1'b1;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (host_accept) begin
      host_op         <= host_req.op;
      host_addr       <= host_req.addr[TYPE_ADDR_W-1:0];
      host_action     <= action_e'(host_req.data[ACTION_W-1:0]);
      host_rsp        <= '0;
      host_rsp.status <= host_legal ? HOST_OK : HOST_ERROR;
    end
    if (host_state == HOST_CAPTURE) begin
      host_row <= ram_rdata;
      host_row[ACTION_W*host_addr[SLOT_W-1:0]+:ACTION_W] <= host_action;
      host_rsp.data[ACTION_W-1:0] <= row_action(ram_rdata, host_addr[SLOT_W-1:0]);
    end
  end

  // STAGE A: GATHERED BYTES, ACTION FROM THE TABLE
  logic                   a_valid;
  logic                   a_fresh;  // table row arrives this cycle
  action_e                a_action_held;
  logic      [SLOT_W-1:0] a_slot;
  dec_t                   a_meta;
  logic                   a_little_endian;
  logic      [       2:0] a_scale;
  logic      [       7:0] a_side_bid_code;
  gathered_t              a_bid_price;
  gathered_t              a_bid_size;
  gathered_t              a_ask_price;
  gathered_t              a_ask_size;
  gathered_t              a_key;
  logic      [      63:0] a_halt;
  logic      [       7:0] a_side;
  action_e                a_action;
  logic                   b_free;
  logic                   a_load;
  logic                   a_advance;

  assign a_load    = msg_valid && msg_ready;
  assign a_advance = a_valid && b_free;
  assign a_free    = !a_valid || b_free;
  assign a_action  = a_fresh ? row_action(ram_rdata, a_slot) : a_action_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
      a_fresh <= 1'b0;
    end else begin
      if (a_load) begin
        a_valid <= 1'b1;
      end else if (a_advance) begin
        a_valid <= 1'b0;
      end
      a_fresh <= lookup_read;
    end
  end

  always_ff @(posedge clk) begin
    if (a_load) begin
      a_meta            <= '0;
      a_meta.token      <= msg.token;
      a_meta.token_kind <= msg.token_kind;
      a_meta.channel    <= msg.channel;
      a_meta.origin     <= msg.origin;
      a_meta.epoch      <= msg.epoch;
      a_meta.seq        <= msg.seq;
      a_meta.stamp      <= msg.stamp;
      a_meta.every_change <= msg.every_change;
      a_meta.venue        <= msg.token ? venue_t'(0) : msg.venue;
      a_meta.key_kind     <= msg.token ? KEY_LOCATE : msg.key_kind;
      a_action_held     <= ACT_IGNORE;
      a_slot            <= in_type_code[SLOT_W-1:0];
      a_little_endian   <= in_template.little_endian;
      a_scale           <= in_template.price_scale;
      a_side_bid_code   <= in_template.side_bid_code;
      a_bid_price       <= in_bid_price;
      a_bid_size        <= in_bid_size;
      a_ask_price       <= in_ask_price;
      a_ask_size        <= in_ask_size;
      a_key             <= in_key;
      a_halt            <= in_halt;
      a_side            <= in_side;
    end else if (a_fresh) begin
      a_action_held <= a_action;
    end
  end

  // STAGE B: ASSEMBLED VALUES ROUTED BY ACTION
  logic   [63:0] a_bid_price_value;
  logic   [63:0] a_ask_price_value;
  logic   [63:0] a_bid_size_value;
  logic   [63:0] a_ask_size_value;
  side_e         a_side_decoded;
  price_t        a_route_bid_price;
  price_t        a_route_ask_price;
  logic          a_route_bid_overflow;
  logic          a_route_ask_overflow;
  size_t         a_route_bid_size;
  size_t         a_route_ask_size;

  assign a_bid_price_value = assemble(a_bid_price, a_little_endian);
  assign a_ask_price_value = assemble(a_ask_price, a_little_endian);
  assign a_bid_size_value  = assemble(a_bid_size, a_little_endian);
  assign a_ask_size_value  = assemble(a_ask_size, a_little_endian);
  assign a_side_decoded    = (a_side == a_side_bid_code) ? SIDE_BID : SIDE_ASK;

  // A one-sided quote reads the bid fields of the layout and lands on its own side
  always_comb begin
    a_route_bid_price    = '0;
    a_route_ask_price    = '0;
    a_route_bid_overflow = 1'b0;
    a_route_ask_overflow = 1'b0;
    a_route_bid_size     = '0;
    a_route_ask_size     = '0;
    unique case (a_action)
      ACT_QUOTE2: begin
        a_route_bid_price    = a_bid_price_value[PRICE_W-1:0];
        a_route_bid_overflow = (a_bid_price_value[63:PRICE_W] != '0);
        a_route_bid_size     = saturate(a_bid_size_value);
        a_route_ask_price    = a_ask_price_value[PRICE_W-1:0];
        a_route_ask_overflow = (a_ask_price_value[63:PRICE_W] != '0);
        a_route_ask_size     = saturate(a_ask_size_value);
      end
      ACT_QUOTE1: begin
        if (a_side_decoded == SIDE_BID) begin
          a_route_bid_price    = a_bid_price_value[PRICE_W-1:0];
          a_route_bid_overflow = (a_bid_price_value[63:PRICE_W] != '0);
          a_route_bid_size     = saturate(a_bid_size_value);
        end else begin
          a_route_ask_price    = a_bid_price_value[PRICE_W-1:0];
          a_route_ask_overflow = (a_bid_price_value[63:PRICE_W] != '0);
          a_route_ask_size     = saturate(a_bid_size_value);
        end
      end
      default: ;
    endcase
  end

  logic       b_valid;
  dec_t       b_dec;
  logic [2:0] b_scale;
  logic       b_bid_overflow;
  logic       b_ask_overflow;
  logic       c_free;
  logic       b_advance;

  assign b_advance = b_valid && c_free;
  assign b_free    = !b_valid || c_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else if (a_advance) begin
      b_valid <= 1'b1;
    end else if (b_advance) begin
      b_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (a_advance) begin
      b_dec <= a_meta;
      b_dec.action <= a_action;
      b_dec.side <= a_meta.token ? SIDE_BID : a_side_decoded;
      b_dec.halted <= !a_meta.token && (a_halt != '0);
      b_dec.key <= a_meta.token ? '0 : assemble(
          a_key, a_little_endian && (a_meta.key_kind == KEY_LOCATE)
      );
      b_dec.bid_price <= a_route_bid_price;
      b_dec.ask_price <= a_route_ask_price;
      b_dec.bid_size <= a_route_bid_size;
      b_dec.ask_size <= a_route_ask_size;
      b_bid_overflow <= a_route_bid_overflow;
      b_ask_overflow <= a_route_ask_overflow;
      b_scale <= a_scale;
    end
  end

  // STAGES C, D, E: TIMES 10, 100 AND 10,000
  price_t b_bid_scaled;
  price_t b_ask_scaled;
  logic   b_bid_scaled_overflow;
  logic   b_ask_scaled_overflow;

  hfh_fld_scale #(
      .FACTOR(10)
  ) u_scale_10_bid (
      .enable      (b_scale[0]),
      .price_in    (b_dec.bid_price),
      .overflow_in (b_bid_overflow),
      .price_out   (b_bid_scaled),
      .overflow_out(b_bid_scaled_overflow)
  );

  hfh_fld_scale #(
      .FACTOR(10)
  ) u_scale_10_ask (
      .enable      (b_scale[0]),
      .price_in    (b_dec.ask_price),
      .overflow_in (b_ask_overflow),
      .price_out   (b_ask_scaled),
      .overflow_out(b_ask_scaled_overflow)
  );

  logic       c_valid;
  dec_t       c_dec;
  logic [2:1] c_scale;
  logic       c_bid_overflow;
  logic       c_ask_overflow;
  logic       d_free;
  logic       c_advance;

  assign c_advance = c_valid && d_free;
  assign c_free    = !c_valid || d_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid <= 1'b0;
    end else if (b_advance) begin
      c_valid <= 1'b1;
    end else if (c_advance) begin
      c_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (b_advance) begin
      c_dec           <= b_dec;
      c_dec.bid_price <= b_bid_scaled;
      c_dec.ask_price <= b_ask_scaled;
      c_bid_overflow  <= b_bid_scaled_overflow;
      c_ask_overflow  <= b_ask_scaled_overflow;
      c_scale         <= b_scale[2:1];
    end
  end

  price_t c_bid_scaled;
  price_t c_ask_scaled;
  logic   c_bid_scaled_overflow;
  logic   c_ask_scaled_overflow;

  hfh_fld_scale #(
      .FACTOR(100)
  ) u_scale_100_bid (
      .enable      (c_scale[1]),
      .price_in    (c_dec.bid_price),
      .overflow_in (c_bid_overflow),
      .price_out   (c_bid_scaled),
      .overflow_out(c_bid_scaled_overflow)
  );

  hfh_fld_scale #(
      .FACTOR(100)
  ) u_scale_100_ask (
      .enable      (c_scale[1]),
      .price_in    (c_dec.ask_price),
      .overflow_in (c_ask_overflow),
      .price_out   (c_ask_scaled),
      .overflow_out(c_ask_scaled_overflow)
  );

  logic d_valid;
  dec_t d_dec;
  logic d_scale;
  logic d_bid_overflow;
  logic d_ask_overflow;
  logic e_free;
  logic d_advance;

  assign d_advance = d_valid && e_free;
  assign d_free    = !d_valid || e_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid <= 1'b0;
    end else if (c_advance) begin
      d_valid <= 1'b1;
    end else if (d_advance) begin
      d_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (c_advance) begin
      d_dec           <= c_dec;
      d_dec.bid_price <= c_bid_scaled;
      d_dec.ask_price <= c_ask_scaled;
      d_bid_overflow  <= c_bid_scaled_overflow;
      d_ask_overflow  <= c_ask_scaled_overflow;
      d_scale         <= c_scale[2];
    end
  end

  price_t d_bid_scaled;
  price_t d_ask_scaled;
  logic   d_bid_scaled_overflow;
  logic   d_ask_scaled_overflow;
  logic   d_overflow;

  hfh_fld_scale #(
      .FACTOR(10000)
  ) u_scale_10000_bid (
      .enable      (d_scale),
      .price_in    (d_dec.bid_price),
      .overflow_in (d_bid_overflow),
      .price_out   (d_bid_scaled),
      .overflow_out(d_bid_scaled_overflow)
  );

  hfh_fld_scale #(
      .FACTOR(10000)
  ) u_scale_10000_ask (
      .enable      (d_scale),
      .price_in    (d_dec.ask_price),
      .overflow_in (d_ask_overflow),
      .price_out   (d_ask_scaled),
      .overflow_out(d_ask_scaled_overflow)
  );

  assign d_overflow = d_bid_scaled_overflow || d_ask_scaled_overflow;

  // OUTPUT REGISTER
  // A price past 36 bits turns the message into an ignored one with empty sides.
  logic e_skip;
  logic e_advance;

  assign e_advance = dec_valid && dec_ready;
  assign e_free    = !dec_valid || dec_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid <= 1'b0;
    end else if (d_advance) begin
      dec_valid <= 1'b1;
    end else if (e_advance) begin
      dec_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (d_advance) begin
      dec           <= d_dec;
      dec.bid_price <= d_bid_scaled;
      dec.ask_price <= d_ask_scaled;
      e_skip        <= !d_dec.token && (d_overflow || (d_dec.action == ACT_IGNORE));
      if (d_overflow) begin
        dec.action    <= ACT_IGNORE;
        dec.bid_price <= '0;
        dec.ask_price <= '0;
        dec.bid_size  <= '0;
        dec.ask_size  <= '0;
      end
    end
  end

  // SKIPPED COUNTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_inc <= '0;
    end else begin
      stat_inc.valid <= e_advance && e_skip;
      stat_inc.id    <= STAT_ID_W'(CHAN_STAT_BASE + 16 * dec.channel + STAT_CHAN_SKIPPED);
    end
  end

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n)
                   dec_valid && !dec_ready |=> dec_valid && $stable(
      dec
  ))
  else $error("hfh_fld: output changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) msg_valid && !msg_ready |=> msg_valid)
  else $error("hfh_fld: message withdrawn before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n) init_busy |-> !msg_ready && !host_req_ready)
  else $error("hfh_fld: transfer accepted during initialization");
  assert property (@(posedge clk) disable iff (!rst_n) !(lookup_read && host_access))
  else $error("hfh_fld: type table port granted twice");
  assert property (@(posedge clk) disable iff (!rst_n) host_rsp_valid |=> !host_rsp_valid)
  else $error("hfh_fld: host response longer than one cycle");
  assert property (@(posedge clk) disable iff (!rst_n) host_wait <= HOST_WAIT_W'(HOST_WAIT_LIMIT))
  else $error("hfh_fld: host wait past its limit");
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid |-> dec.action <= ACT_HALT)
  else $error("hfh_fld: undefined action leaves the decoder");
`endif

endmodule
