// Instrument map: turns a decoded message's locate or ticker key into a book instrument.
module hfh_sym #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    parameter type lookup_t = hfh_pkg::lookup_t,
    parameter type dec_t = hfh_pkg::dec_t,
    parameter type upd_t = hfh_pkg::book_upd_t,
    parameter type host_req_t = hfh_pkg::host_req_t,
    parameter type host_rsp_t = hfh_pkg::host_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input  logic    lookup_valid,
    output logic    lookup_ready,
    input  lookup_t lookup,

    input  logic dec_valid,
    output logic dec_ready,
    input  dec_t dec,

    output logic upd_valid,
    input  logic upd_ready,
    output upd_t upd,

    input  logic      host_req_valid,
    output logic      host_req_ready,
    input  host_req_t host_req,
    output logic      host_rsp_valid,
    output host_rsp_t host_rsp,

    output hfh_pkg::stat_inc_t stat_inc
);

  import hfh_pkg::*;

  localparam int unsigned VENUE_IDX_W = clog2_min1(CFG.venues);
  localparam int unsigned LOCATE_W = clog2_min1(CFG.instruments);
  localparam int unsigned MAP_INDEX_W = VENUE_IDX_W + LOCATE_W;
  localparam int unsigned MACRO_DEPTH = 2048;  // deepest macro, so the map is one row of them
  localparam int unsigned ENTRIES_PER_ROW = ((1 << MAP_INDEX_W) / MACRO_DEPTH > 16) ?
      (1 << MAP_INDEX_W) / MACRO_DEPTH : 16;
  localparam int unsigned ENTRY_SLOT_W = $clog2(ENTRIES_PER_ROW);
  localparam int unsigned MAP_ROW_W = MAP_INDEX_W - ENTRY_SLOT_W;
  localparam int unsigned MAP_ROWS = 1 << MAP_ROW_W;
  localparam int unsigned HOST_WAIT_LIMIT = 8;
  localparam int unsigned HOST_WAIT_W = $clog2(HOST_WAIT_LIMIT + 1);
  localparam int unsigned RESULTS = 8;
  localparam int unsigned RESULT_COUNT_W = $clog2(RESULTS + 1);

  // Host address of a map entry: locate in [12:0], venue in [15:13]
  localparam int unsigned HOST_VENUE_LSB = INST_W;

  typedef struct packed {
    logic  valid;
    inst_t instrument;
  } map_entry_t;

  localparam int unsigned ENTRY_W = $bits(map_entry_t);

  typedef logic [MAP_ROW_W-1:0] map_row_addr_t;
  typedef map_entry_t [ENTRIES_PER_ROW-1:0] map_row_t;
  typedef logic [ENTRY_SLOT_W-1:0] entry_slot_t;

  typedef enum logic [1:0] {
    LOOKUP_NONE,   // token, ignored message or out-of-range locate
    LOOKUP_MAP,
    LOOKUP_TICKER
  } lookup_kind_e;

  typedef struct packed {
    logic miss;  // book-bound and not mapped
    inst_t instrument;
  } result_t;

  // RESET INITIALIZATION
  // The map has no reset of its own, so every row is written empty before traffic.
  logic          map_init_busy;
  map_row_addr_t map_init_row;
  logic          ticker_init_busy;
  logic          init_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_init_busy <= 1'b1;
      map_init_row  <= '0;
    end else if (map_init_busy) begin
      map_init_row <= map_init_row + 1'b1;
      if (map_init_row == map_row_addr_t'(MAP_ROWS - 1)) begin
        map_init_busy <= 1'b0;
      end
    end
  end

  assign init_busy = map_init_busy || ticker_init_busy;

  // INPUT CLASSIFICATION
  logic                           in_lookup;
  logic                           in_locate_range;
  lookup_kind_e                   in_kind;
  logic         [MAP_INDEX_W-1:0] in_map_index;

  assign in_lookup = lookup.lookup;
  assign in_locate_range = (lookup.key < KEY_W'(CFG.instruments)) &&
      (32'(lookup.venue) < CFG.venues);
  assign in_map_index = {lookup.venue[VENUE_IDX_W-1:0], lookup.key[LOCATE_W-1:0]};

  always_comb begin
    if (!in_lookup) begin
      in_kind = LOOKUP_NONE;
    end else if (lookup.key_kind == KEY_TICKER) begin
      in_kind = LOOKUP_TICKER;
    end else begin
      in_kind = in_locate_range ? LOOKUP_MAP : LOOKUP_NONE;
    end
  end

  // TABLE READ
  // A key reads its table in the cycle it is taken, straight from the lookup port. It is taken
  // only while the result queue has room for it and for the key still in stage 2, so the reads
  // never wait for the prices, and never in a cycle that a waiting host or engine access forces.
  logic                      s2_valid;
  logic                      lookup_take;
  logic [RESULT_COUNT_W-1:0] result_count;
  logic [RESULT_COUNT_W-1:0] in_flight;
  logic                      map_read;
  logic                      ticker_read;
  logic                      map_force;
  logic                      joined;
  logic                      map_init_busy_next;
  logic                      ticker_init_busy_next;
  logic                      map_force_next;
  logic                      map_write_next;
  logic                      ticker_hold;
  logic                      ticker_hold_next;

  assign lookup_take = lookup_valid && lookup_ready;
  assign map_read = lookup_take && (in_kind == LOOKUP_MAP);
  assign ticker_read = lookup_take && (in_kind == LOOKUP_TICKER);

  // DIRECT MAP PORT
  typedef enum logic [2:0] {
    HOST_IDLE,
    HOST_MAP_READ_ROW,
    HOST_MAP_MODIFY,
    HOST_TICKER_WAIT,
    HOST_DONE
  } host_state_e;

  host_state_e                     host_state;
  host_op_e                        host_op;
  logic          [MAP_INDEX_W-1:0] host_map_index;
  map_entry_t                      host_entry;
  map_entry_t                      write_entry;
  logic          [HOST_WAIT_W-1:0] host_wait;
  logic                            host_want;
  logic                            host_access;
  logic                            host_map_write;
  logic                            map_enable;
  logic                            map_write;
  map_row_addr_t                   map_addr;
  map_row_t                        map_wdata;
  map_row_t                        map_rdata;
  map_entry_t                      selected_entry;

  // A waiting host read takes the port after HOST_WAIT_LIMIT cycles, holding off one lookup
  assign host_want = (host_state == HOST_MAP_READ_ROW);
  assign map_force = host_want && (host_wait == HOST_WAIT_W'(HOST_WAIT_LIMIT));
  assign host_access = host_want && !map_read;
  assign host_map_write = (host_state == HOST_MAP_MODIFY) && (host_op == HOST_MAP_WRITE);

  // lookup_ready is a register loaded with the next value of its terms. A host map access forces
  // its way only after waiting in HOST_MAP_READ_ROW, and a wait starts from zero, so the force
  // follows one refused cycle at HOST_WAIT_LIMIT - 1. A map write follows its row read in the
  // next cycle, while the row is on the macro outputs, so no lookup is taken in that cycle.
  assign in_flight = RESULT_COUNT_W'(lookup_take) + result_count + RESULT_COUNT_W'(s2_valid) -
      RESULT_COUNT_W'(joined);
  assign map_init_busy_next = map_init_busy && (map_init_row != map_row_addr_t'(MAP_ROWS - 1));
  assign map_force_next = host_want && !host_access &&
      (host_wait == HOST_WAIT_W'(HOST_WAIT_LIMIT - 1));
  assign map_write_next = host_access && (host_op == HOST_MAP_WRITE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_ready <= 1'b0;
    end else begin
      lookup_ready <= !map_init_busy_next && !ticker_init_busy_next && !map_force_next &&
          !map_write_next && !ticker_hold_next && (in_flight < RESULT_COUNT_W'(RESULTS));
    end
  end

  // Row write
  // The initialization walk selects every entry of its row and writes zero into each.
  assign map_enable  = map_init_busy || map_read || host_access || host_map_write;
  assign map_write   = map_init_busy || host_map_write;
  assign write_entry = map_init_busy ? '0 : host_entry;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES_PER_ROW; entry++) begin
      map_wdata[entry] = (map_init_busy || (host_map_index[ENTRY_SLOT_W-1:0] == entry_slot_t'(entry))) ?
          write_entry : map_rdata[entry];
    end
  end

  always_comb begin
    if (map_init_busy) begin
      map_addr = map_init_row;
    end else if (map_read) begin
      map_addr = in_map_index[MAP_INDEX_W-1:ENTRY_SLOT_W];
    end else begin
      map_addr = host_map_index[MAP_INDEX_W-1:ENTRY_SLOT_W];
    end
  end

  hfh_ram_sp #(
      .DEPTH(MAP_ROWS),
      .WIDTH(ENTRIES_PER_ROW * ENTRY_W),
      .MUX_BITS(256)  // keeps the full build on one row of 2048-deep macros
  ) u_map (
      .clk   (clk),
      .enable(map_enable),
      .write (map_write),
      .addr  (map_addr),
      .wdata (map_wdata),
      .rdata (map_rdata)
  );

  // TICKER MAP
  logic         ticker_hit;
  inst_t        ticker_instrument;
  logic         ticker_op_valid;
  logic         ticker_op_ready;
  logic         ticker_done;
  host_status_e ticker_status;

  hfh_sym_ticker #(
      .CFG(CFG)
  ) u_ticker (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_busy        (ticker_init_busy),
      .init_busy_next   (ticker_init_busy_next),
      .lookup_valid     (lookup_valid),
      .lookup_ready     (lookup_ready),
      .lookup_read      (ticker_read),
      .lookup_key       (lookup.key),
      .engine_hold      (ticker_hold),
      .engine_hold_next (ticker_hold_next),
      .result_hit       (ticker_hit),
      .result_instrument(ticker_instrument),
      .op_valid         (ticker_op_valid),
      .op_ready         (ticker_op_ready),
      .op_delete        (host_req.op == HOST_TICKER_DELETE),
      .op_key           (host_req.data[KEY_W-1:0]),
      .op_instrument    (host_req.data[KEY_W+:INST_W]),
      .done_valid       (ticker_done),
      .done_status      (ticker_status)
  );

  // HOST ACCESS
  logic host_accept;
  logic host_legal;
  logic host_is_ticker;

  assign host_req_ready = (host_state == HOST_IDLE) && !init_busy && ticker_op_ready;
  assign host_accept = host_req_valid && host_req_ready;
  assign host_is_ticker = host_req.op inside {HOST_TICKER_INSERT, HOST_TICKER_DELETE};
  assign ticker_op_valid = host_accept && host_legal && host_is_ticker;

  logic host_map_legal;

  assign host_map_legal = (host_req.addr[HOST_ADDR_W-1:HOST_VENUE_LSB+VENUE_W] == '0) &&
      (32'(host_req.addr[HOST_VENUE_LSB+:VENUE_W]) < CFG.venues) &&
      (32'(host_req.addr[INST_W-1:0]) < CFG.instruments);

  always_comb begin
    unique case (host_req.op)
      HOST_MAP_READ: host_legal = host_map_legal;
      HOST_MAP_WRITE:
      host_legal = host_map_legal && (32'(host_req.data[INST_W-1:0]) < CFG.instruments);
      HOST_TICKER_INSERT: host_legal = (32'(host_req.data[KEY_W+:INST_W]) < CFG.instruments);
      HOST_TICKER_DELETE: host_legal = 1'b1;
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
            if (!host_legal) begin
              host_state <= HOST_DONE;
            end else if (host_is_ticker) begin
              host_state <= HOST_TICKER_WAIT;
            end else begin
              host_state <= HOST_MAP_READ_ROW;
            end
          end
        end
        HOST_MAP_READ_ROW: begin
          if (host_access) begin
            host_state <= HOST_MAP_MODIFY;
          end
        end
        HOST_MAP_MODIFY: begin
          host_state <= HOST_DONE;
        end
        HOST_TICKER_WAIT: begin
          if (ticker_done) begin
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
      host_map_index  <= {host_req.addr[HOST_VENUE_LSB+:VENUE_IDX_W], host_req.addr[LOCATE_W-1:0]};
      host_entry      <= map_entry_t'(host_req.data[ENTRY_W-1:0]);
      host_rsp        <= '0;
      host_rsp.status <= host_legal ? HOST_OK : HOST_ERROR;
    end
    if (host_state == HOST_MAP_MODIFY) begin
      host_rsp.data[ENTRY_W-1:0] <= selected_entry;
    end
    if (host_state == HOST_TICKER_WAIT && ticker_done) begin
      host_rsp.status <= ticker_status;
    end
  end

  // STAGE 2: RESULT
  // Table data is valid only in the cycle after the read, and the result goes to the queue then.
  // A host read leaves no map lookup in stage 2, so the host shares the entry select.
  lookup_kind_e s2_kind;
  logic         s2_skip;
  entry_slot_t  s2_entry_slot;
  logic         s2_hit;
  inst_t        s2_instrument;
  result_t      s2_result;

  assign selected_entry = map_rdata[(host_state == HOST_MAP_MODIFY) ?
      host_map_index[ENTRY_SLOT_W-1:0] : s2_entry_slot];

  always_comb begin
    if (s2_kind == LOOKUP_TICKER) begin
      s2_hit        = ticker_hit;
      s2_instrument = ticker_instrument;
    end else begin
      s2_hit        = selected_entry.valid;
      s2_instrument = selected_entry.instrument;
    end
    s2_result.miss       = s2_skip || ((s2_kind != LOOKUP_NONE) && !s2_hit);
    s2_result.instrument = (s2_kind == LOOKUP_NONE) ? '0 : s2_instrument;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= lookup_take;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_take) begin
      s2_kind       <= in_kind;
      s2_skip       <= in_lookup && (in_kind == LOOKUP_NONE);
      s2_entry_slot <= in_map_index[ENTRY_SLOT_W-1:0];
    end
  end

  // RESULT QUEUE
  logic    result_ready;
  logic    result_valid;
  result_t result;

  hfh_fifo #(
      .item_t(result_t),
      .DEPTH (RESULTS)
  ) u_results (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (s2_valid),
      .in_ready (result_ready),
      .in_item  (s2_result),
      .out_valid(result_valid),
      .out_ready(joined),
      .out_item (result),
      .count    (result_count)
  );

  // STAGE 3: PRICES JOIN THEIR INSTRUMENT
  // A message whose key is not mapped leaves as ACT_IGNORE for instrument 0, so the book still
  // counts it as applied but changes no entry.
  logic s3_skip;
  logic s3_advance;
  logic s3_free;
  logic needs_instrument;
  logic join_miss;
  upd_t join_upd;

  assign needs_instrument = !dec.token && (dec.action != ACT_IGNORE);
  assign join_miss        = needs_instrument && result.miss;

  always_comb begin
    join_upd              = '0;
    join_upd.token        = dec.token;
    join_upd.token_kind   = dec.token_kind;
    join_upd.action       = join_miss ? ACT_IGNORE : dec.action;
    join_upd.side         = dec.side;
    join_upd.halted       = dec.halted;
    join_upd.instrument   = (needs_instrument && !result.miss) ? result.instrument : '0;
    join_upd.venue        = dec.venue;
    join_upd.bid_price    = dec.bid_price;
    join_upd.bid_size     = dec.bid_size;
    join_upd.ask_price    = dec.ask_price;
    join_upd.ask_size     = dec.ask_size;
    join_upd.channel      = dec.channel;
    join_upd.origin       = dec.origin;
    join_upd.epoch        = dec.epoch;
    join_upd.every_change = dec.every_change;
    join_upd.seq          = dec.seq;
    join_upd.stamp        = dec.stamp;
  end

  // OUTPUT AND SKID REGISTERS
  // A join that meets a stalled output waits in the skid register, so that dec_ready comes from
  // registers and upd_ready stops at this unit. An unstalled join goes straight to the output.
  logic skid_valid;
  upd_t skid_upd;
  logic skid_skip;

  assign s3_advance = upd_valid && upd_ready;
  assign s3_free    = !upd_valid || upd_ready;
  assign dec_ready  = result_valid && !skid_valid;
  assign joined     = dec_valid && dec_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid  <= 1'b0;
      skid_valid <= 1'b0;
    end else begin
      upd_valid  <= skid_valid || joined || (upd_valid && !upd_ready);
      skid_valid <= skid_valid ? !upd_ready : (joined && !s3_free);
    end
  end

  always_ff @(posedge clk) begin
    if (skid_valid) begin
      if (upd_ready) begin
        upd     <= skid_upd;
        s3_skip <= skid_skip;
      end
    end else if (joined) begin
      if (s3_free) begin
        upd     <= join_upd;
        s3_skip <= join_miss;
      end else begin
        skid_upd  <= join_upd;
        skid_skip <= join_miss;
      end
    end
  end

  // SKIPPED COUNTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_inc <= '0;
    end else begin
      stat_inc.valid <= s3_advance && s3_skip;
      stat_inc.id    <= STAT_ID_W'(CHAN_STAT_BASE + 16 * upd.channel + STAT_CHAN_SKIPPED);
    end
  end

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n)
                   upd_valid && !upd_ready |=> upd_valid && $stable(
      upd
  ))
  else $error("hfh_sym: output changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> upd_valid)
  else $error("hfh_sym: skid register full behind an empty output");
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid && !dec_ready |=> dec_valid)
  else $error("hfh_sym: message withdrawn before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n) lookup_ready == (!init_busy && !map_force &&
                   !host_map_write && !ticker_hold &&
                   (RESULT_COUNT_W'(s2_valid) + result_count < RESULT_COUNT_W'(RESULTS))))
  else $error("hfh_sym: lookup ready register disagrees with its terms");
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid && !lookup_ready |=> lookup_valid)
  else $error("hfh_sym: key withdrawn before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid |-> result_ready)
  else $error("hfh_sym: result queue overrun");
  assert property (@(posedge clk) disable iff (!rst_n)
                   init_busy |-> !lookup_ready && !dec_ready && !host_req_ready)
  else $error("hfh_sym: transfer accepted during initialization");
  assert property (@(posedge clk) disable iff (!rst_n) !(map_read && (host_access || host_map_write)))
  else $error("hfh_sym: map port granted twice");
  assert property (@(posedge clk) disable iff (!rst_n)
                   (host_state == HOST_MAP_MODIFY) |-> s2_kind != LOOKUP_MAP || !s2_valid)
  else $error("hfh_sym: host read and map lookup share the entry select");
  assert property (@(posedge clk) disable iff (!rst_n) host_rsp_valid |=> !host_rsp_valid)
  else $error("hfh_sym: host response longer than one cycle");
  assert property (@(posedge clk) disable iff (!rst_n) host_wait <= HOST_WAIT_W'(HOST_WAIT_LIMIT))
  else $error("hfh_sym: host wait past its limit");
  assert property (@(posedge clk) disable iff (!rst_n)
                   upd_valid && upd.token |-> upd.action == ACT_IGNORE)
  else $error("hfh_sym: token carries an action");
`endif

endmodule
