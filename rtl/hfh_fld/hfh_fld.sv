// Message decoder: type lookup, field extraction and decimal price normalization.
module hfh_fld #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    parameter type msg_t = hfh_pkg::msg_t,
    parameter type lookup_t = hfh_pkg::lookup_t,
    parameter type dec_t = hfh_pkg::dec_t,
    parameter type host_req_t = hfh_pkg::host_req_t,
    parameter type host_rsp_t = hfh_pkg::host_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input  logic msg_valid,
    output logic msg_ready,
    input  msg_t msg,

    output logic    lookup_valid,
    input  logic    lookup_ready,
    output lookup_t lookup,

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
  import hfh_fld_pkg::*;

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
  localparam int unsigned WINDOW_POS_W = $clog2(WINDOW_BYTES);
  localparam int unsigned FINE_W = 2;  // shift bits left for stage A
  localparam int unsigned FINE_REACH = (1 << FINE_W) - 1;
  localparam int unsigned KEY_BYTES = KEY_W / 8;
  localparam int unsigned PRICE_BYTES = (PRICE_W + 7) / 8;
  localparam int unsigned SIZE_BYTES = SIZE_W / 8;
  localparam int unsigned KEY_RUN = KEY_BYTES + FINE_REACH;
  localparam int unsigned PRICE_RUN = PRICE_BYTES + FINE_REACH;
  localparam int unsigned SIZE_RUN = SIZE_BYTES + FINE_REACH;

  typedef logic [ROW_ADDR_W-1:0] row_addr_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [TYPE_CODE_W-1:0] type_code_t;
  typedef logic [3:0] count_t;

  function automatic action_e row_action(input row_t row, input logic [SLOT_W-1:0] slot);
    return action_e'(row[ACTION_W*slot+:ACTION_W]);
  endfunction

  function automatic count_t field_count(input logic [3:0] bytes);
    return (bytes > 4'd8) ? 4'd8 : bytes;
  endfunction

  // Bytes at or past the end of the window count as absent
  function automatic field_t clip(input field_t field, input logic [6:0] window_bytes);
    field_t       clipped;
    logic   [7:0] room;
    clipped = field;
    room    = 8'(window_bytes) - field.offset;
    if (field.offset >= 8'(window_bytes)) begin
      clipped.bytes = '0;
    end else if (room < 8'(field_count(field.bytes))) begin
      clipped.bytes = room[3:0];
    end else begin
      clipped.bytes = field_count(field.bytes);
    end
    return clipped;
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

  // INPUT: TYPE BYTE
  // Framing fields of the layout belong to hfh_split
  /* verilator lint_off UNUSEDSIGNAL */
  template_t  in_template;
  /* verilator lint_on UNUSEDSIGNAL */
  field_t     in_type_field;
  type_code_t in_type_byte;
  type_code_t in_type_code;

  assign in_template   = templates[msg.template_id];
  assign in_type_field = clip(in_template.msg_type, msg.window_bytes);

  hfh_fld_gather #(
      .ELEMENT_W(8),
      .COUNT    (1)
  ) u_gather_type (
      .source  (msg.window),
      .shift   (in_type_field.offset[WINDOW_POS_W-1:0]),
      .elements(in_type_byte)
  );

  assign in_type_code = (in_type_field.bytes != '0) ? in_type_byte : '0;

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
  logic                          type_read;
  logic                          ram_enable;
  logic                          ram_write;
  row_addr_t                     ram_addr;
  row_addr_t                     host_row_addr;
  row_addr_t                     type_row_addr;
  row_t                          ram_wdata;
  row_t                          ram_rdata;
  logic                          a_free;

  // A waiting host access takes the port after HOST_WAIT_LIMIT cycles, holding off one message
  assign host_want = (host_state == HOST_READ) || (host_state == HOST_WRITE);
  assign host_force = host_want && (host_wait == HOST_WAIT_W'(HOST_WAIT_LIMIT));
  assign type_read = msg_valid && msg_ready && !msg.token;
  assign host_access = host_want && !type_read;

  assign host_row_addr = {host_addr[TYPE_CODE_W+:TMPL_IDX_W], host_addr[TYPE_CODE_W-1:SLOT_W]};
  assign type_row_addr = {msg.template_id[TMPL_IDX_W-1:0], in_type_code[TYPE_CODE_W-1:SLOT_W]};

  assign ram_enable = init_busy || type_read || host_access;
  assign ram_write = init_busy || (host_access && (host_state == HOST_WRITE));
  assign ram_wdata = init_busy ? '0 : host_row;
  assign ram_addr = init_busy ? init_row : (type_read ? type_row_addr : host_row_addr);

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

  // FIELDS GATHERED FROM THE INPUT
  // Every field is gathered from the input in two steps, because the template select and a whole
  // gather do not both fit in the cycle the message is taken. The first step keeps a few bytes
  // more than the value needs, and the last bytes of shift, the byte order and the mask follow in
  // stage A. The second slot's fields are gathered beside the first slot's,
  // because the action that tells which of them is needed only comes from the table in stage A.
  // Prices keep 40 bits and sizes 24, and only the nonzero flags of the bytes above them are
  // gathered.
  typedef struct packed {
    logic [8*KEY_RUN-1:0] run;
    logic [FINE_W-1:0]    fine;
    logic [KEY_BYTES-1:0] keep;
    logic                 little_endian;
  } key_part_t;

  typedef struct packed {
    logic [8*PRICE_RUN-1:0] run;
    logic [FINE_W-1:0]      fine;
    logic [PRICE_BYTES-1:0] keep;
    logic                   high;
  } price_part_t;

  typedef struct packed {
    logic [8*SIZE_RUN-1:0] run;
    logic [FINE_W-1:0]     fine;
    logic [SIZE_BYTES-1:0] keep;
    logic                  high;
  } size_part_t;

  logic        [WINDOW_BYTES-1:0] window_nonzero;
  key_part_t                      key_part;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           key_high;  // an eight-byte field has no bytes above it
  logic                           bid_price_little_endian;  // the template's order, as in_held
  logic                           bid_size_little_endian;
  logic                           ask_price_little_endian;
  logic                           ask_size_little_endian;
  /* verilator lint_on UNUSEDSIGNAL */
  price_part_t                    bid_price_part;
  price_part_t                    ask_price_part;
  size_part_t                     bid_size_part;
  size_part_t                     ask_size_part;
  field_t                         side_field;
  logic        [             7:0] side_byte;
  field_t                         halt_field;
  logic        [             7:0] halt_flags;
  logic        [             7:0] halt_inside;

  always_comb begin
    for (int unsigned index = 0; index < WINDOW_BYTES; index++) begin
      window_nonzero[index] = |msg.window[8*index+:8];
    end
  end


  hfh_fld_locate #(
      .FIELD (hfh_fld_pkg::FIELD_KEY),
      .BYTES (KEY_BYTES),
      .FINE_W(FINE_W)
  ) u_key (
      .templates    (templates),
      .template_id  (msg.template_id),
      .absent       (msg.token),
      .order_free   (msg.key_kind == KEY_LOCATE),
      .window       (msg.window),
      .nonzero      (window_nonzero),
      .window_bytes (msg.window_bytes),
      .run          (key_part.run),
      .fine         (key_part.fine),
      .keep         (key_part.keep),
      .little_endian(key_part.little_endian),
      .high         (key_high)
  );

  hfh_fld_locate #(
      .FIELD (hfh_fld_pkg::FIELD_BID_PRICE),
      .BYTES (PRICE_BYTES),
      .FINE_W(FINE_W)
  ) u_bid_price (
      .templates    (templates),
      .template_id  (msg.template_id),
      .absent       (1'b0),
      .order_free   (1'b1),
      .window       (msg.window),
      .nonzero      (window_nonzero),
      .window_bytes (msg.window_bytes),
      .run          (bid_price_part.run),
      .fine         (bid_price_part.fine),
      .keep         (bid_price_part.keep),
      .little_endian(bid_price_little_endian),
      .high         (bid_price_part.high)
  );

  hfh_fld_locate #(
      .FIELD (hfh_fld_pkg::FIELD_BID_SIZE),
      .BYTES (SIZE_BYTES),
      .FINE_W(FINE_W)
  ) u_bid_size (
      .templates    (templates),
      .template_id  (msg.template_id),
      .absent       (1'b0),
      .order_free   (1'b1),
      .window       (msg.window),
      .nonzero      (window_nonzero),
      .window_bytes (msg.window_bytes),
      .run          (bid_size_part.run),
      .fine         (bid_size_part.fine),
      .keep         (bid_size_part.keep),
      .little_endian(bid_size_little_endian),
      .high         (bid_size_part.high)
  );

  hfh_fld_locate #(
      .FIELD (hfh_fld_pkg::FIELD_ASK_PRICE),
      .BYTES (PRICE_BYTES),
      .FINE_W(FINE_W)
  ) u_ask_price (
      .templates    (templates),
      .template_id  (msg.template_id),
      .absent       (1'b0),
      .order_free   (1'b1),
      .window       (msg.window),
      .nonzero      (window_nonzero),
      .window_bytes (msg.window_bytes),
      .run          (ask_price_part.run),
      .fine         (ask_price_part.fine),
      .keep         (ask_price_part.keep),
      .little_endian(ask_price_little_endian),
      .high         (ask_price_part.high)
  );

  hfh_fld_locate #(
      .FIELD (hfh_fld_pkg::FIELD_ASK_SIZE),
      .BYTES (SIZE_BYTES),
      .FINE_W(FINE_W)
  ) u_ask_size (
      .templates    (templates),
      .template_id  (msg.template_id),
      .absent       (1'b0),
      .order_free   (1'b1),
      .window       (msg.window),
      .nonzero      (window_nonzero),
      .window_bytes (msg.window_bytes),
      .run          (ask_size_part.run),
      .fine         (ask_size_part.fine),
      .keep         (ask_size_part.keep),
      .little_endian(ask_size_little_endian),
      .high         (ask_size_part.high)
  );

  // Side byte, and the halt field as nonzero flags only
  assign side_field = clip(in_template.side, msg.window_bytes);
  assign halt_field = clip(in_template.halt, msg.window_bytes);

  hfh_fld_gather #(
      .ELEMENT_W(8),
      .COUNT    (1)
  ) u_side (
      .source  (msg.window),
      .shift   (side_field.offset[WINDOW_POS_W-1:0]),
      .elements(side_byte)
  );

  hfh_fld_gather #(
      .ELEMENT_W(1),
      .COUNT    (8)
  ) u_halt (
      .source  (window_nonzero),
      .shift   (halt_field.offset[WINDOW_POS_W-1:0]),
      .elements(halt_flags)
  );

  always_comb begin
    for (int unsigned index = 0; index < 8; index++) begin
      halt_inside[index] = 4'(index) < halt_field.bytes;
    end
  end

  // MESSAGE AS TAKEN
  typedef struct packed {
    meta_t             meta;
    key_kind_e         key_kind;
    key_part_t         key;
    logic [SLOT_W-1:0] slot;
    logic [2:0]        scale;
    logic              little_endian;
    price_part_t       bid_price;
    size_part_t        bid_size;
    price_part_t       ask_price;
    size_part_t        ask_size;
    logic              side_bid;
    logic              halted;
  } held_t;

  held_t in_held;

  always_comb begin
    in_held = '0;
    in_held.meta.token = msg.token;
    in_held.meta.token_kind = msg.token_kind;
    in_held.meta.action = ACT_IGNORE;
    in_held.meta.venue = msg.token ? venue_t'(0) : msg.venue;
    in_held.meta.channel = msg.channel;
    in_held.meta.origin = msg.origin;
    in_held.meta.epoch = msg.epoch;
    in_held.meta.every_change = msg.every_change;
    in_held.meta.seq = msg.seq;
    in_held.meta.stamp = msg.stamp;
    in_held.key_kind = msg.token ? KEY_LOCATE : msg.key_kind;
    in_held.key = key_part;
    in_held.slot = in_type_code[SLOT_W-1:0];
    in_held.scale = in_template.price_scale;
    in_held.little_endian = in_template.little_endian;
    in_held.bid_price = bid_price_part;
    in_held.bid_size = bid_size_part;
    in_held.ask_price = ask_price_part;
    in_held.ask_size = ask_size_part;
    in_held.side_bid = (side_field.bytes != '0 ? side_byte : 8'h00) == in_template.side_bid_code;
    in_held.halted = (halt_flags & halt_inside) != '0;
  end

  // SKID QUEUE
  // Messages taken while stage A is busy wait here, so msg_ready comes from a flop. Under a
  // backlog stage A runs at the book's rate, so a cycle it spends empty costs a book slot, and the
  // second entry lets hfh_split frame ahead where its interleaved sources complete no message.
  // Each entry's table row is caught in the cycle after it is taken.
  localparam int unsigned SKID_DEPTH = 2;

  typedef logic [1:0] skid_count_t;

  logic                         skid_valid;
  skid_count_t                  skid_count;
  logic                         skid_head;
  logic                         skid_tail;
  logic                         skid_fresh;
  logic                         skid_fresh_index;
  action_e     [SKID_DEPTH-1:0] skid_action_held;
  action_e     [SKID_DEPTH-1:0] skid_action;
  held_t       [SKID_DEPTH-1:0] skid;
  logic                         take;
  logic                         take_to_a;
  logic                         skid_to_a;
  logic                         skid_push;

  skid_count_t                  skid_count_next;
  logic                         init_busy_next;
  logic                         host_force_next;

  // msg_ready is a register loaded with the next value of its terms. A host access forces its
  // way only after waiting in HOST_READ or HOST_WRITE, and a wait starts from zero, so the force
  // comes exactly one cycle after a refused access at HOST_WAIT_LIMIT - 1.
  assign skid_count_next = skid_count + skid_count_t'(skid_push) - skid_count_t'(skid_to_a);
  assign init_busy_next = init_busy && (init_row != row_addr_t'(ROWS - 1));
  assign host_force_next = host_want && !host_access &&
      (host_wait == HOST_WAIT_W'(HOST_WAIT_LIMIT - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_ready <= 1'b0;
    end else begin
      msg_ready <= (skid_count_next < skid_count_t'(SKID_DEPTH)) && !init_busy_next &&
          !host_force_next;
    end
  end

  assign skid_valid = skid_count != '0;
  assign take       = msg_valid && msg_ready;
  assign take_to_a  = take && a_free && !skid_valid;
  assign skid_to_a  = skid_valid && a_free;
  assign skid_push  = take && !take_to_a;
  assign skid_tail  = skid_head ^ skid_count[0];

  always_comb begin
    for (int unsigned index = 0; index < SKID_DEPTH; index++) begin
      skid_action[index] = (skid_fresh && skid_fresh_index == 1'(index)) ?
          row_action(ram_rdata, skid[index].slot) : skid_action_held[index];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_count       <= '0;
      skid_head        <= 1'b0;
      skid_fresh       <= 1'b0;
      skid_fresh_index <= 1'b0;
      for (int unsigned index = 0; index < SKID_DEPTH; index++) begin
        skid_action_held[index] <= ACT_IGNORE;
      end
    end else begin
      skid_count <= skid_count_next;
      if (skid_to_a) begin
        skid_head <= !skid_head;
      end
      skid_fresh       <= type_read && skid_push;
      skid_fresh_index <= skid_tail;
      for (int unsigned index = 0; index < SKID_DEPTH; index++) begin
        if (skid_push && skid_tail == 1'(index)) begin
          skid_action_held[index] <= ACT_IGNORE;
        end else begin
          skid_action_held[index] <= skid_action[index];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (skid_push) begin
      skid[skid_tail] <= in_held;
    end
  end

  // STAGE A: FIELDS HELD, ACTION FROM THE TABLE
  // A message stays one cycle, or two when it is bound for the book. The first cycle issues the
  // key to hfh_sym and sends the bid slot to the normalizer, the second sends the ask slot with
  // the side or halt flag. In the first cycle only the slot flags and the lookup flag wait for the
  // action, which comes late from the table.
  logic    a_valid;
  logic    a_phase;  // second cycle of a book-bound message
  logic    a_fresh;  // table row arrives this cycle
  action_e a_action_held;
  held_t   a_held;
  action_e a_action;
  logic    a_book;
  logic    a_last;
  logic    a_load;
  logic    a_emit;
  logic    lookup_free;
  logic    c_free;
  item_t   a_item;

  assign a_action    = a_fresh ? row_action(ram_rdata, a_held.slot) : a_action_held;
  assign a_book      = !a_held.meta.token && (a_action != ACT_IGNORE);
  assign a_last      = !a_book || a_phase;
  assign lookup_free = !lookup_valid || lookup_ready;
  assign a_load      = skid_to_a || take_to_a;
  assign a_emit      = a_valid && c_free && (a_phase || lookup_free);
  assign a_free      = !a_valid || (a_emit && a_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid       <= 1'b0;
      a_phase       <= 1'b0;
      a_fresh       <= 1'b0;
      a_action_held <= ACT_IGNORE;
    end else begin
      if (a_load) begin
        a_action_held <= skid_valid ? skid_action[skid_head] : ACT_IGNORE;
      end else if (a_fresh) begin
        a_action_held <= a_action;
      end
      if (a_load) begin
        a_valid <= 1'b1;
      end else if (a_emit && a_last) begin
        a_valid <= 1'b0;
      end
      if (a_load || (a_emit && a_last)) begin
        a_phase <= 1'b0;
      end else if (a_emit) begin
        a_phase <= 1'b1;
      end
      a_fresh <= type_read && take_to_a;
    end
  end

  always_ff @(posedge clk) begin
    if (a_load) begin
      a_held <= skid_valid ? skid[skid_head] : in_held;
    end
  end

  // SLOT OF THIS CYCLE
  price_part_t                     a_price_part;
  size_part_t                      a_size_part;
  logic        [8*PRICE_BYTES-1:0] a_price_value;
  logic        [ 8*SIZE_BYTES-1:0] a_size_value;
  logic        [        KEY_W-1:0] a_key_value;

  assign a_price_part = a_phase ? a_held.ask_price : a_held.bid_price;
  assign a_size_part  = a_phase ? a_held.ask_size : a_held.bid_size;

  hfh_fld_assemble #(
      .BYTES (PRICE_BYTES),
      .FINE_W(FINE_W)
  ) u_price (
      .run          (a_price_part.run),
      .fine         (a_price_part.fine),
      .keep         (a_price_part.keep),
      .little_endian(a_held.little_endian),
      .value        (a_price_value)
  );

  hfh_fld_assemble #(
      .BYTES (SIZE_BYTES),
      .FINE_W(FINE_W)
  ) u_size (
      .run          (a_size_part.run),
      .fine         (a_size_part.fine),
      .keep         (a_size_part.keep),
      .little_endian(a_held.little_endian),
      .value        (a_size_value)
  );

  hfh_fld_assemble #(
      .BYTES (KEY_BYTES),
      .FINE_W(FINE_W)
  ) u_key_value (
      .run          (a_held.key.run),
      .fine         (a_held.key.fine),
      .keep         (a_held.key.keep),
      .little_endian(a_held.key.little_endian),
      .value        (a_key_value)
  );

  always_comb begin
    a_item             = '0;
    a_item.first       = !a_phase && a_book;
    a_item.last        = a_last;
    a_item.meta        = a_held.meta;
    a_item.meta.action = a_action;
    a_item.scale       = a_held.scale;
    a_item.price       = a_price_value[PRICE_W-1:0];
    a_item.overflow    = a_price_part.high || (a_price_value[8*PRICE_BYTES-1:PRICE_W] != '0);
    a_item.size        = a_size_part.high ? '1 : a_size_value;
    a_item.flag        = (a_action_held == ACT_HALT) ? a_held.halted : a_held.side_bid;
  end

  // KEY TO HFH_SYM
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid <= 1'b0;
    end else if (a_emit && !a_phase) begin
      lookup_valid <= 1'b1;
    end else if (lookup_ready) begin
      lookup_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (a_emit && !a_phase) begin
      lookup.lookup   <= a_book;
      lookup.key_kind <= a_held.key_kind;
      lookup.key      <= a_key_value;
      lookup.venue    <= a_held.meta.venue;
    end
  end

  // NORMALIZER AND OUTPUT
  hfh_fld_norm #(
      .item_t(item_t),
      .dec_t (dec_t)
  ) u_norm (
      .clk       (clk),
      .rst_n     (rst_n),
      .item_valid(a_emit),
      .item_free (c_free),
      .item      (a_item),
      .dec_valid (dec_valid),
      .dec_ready (dec_ready),
      .dec       (dec),
      .stat_inc  (stat_inc)
  );

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n)
                   lookup_valid && !lookup_ready |=> lookup_valid && $stable(
      lookup
  ))
  else $error("hfh_fld: key changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) msg_valid && !msg_ready |=> msg_valid)
  else $error("hfh_fld: message withdrawn before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n)
                   msg_ready == ((skid_count < skid_count_t'(SKID_DEPTH)) && !init_busy &&
                   !host_force))
  else $error("hfh_fld: message ready register disagrees with its terms");
  assert property (@(posedge clk) disable iff (!rst_n) skid_count <= skid_count_t'(SKID_DEPTH))
  else $error("hfh_fld: skid queue overrun");
  assert property (@(posedge clk) disable iff (!rst_n) init_busy |-> !msg_ready && !host_req_ready)
  else $error("hfh_fld: transfer accepted during initialization");
  assert property (@(posedge clk) disable iff (!rst_n) !(type_read && host_access))
  else $error("hfh_fld: type table port granted twice");
  assert property (@(posedge clk) disable iff (!rst_n) host_rsp_valid |=> !host_rsp_valid)
  else $error("hfh_fld: host response longer than one cycle");
  assert property (@(posedge clk) disable iff (!rst_n) host_wait <= HOST_WAIT_W'(HOST_WAIT_LIMIT))
  else $error("hfh_fld: host wait past its limit");
`endif

endmodule
