// One payload port: walker, staging, decisions in packet order, trim and pack.
module hfh_arb_port #(
    parameter int unsigned CHANNELS = 64,
    parameter int unsigned PORT = 0,
    parameter type beat_t = hfh_pkg::pay_beat_t,
    parameter type info_t = hfh_pkg::pkt_info_t
) (
    input logic clk,
    input logic rst_n,

    input  logic  beat_valid,
    output logic  beat_ready,
    input  beat_t beat,
    input  info_t info,        // with the first beat

    input logic           map_write,
    input hfh_pkg::chan_t map_channel,
    input hfh_pkg::tmpl_t map_template,

    input hfh_pkg::template_t templates[hfh_pkg::MAX_TEMPLATES],

    output logic                   head_valid,
    input  logic                   head_ready,
    output hfh_arb_pkg::head_t     head,
    input  logic                   decision_valid,
    input  hfh_arb_pkg::decision_t decision,

    input hfh_arb_pkg::ticket_t serving[CHANNELS],

    output logic                   live_valid,
    input  logic                   live_ready,
    output hfh_arb_pkg::src_beat_t live,

    output logic                     write_valid,
    input  logic                     write_ready,
    output hfh_arb_pkg::write_beat_t write,
    input  logic                     write_done_valid,
    input  hfh_arb_pkg::write_done_t write_done,

    output logic                  end_valid,
    input  logic                  end_ready,
    output hfh_arb_pkg::end_req_t end_req,

    output logic live_due,  // a header waits for its decision or an admitted packet is unfinished

    // Staging overflow rows in the buffer
    output logic                               spill_valid,
    input  logic                               spill_ready,
    output logic [hfh_arb_pkg::ROW_DATA_W-1:0] spill_row,
    output logic                               fetch_valid,
    input  logic                               fetch_ready,
    input  logic                               fetch_done,
    input  logic [hfh_arb_pkg::ROW_DATA_W-1:0] fetch_row
);

  import hfh_pkg::*;
  import hfh_arb_pkg::*;

  localparam int unsigned RECORDS = 12;
  localparam int unsigned RECORD_COUNT_W = $clog2(RECORDS + 1);

  /* verilator lint_off UNUSEDSIGNAL */
  logic                         item_in_valid;
  logic                         item_in_ready;
  item_t                        item_in;
  logic                         item_out_valid;
  logic                         item_out_ready;
  item_t                        item_out;
  logic                         item_next_valid;
  logic                         item_next_ready;
  item_t                        item_next;

  logic                         walk_head_valid;
  logic                         walk_head_ready;
  head_t                        walk_head;

  logic                         pending_in_ready;
  logic                         pending_out_valid;
  head_t                        pending_head;
  logic    [               1:0] pending_count;
  logic                         record_in_valid;
  logic                         record_in_ready;
  packet_t                      record_in;
  logic                         record_out_valid;
  logic                         record_out_ready;
  packet_t                      record_out;
  logic    [RECORD_COUNT_W-1:0] record_count;
  logic                         room;
  logic    [               2:0] owed;
  owing_t                       owing;
  logic    [RECORD_COUNT_W-1:0] live_records;
  logic                         live_end;
  logic                         turn_wait;
  /* verilator lint_on UNUSEDSIGNAL */

  // WALKER
  hfh_arb_walker #(
      .CHANNELS(CHANNELS),
      .DIRECT  (1'b0),
      .beat_t  (beat_t),
      .info_t  (info_t)
  ) u_walker (
      .clk            (clk),
      .rst_n          (rst_n),
      .beat_valid     (beat_valid),
      .beat_ready     (beat_ready),
      .beat           (beat),
      .info           (info),
      .info_limit     (1'b1),
      .direct_template('0),
      .map_write      (map_write),
      .map_channel    (map_channel),
      .map_template   (map_template),
      .templates      (templates),
      .item_valid     (item_in_valid),
      .item_ready     (item_in_ready),
      .item           (item_in),
      .head_valid     (walk_head_valid),
      .head_ready     (walk_head_ready),
      .head           (walk_head)
  );

  // STAGING
  hfh_arb_stage u_staging (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (item_in_valid),
      .in_ready   (item_in_ready),
      .in_item    (item_in),
      .out_valid  (item_out_valid),
      .out_ready  (item_out_ready),
      .out_item   (item_out),
      .next_valid (item_next_valid),
      .next_ready (item_next_ready),
      .next_item  (item_next),
      .spill_valid(spill_valid),
      .spill_ready(spill_ready),
      .spill_row  (spill_row),
      .fetch_valid(fetch_valid),
      .fetch_ready(fetch_ready),
      .fetch_done (fetch_done),
      .fetch_row  (fetch_row)
  );

  // DECISIONS IN PACKET ORDER
  // A header goes to the engine only while its record has a place, so a decision is never refused.
  assign room = (32'(pending_count) + 32'(record_count)) < RECORDS;

  // A packet that takes effect at its end is committed before the next header of the port is
  // decided, so back-to-back packets of one channel see each other in order. Only one such
  // packet is queued at a time, and its header fields wait here for its end operation. A packet
  // stored behind its channel's buffered data was admitted at its header and owes nothing.
  always_ff @(posedge clk) begin
    if (decision_valid && decision.end_kind != END_NONE && decision.end_kind != END_QUEUED) begin
      owing <= '{
          seq: pending_head.seq,
          count: pending_head.count,
          session: pending_head.session
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed <= '0;
    end else begin
      owed <= owed + 3'(decision_valid && decision.end_kind != END_NONE &&
                        decision.end_kind != END_QUEUED) -
          3'(end_valid && end_ready && end_req.kind != END_ABORT && end_req.kind != END_QUEUED);
    end
  end

  // One header is decided at a time per port, after any end operation it may depend on
  assign head_valid      = walk_head_valid && room && (pending_count == '0) && (owed == '0);
  assign head            = walk_head;
  assign walk_head_ready = head_ready && room && (pending_count == '0) && (owed == '0);

  hfh_fifo #(
      .item_t(head_t),
      .DEPTH (2)
  ) u_pending (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (head_valid && head_ready),
      .in_ready (pending_in_ready),
      .in_item  (walk_head),
      .out_valid(pending_out_valid),
      .out_ready(decision_valid),
      .out_item (pending_head),
      .count    (pending_count)
  );

  assign record_in_valid = decision_valid;
  assign record_in = '{
          channel: pending_head.channel,
          line: pending_head.line,
          stamp: pending_head.stamp,
          decision: decision
      };

  hfh_fifo #(
      .item_t(packet_t),
      .DEPTH (RECORDS)
  ) u_records (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (record_in_valid),
      .in_ready (record_in_ready),
      .in_item  (record_in),
      .out_valid(record_out_valid),
      .out_ready(record_out_ready),
      .out_item (record_out),
      .count    (record_count)
  );

  // LIVE PACKETS DUE
  // From the cycle its header is offered to the engine until its last piece, a packet that may
  // go live holds the merge's deferred source to its low credit limit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_records <= '0;
    end else begin
      live_records <= live_records +
          RECORD_COUNT_W'(record_in_valid && record_in.decision.plan == PLAN_LIVE) -
          RECORD_COUNT_W'(live_end);
    end
  end

  // A packet waiting for its channel's turn holds back everything behind it on the port, and its
  // turn comes from another source, so the port is not counted meanwhile.
  assign live_due = !turn_wait &&
      (head_valid || (pending_count != '0) || (live_records != '0));

  // TRIM AND PACK
  hfh_arb_trim #(
      .CHANNELS(CHANNELS),
      .PORT    (PORT)
  ) u_trim (
      .clk             (clk),
      .rst_n           (rst_n),
      .head_valid      (item_out_valid),
      .head_ready      (item_out_ready),
      .head_item       (item_out),
      .next_valid      (item_next_valid),
      .next_ready      (item_next_ready),
      .next_item       (item_next),
      .packet_valid    (record_out_valid),
      .packet_ready    (record_out_ready),
      .packet          (record_out),
      .owing           (owing),
      .serving         (serving),
      .live_valid      (live_valid),
      .live_ready      (live_ready),
      .live            (live),
      .write_valid     (write_valid),
      .write_ready     (write_ready),
      .write           (write),
      .write_done_valid(write_done_valid),
      .write_done      (write_done),
      .end_valid       (end_valid),
      .end_ready       (end_ready),
      .end_req         (end_req),
      .live_end        (live_end),
      .turn_wait       (turn_wait)
  );

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n) decision_valid |-> pending_out_valid)
  else $error("hfh_arb_port: decision without a pending header");
  assert property (@(posedge clk) disable iff (!rst_n) record_in_valid |-> record_in_ready)
  else $error("hfh_arb_port: packet record refused");
  assert property (@(posedge clk) disable iff (!rst_n) head_valid && head_ready |-> pending_in_ready)
  else $error("hfh_arb_port: pending headers overflow");
  assert property (@(posedge clk) disable iff (!rst_n) owed != 3'h7)
  else $error("hfh_arb_port: owed end operations overflow");
  assert property (@(posedge clk) disable iff (!rst_n) live_end |-> live_records != '0)
  else $error("hfh_arb_port: admitted packet ended without its record");
`endif

endmodule
