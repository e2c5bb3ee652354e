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

  // Wire byte 0 is the most significant byte unless the layout is little-endian
  function automatic logic [63:0] assemble(input logic [63:0] bytes, input count_t count,
                                           input logic little_endian);
    logic [63:0] reversed;
    for (int unsigned byte_index = 0; byte_index < 8; byte_index++) begin
      reversed[8*byte_index+:8] = bytes[8*(7-byte_index)+:8];
    end
    if (little_endian) begin
      return bytes;
    end
    return reversed >> {4'(8) - count, 3'b000};
  endfunction

  // Whether the assembled value has a bit at or above WIDTH. It is found on the gathered bytes
  // beside the byte-order shift rather than after it, because it sits on the longest path.
  function automatic logic too_wide(input logic [63:0] bytes, input count_t count,
                                    input logic little_endian, input int unsigned width);
    logic found;
    found = 1'b0;
    for (int unsigned byte_index = 0; byte_index < 8; byte_index++) begin
      for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
        if (little_endian) begin
          if (8 * byte_index + bit_index >= width) begin
            found = found | bytes[8*byte_index+bit_index];
          end
        end else if ((4'(byte_index) < count) &&
                     (8 * (int'(count) - 1 - int'(byte_index)) + int'(bit_index) >= int'(width)))
        begin
          found = found | bytes[8*byte_index+bit_index];
        end
      end
    end
    return found;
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
  type_code_t in_type_code;

  assign in_template = templates[msg.template_id];

  hfh_fld_gather #(
      .BYTES(1)
  ) u_gather_type (
      .window(msg.window),
      .field (clip(in_template.msg_type, msg.window_bytes)),
      .bytes (in_type_code)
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
  logic                          type_read;
  logic                          ram_enable;
  logic                          ram_write;
  row_addr_t                     ram_addr;
  row_addr_t                     host_row_addr;
  row_addr_t                     type_row_addr;
  row_t                          ram_wdata;
  row_t                          ram_rdata;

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

  // GATHER STAGE
  // The message taken last sits here with its window until its key and both slots are gathered.
  // Its first slot is gathered from the input in the cycle it is taken, when the shared price and
  // size gathers are free, and otherwise from the window here in a later cycle. The second slot
  // of a book-bound message is always gathered from here, once the action is known.
  typedef struct packed {
    logic                little_endian;
    field_t              key;
    field_t              side;
    logic [7:0]          side_bid_code;
    field_t              bid_price;
    field_t              bid_size;
    field_t              ask_price;
    field_t              ask_size;
    field_t              halt;
    logic [2:0]          scale;
    key_kind_e           key_kind;
    logic [SLOT_W-1:0]   slot;
    logic                token;
    venue_t              venue;
    logic [TAG_W-1:0]    tag;
    logic [6:0]          window_bytes;
    logic [WINDOW_W-1:0] window;
  } held_t;

  held_t               in_held;
  held_t               w_held;
  logic    [TAG_W-1:0] take_tag;
  logic                w_valid;
  logic                w_fresh;  // table row arrives this cycle
  action_e             w_action_held;
  logic                w_key_pending;
  logic                w_first_done;
  logic                w_second_done;
  action_e             w_action;
  logic                w_book;
  logic                w_first_due;
  logic                w_second_due;
  logic                w_gathers;
  logic                item_room;
  logic                key_room;
  logic                take;
  logic                take_first;
  logic                w_first_emit;
  logic                w_second_emit;
  logic                key_emit;
  logic                ready_held;

  always_comb begin
    in_held               = '0;
    in_held.little_endian = in_template.little_endian;
    in_held.key           = msg.token ? field_t'(0) : in_template.key;
    in_held.side          = in_template.side;
    in_held.side_bid_code = in_template.side_bid_code;
    in_held.bid_price     = in_template.bid_price;
    in_held.bid_size      = in_template.bid_size;
    in_held.ask_price     = in_template.ask_price;
    in_held.ask_size      = in_template.ask_size;
    in_held.halt          = in_template.halt;
    in_held.scale         = in_template.price_scale;
    in_held.key_kind      = msg.token ? KEY_LOCATE : msg.key_kind;
    in_held.slot          = in_type_code[SLOT_W-1:0];
    in_held.token         = msg.token;
    in_held.venue         = msg.token ? venue_t'(0) : msg.venue;
    in_held.tag           = take_tag;
    in_held.window_bytes  = msg.window_bytes;
    in_held.window        = msg.window;
  end

  assign w_action      = w_fresh ? row_action(ram_rdata, w_held.slot) : w_action_held;
  assign w_book        = !w_held.token && (w_action != ACT_IGNORE);
  assign w_first_due   = w_valid && !w_first_done;
  assign w_second_due  = w_valid && w_first_done && !w_second_done && w_book;
  assign w_gathers     = w_first_due || w_second_due;

  assign msg_ready     = ready_held && !init_busy && !host_force;
  assign take          = msg_valid && msg_ready;
  assign take_first    = take && !w_gathers;
  assign w_first_emit  = w_first_due && item_room;
  assign w_second_emit = w_second_due && item_room;
  assign key_emit      = w_valid && w_key_pending && key_room;

  // Work left after this cycle
  logic w_key_left;
  logic w_first_left;
  logic w_second_left;
  logic w_done;

  assign w_key_left    = w_key_pending && !key_emit;
  assign w_first_left  = !w_first_done && !w_first_emit;
  assign w_second_left = w_book && !w_second_done && !w_second_emit;
  assign w_done        = !w_key_left && !w_first_left && !w_second_left;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid       <= 1'b0;
      w_fresh       <= 1'b0;
      w_key_pending <= 1'b0;
      w_first_done  <= 1'b0;
      w_second_done <= 1'b0;
    end else begin
      w_fresh <= type_read;
      if (take) begin
        w_valid       <= 1'b1;
        w_key_pending <= 1'b1;
        w_first_done  <= take_first;
        w_second_done <= 1'b0;
      end else begin
        w_valid       <= w_valid && !w_done;
        w_key_pending <= w_key_left;
        w_first_done  <= w_first_done || w_first_emit;
        w_second_done <= w_second_done || w_second_emit;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      w_held        <= in_held;
      w_action_held <= ACT_IGNORE;
    end else if (w_fresh) begin
      w_action_held <= w_action;
    end
  end

  // SHARED PRICE AND SIZE GATHERS
  // The second slot's size gather reads the field the action needs: the ask size, the side byte
  // or the halt field.
  logic                  price_from_held;
  logic   [         6:0] gather_window_bytes;
  field_t                price_field;
  field_t                size_field;
  logic                  gather_little_endian;
  logic   [        63:0] price_bytes;
  logic   [        63:0] size_bytes;
  price_t                price_value;
  size_t                 size_value;
  logic   [WINDOW_W-1:0] gather_window;

  assign price_from_held = w_gathers;
  assign gather_window = price_from_held ? w_held.window : msg.window;
  assign gather_window_bytes = price_from_held ? w_held.window_bytes : msg.window_bytes;
  assign gather_little_endian = price_from_held ? w_held.little_endian : in_template.little_endian;

  always_comb begin
    if (!price_from_held) begin
      price_field = in_template.bid_price;
      size_field  = in_template.bid_size;
    end else if (w_first_due) begin
      price_field = w_held.bid_price;
      size_field  = w_held.bid_size;
    end else begin
      price_field = w_held.ask_price;
      unique case (w_action)
        ACT_QUOTE2: size_field = w_held.ask_size;
        ACT_HALT:   size_field = w_held.halt;
        default:    size_field = w_held.side;
      endcase
    end
  end

  hfh_fld_gather u_gather_price (
      .window(gather_window),
      .field (clip(price_field, gather_window_bytes)),
      .bytes (price_bytes)
  );

  hfh_fld_gather u_gather_size (
      .window(gather_window),
      .field (clip(size_field, gather_window_bytes)),
      .bytes (size_bytes)
  );

  assign price_value = PRICE_W'(assemble(
      price_bytes, field_count(price_field.bytes), gather_little_endian
  ));
  assign size_value = SIZE_W'(assemble(
      size_bytes, field_count(size_field.bytes), gather_little_endian
  ));

  // SLOT GATHERED THIS CYCLE
  typedef struct packed {
    logic              fresh;  // action comes from the table row in the next cycle
    logic [SLOT_W-1:0] slot;
    item_t             item;
  } entry_t;

  entry_t emit_entry;
  logic   item_emit;

  assign item_emit = take_first || w_first_emit || w_second_emit;

  always_comb begin
    emit_entry = '0;
    emit_entry.fresh = take_first && !msg.token;
    emit_entry.slot = price_from_held ? w_held.slot : in_held.slot;
    emit_entry.item.token = price_from_held ? w_held.token : in_held.token;
    emit_entry.item.tag = price_from_held ? w_held.tag : in_held.tag;
    emit_entry.item.action = price_from_held ? w_action : ACT_IGNORE;
    emit_entry.item.scale = price_from_held ? w_held.scale : in_held.scale;
    emit_entry.item.first = !w_second_due;
    emit_entry.item.last = w_second_due;
    emit_entry.item.price = price_value;
    emit_entry.item.overflow =
        too_wide(price_bytes, field_count(price_field.bytes), gather_little_endian, PRICE_W);
    emit_entry.item.size = too_wide(size_bytes, field_count(size_field.bytes), gather_little_endian,
                                    SIZE_W) ? '1 : size_value;
    emit_entry.item.flag       = (w_action == ACT_HALT) ? (size_bytes != '0) :
        (size_bytes[7:0] == w_held.side_bid_code);
  end

  // SLOT REGISTER AND SKID
  // A slot gathered while the normalizer is full waits in the skid, so msg_ready comes from a
  // flop. A slot's action is settled in the cycle after it was gathered from the input.
  entry_t slot_entry;
  entry_t skid_entry;
  logic   slot_valid;
  logic   skid_valid;
  item_t  slot_item;
  item_t  skid_item;
  logic   slot_free;
  logic   slot_advance;
  logic   norm_free;

  function automatic item_t settle(input entry_t entry, input row_t row);
    item_t   settled;
    action_e action;
    settled = entry.item;
    action = entry.fresh ? row_action(row, entry.slot) : entry.item.action;
    settled.action = action;
    if (entry.item.first) begin
      settled.last  = entry.item.token || (action == ACT_IGNORE);
      settled.first = !settled.last;
    end
    return settled;
  endfunction

  assign slot_item    = settle(slot_entry, ram_rdata);
  assign skid_item    = settle(skid_entry, ram_rdata);
  assign slot_advance = slot_valid && norm_free;
  assign slot_free    = !slot_valid || slot_advance;
  assign item_room    = !skid_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid <= 1'b0;
      skid_valid <= 1'b0;
    end else begin
      if (slot_free) begin
        slot_valid <= skid_valid || item_emit;
        skid_valid <= 1'b0;
      end else if (item_emit) begin
        skid_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (slot_free) begin
      if (skid_valid) begin
        slot_entry <= '{fresh: 1'b0, slot: skid_entry.slot, item: skid_item};
      end else begin
        slot_entry <= emit_entry;
      end
    end else begin
      slot_entry.fresh <= 1'b0;
      slot_entry.item  <= slot_item;
      if (item_emit) begin
        skid_entry <= emit_entry;
      end
    end
    if (skid_valid && !slot_free) begin
      skid_entry.fresh <= 1'b0;
      skid_entry.item  <= skid_item;
    end
  end

  // KEY TO HFH_SYM
  // The key is gathered from the held window in the cycle after the message is taken, when the
  // action that says whether the book needs it has arrived.
  field_t         key_field;
  logic    [63:0] key_bytes;
  lookup_t        key_lookup;
  logic           lookup_free;
  logic           lookup_skid_valid;
  lookup_t        lookup_skid;

  assign key_field = w_held.key;

  hfh_fld_gather u_gather_key (
      .window(w_held.window),
      .field (clip(key_field, w_held.window_bytes)),
      .bytes (key_bytes)
  );

  always_comb begin
    key_lookup = '0;
    key_lookup.lookup = w_book;
    key_lookup.key_kind = w_held.key_kind;
    key_lookup.key = assemble(
      key_bytes,
      field_count(
        key_field.bytes
      ),
      w_held.little_endian && (w_held.key_kind == KEY_LOCATE)
    );
    key_lookup.venue = w_held.venue;
  end

  assign lookup_free = !lookup_valid || lookup_ready;
  assign key_room    = !lookup_skid_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid      <= 1'b0;
      lookup_skid_valid <= 1'b0;
    end else begin
      if (lookup_free) begin
        lookup_valid      <= lookup_skid_valid || key_emit;
        lookup_skid_valid <= 1'b0;
      end else if (key_emit) begin
        lookup_skid_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_free) begin
      lookup <= lookup_skid_valid ? lookup_skid : key_lookup;
    end else if (key_emit) begin
      lookup_skid <= key_lookup;
    end
  end

  // READY
  // A message is taken only when both skids will be empty and the held message has at most its
  // second slot left, so whatever is taken can always leave its slot and key in that cycle or
  // wait in the gather stage.
  logic skid_valid_next;
  logic lookup_skid_valid_next;
  logic w_first_pending_next;

  assign skid_valid_next = slot_free ? 1'b0 : (skid_valid || item_emit);
  assign lookup_skid_valid_next = lookup_free ? 1'b0 : (lookup_skid_valid || key_emit);
  assign w_first_pending_next = take ? !take_first : (w_valid && !w_done && w_first_left);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_held <= 1'b0;
    end else begin
      ready_held <= !skid_valid_next && !lookup_skid_valid_next && !w_first_pending_next;
    end
  end

  // META QUEUE
  // Sequence, stamp and the other fields that only pass through wait in a register file from
  // the cycle the message is taken, and are read for the slot that enters stage 1.
  logic  [TAG_W-1:0] meta_tag;
  meta_t             in_meta;
  meta_t             meta;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_tag <= '0;
    end else if (take) begin
      take_tag <= take_tag + 1'b1;
    end
  end

  always_comb begin
    in_meta              = '0;
    in_meta.token_kind   = msg.token_kind;
    in_meta.venue        = msg.token ? venue_t'(0) : msg.venue;
    in_meta.channel      = msg.channel;
    in_meta.origin       = msg.origin;
    in_meta.epoch        = msg.epoch;
    in_meta.every_change = msg.every_change;
    in_meta.seq          = msg.seq;
    in_meta.stamp        = msg.stamp;
  end

  hfh_ram_rf #(
      .DEPTH(1 << TAG_W),
      .WIDTH($bits(meta_t))
  ) u_meta (
      .write_clk (clk),
      .write     (take),
      .write_addr(take_tag),
      .wdata     (in_meta),
      .read_clk  (clk),
      .read      (1'b1),
      .read_addr (meta_tag),
      .rdata     (meta)
  );

  // NORMALIZER AND OUTPUT
  hfh_fld_norm #(
      .item_t(item_t),
      .dec_t (dec_t)
  ) u_norm (
      .clk       (clk),
      .rst_n     (rst_n),
      .item_valid(slot_advance),
      .item_free (norm_free),
      .item      (slot_item),
      .meta_tag  (meta_tag),
      .meta      (meta),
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
  assert property (@(posedge clk) disable iff (!rst_n) init_busy |-> !msg_ready && !host_req_ready)
  else $error("hfh_fld: transfer accepted during initialization");
  assert property (@(posedge clk) disable iff (!rst_n) !(type_read && host_access))
  else $error("hfh_fld: type table port granted twice");
  assert property (@(posedge clk) disable iff (!rst_n) host_rsp_valid |=> !host_rsp_valid)
  else $error("hfh_fld: host response longer than one cycle");
  assert property (@(posedge clk) disable iff (!rst_n) host_wait <= HOST_WAIT_W'(HOST_WAIT_LIMIT))
  else $error("hfh_fld: host wait past its limit");
  assert property (@(posedge clk) disable iff (!rst_n) take |-> item_room && key_room)
  else $error("hfh_fld: message taken without room for its slot or key");
  assert property (@(posedge clk) disable iff (!rst_n) take && w_valid |-> w_done)
  else $error("hfh_fld: held window overwritten with work left");
  assert property (@(posedge clk) disable iff (!rst_n) item_emit |-> item_room)
  else $error("hfh_fld: slot gathered without room");
`endif

endmodule
