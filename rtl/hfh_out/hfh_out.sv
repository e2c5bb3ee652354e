// Record formatting, skid buffer and conflation through the dirty-instrument FIFO.
module hfh_out #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    parameter type rec_t = hfh_pkg::book_rec_t,
    parameter type outcome_t = hfh_pkg::outcome_t
) (
    input logic clk,
    input logic rst_n,

    // Book records and markers
    input logic rec_valid,
    input rec_t rec,
    input logic rec_epoch,  // with a marker, E[c] after its token
    output logic rec_credit,
    output logic marker_credit,

    // Dirty-instrument pushes from the book
    input logic           dirty_push_valid,
    input hfh_pkg::inst_t dirty_push_instrument,
    input logic           conflate_valid,         // every record held back, dirty or not

    // Reissue requests to the book
    output logic           reissue_valid,
    input  logic           reissue_ready,
    output hfh_pkg::inst_t reissue_instrument,

    // Record stream
    output logic [hfh_pkg::RECORD_W-1:0] m_rec_tdata,
    output logic                         m_rec_tvalid,
    input  logic                         m_rec_tready,

    // Token outcomes to hfh_gap
    output logic                                 outcome_valid,
    input  logic                                 outcome_ready,
    output outcome_t                             outcome,
    output logic     [hfh_pkg::MAX_CHANNELS-1:0] chan_epoch,     // E[c] as of the outcome on offer

    output hfh_pkg::stat_inc_t                                 stat_record,
    output hfh_pkg::stat_inc_t                                 stat_conflated,
    output logic               [$clog2(CFG.instruments+1)-1:0] dirty_count
);

  import hfh_pkg::*;

  localparam int unsigned RECORD_SLOTS = CFG.skid_records + 1;
  localparam int unsigned SLOT_W = $clog2(RECORD_SLOTS + 1);

  // At most 18 tokens are outstanding: 8 in the token table of hfh_gap and 10 whose hole events
  // hfh_arb still holds (8 in its event FIFO, one in its output register and one in the spare).
  // Two more slots cover the credit margin, so marker_credit never falls.
  localparam int unsigned MARKER_SLOTS = 20;
  localparam int unsigned MARK_W = $clog2(MARKER_SLOTS + 1);
  localparam int unsigned MARK_VALUES = 2 ** SLOT_W;

  // RECORD AND MARKER QUEUES
  // Records and markers are queued apart, and a record never waits for a marker. A marker is due
  // once every record that entered before it has left, and hfh_gap takes due markers in book
  // order from the head of the marker queue.
  typedef struct packed {
    inst_t    instrument;
    view_t    view;
    trigger_t trigger;
    reason_e  reason;
  } record_entry_t;

  typedef struct packed {
    outcome_t outcome;
    logic     epoch;
  } marker_t;

  logic                       record_in;
  logic                       record_out;
  logic                       marker_in;
  logic                       marker_out;
  record_entry_t              record_entry;
  record_entry_t              head;
  logic                       head_valid;
  logic          [SLOT_W-1:0] record_count;
  logic                       record_room;
  marker_t                    marker_entry;
  marker_t                    marker_head;
  logic                       marker_valid;
  logic          [MARK_W-1:0] marker_count;
  logic                       marker_room;
  logic          [MARK_W-1:0] due_count;  // markers whose records have all left
  logic          [MARK_W-1:0] due_next;
  logic          [SLOT_W-1:0] records_entered;  // wraps, at most RECORD_SLOTS ahead of records_left
  logic          [SLOT_W-1:0] records_left;

  assign record_in = rec_valid && !rec.marker;
  assign marker_in = rec_valid && rec.marker;
  assign record_out = m_rec_tvalid && m_rec_tready;
  assign marker_out = outcome_valid && outcome_ready;

  assign record_entry = '{
          instrument: rec.instrument,
          view: rec.view,
          trigger: rec.trigger,
          reason: rec.reason
      };

  hfh_out_records #(
      .item_t(record_entry_t),
      .DEPTH (RECORD_SLOTS)
  ) u_records (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (record_in),
      .in_ready (record_room),
      .in_item  (record_entry),
      .out_valid(head_valid),
      .out_ready(record_out),
      .out_item (head),
      .count    (record_count)
  );

  assign marker_entry = '{
          outcome: '{
              channel: rec.marker_channel,
              token_kind: rec.token_kind,
              outcome: rec.outcome
          },
          epoch: rec_epoch
      };

  hfh_fifo #(
      .item_t(marker_t),
      .DEPTH (MARKER_SLOTS),
      .IN_RAM(1'b1)
  ) u_markers (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (marker_in),
      .in_ready (marker_room),
      .in_item  (marker_entry),
      .out_valid(marker_valid),
      .out_ready(marker_out),
      .out_item (marker_head),
      .count    (marker_count)
  );

  // DUE MARKERS
  // A marker's mark is records_entered as it arrives. Waiting markers are counted by mark, and
  // every cycle the whole count at records_left becomes due, so no marker is passed over while
  // another ahead of it is taken. Waiting marks lie between records_left and records_entered,
  // which are fewer than MARK_VALUES apart.
  logic [MARK_W-1:0] waiting[MARK_VALUES];

  assign due_next = due_count + waiting[records_left] - MARK_W'(marker_out);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting <= '{default: '0};
    end else begin
      for (int mark = 0; mark < MARK_VALUES; mark++) begin
        waiting[mark] <= (SLOT_W'(mark) == records_left ? '0 : waiting[mark])
            + MARK_W'(marker_in && SLOT_W'(mark) == records_entered);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records_entered <= '0;
      records_left    <= '0;
      due_count       <= '0;
      outcome_valid   <= 1'b0;
    end else begin
      records_entered <= records_entered + SLOT_W'(record_in);
      records_left    <= records_left + SLOT_W'(record_out);
      due_count       <= due_next;
      outcome_valid   <= (due_next != '0);
    end
  end

  // CREDITS
  // Credits are registered and ask for two free slots, because the book may use one in this cycle or the next.
  logic [SLOT_W-1:0] records_held;
  logic [SLOT_W-1:0] reissues_open;
  logic [MARK_W-1:0] markers_held;
  logic              reissue_issue;
  logic              reissue_answer;
  logic              reissue_waits;
  logic              reissue_held;  // offer made and not yet taken
  logic [  SLOT_W:0] slots_used_next;
  logic [  MARK_W:0] markers_next;

  assign records_held = record_count;
  assign markers_held = marker_count;
  assign reissue_issue = reissue_valid && reissue_ready;
  assign reissue_answer = record_in && (rec.reason == REASON_CONFLATED);
  assign reissue_waits = reissue_valid && !reissue_ready;

  // A waiting offer counts as issued, so no new record credit can take its slot.
  assign slots_used_next = (SLOT_W + 1)'(records_held) + (SLOT_W + 1)'(reissues_open)
      + (SLOT_W + 1)'(record_in) - (SLOT_W + 1)'(record_out)
      + (SLOT_W + 1)'(reissue_issue) - (SLOT_W + 1)'(reissue_answer)
      + (SLOT_W + 1)'(reissue_waits);
  assign markers_next = (MARK_W + 1)'(markers_held) + (MARK_W + 1)'(marker_in)
      - (MARK_W + 1)'(marker_out);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reissues_open <= '0;
      rec_credit    <= 1'b0;
      marker_credit <= 1'b0;
      reissue_held  <= 1'b0;
    end else begin
      reissue_held  <= reissue_waits;
      reissues_open <= reissues_open + SLOT_W'(reissue_issue) - SLOT_W'(reissue_answer);
      rec_credit    <= slots_used_next + 2 <= (SLOT_W + 1)'(RECORD_SLOTS);
      marker_credit <= markers_next + 2 <= (MARK_W + 1)'(MARKER_SLOTS);
    end
  end

  // DIRTY FIFO AND REISSUE
  // A reissue is asked for only with a free slot reserved for its answer, so it never goes dirty
  // again. The offer then stays up until the book takes it, even if records fill the other slots.
  logic                                 dirty_valid;
  logic [$clog2(CFG.instruments+1)-1:0] dirty_fifo_count;
  logic                                 reissue_room;
  logic                                 reissue_offer;
  logic [                     SLOT_W:0] slots_held_next;

  // The room test is a register loaded with the next slot count, so that the offer to the book
  // is no deeper than the FIFO head and two gates.
  assign slots_held_next = (SLOT_W + 1)'(records_held) + (SLOT_W + 1)'(reissues_open)
      + (SLOT_W + 1)'(record_in) - (SLOT_W + 1)'(record_out)
      + (SLOT_W + 1)'(reissue_issue) - (SLOT_W + 1)'(reissue_answer);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reissue_room <= RECORD_SLOTS >= 2;
    end else begin
      reissue_room <= slots_held_next + 2 <= (SLOT_W + 1)'(RECORD_SLOTS);
    end
  end

  assign reissue_offer = reissue_held || reissue_room;

  hfh_out_dirty #(
      .CFG(CFG)
  ) u_dirty (
      .clk            (clk),
      .rst_n          (rst_n),
      .push_valid     (dirty_push_valid),
      .push_instrument(dirty_push_instrument),
      .pop_valid      (dirty_valid),
      .pop_ready      (reissue_ready && reissue_offer),
      .pop_instrument (reissue_instrument),
      .count          (dirty_fifo_count)
  );

  assign reissue_valid = dirty_valid && reissue_offer;
  assign dirty_count   = dirty_fifo_count;

  // RECORD FORMAT
  record_t record;

  always_comb begin
    record              = '0;
    record.stamp        = head.trigger.stamp;
    record.seq          = head.trigger.seq;
    record.bid_price    = head.view.bid_price;
    record.ask_price    = head.view.ask_price;
    record.bid_size     = head.view.bid_size;
    record.ask_size     = head.view.ask_size;
    record.bid_venues   = head.view.bid_venues;
    record.ask_venues   = head.view.ask_venues;
    record.stale_venues = head.view.stale_venues;
    record.instrument   = 16'(head.instrument);
    record.channel      = 8'(head.trigger.channel);
    record.bid_valid    = head.view.bid_valid;
    record.ask_valid    = head.view.ask_valid;
    record.locked       = head.view.locked;
    record.crossed      = head.view.crossed;
    record.reason       = head.reason;
  end

  // OUTPUT STAGE
  // The heads drive the streams directly, so a record leaves the cycle after it is queued.
  assign m_rec_tvalid = head_valid;
  assign m_rec_tdata  = record;
  assign outcome      = marker_head.outcome;

  // CHANNEL EPOCHS
  // The epoch of a channel follows its markers in record order. The marker on offer shows its own
  // epoch at once, so hfh_gap reads the value its token left while it takes the outcome.
  logic [MAX_CHANNELS-1:0] epoch_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_held <= '0;
    end else if (marker_out) begin
      epoch_held[marker_head.outcome.channel] <= marker_head.epoch;
    end
  end

  always_comb begin
    chan_epoch = epoch_held;
    if (outcome_valid) begin
      chan_epoch[marker_head.outcome.channel] = marker_head.epoch;
    end
  end

  // STATISTICS
  // Increments leave a cycle late from registers, so that the sink ready does not run on into
  // the statistics queue.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_record.valid    <= 1'b0;
      stat_conflated.valid <= 1'b0;
    end else begin
      stat_record.valid    <= record_out;
      stat_conflated.valid <= conflate_valid;
    end
  end

  assign stat_record.id    = STAT_ID_W'(GLOBAL_STAT_BASE + STAT_RECORDS);
  assign stat_conflated.id = STAT_ID_W'(GLOBAL_STAT_BASE + STAT_CONFLATED);

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n) record_in |-> record_room)
  else $error("hfh_out: record arrived with the record queue full");
  assert property (@(posedge clk) disable iff (!rst_n) marker_in |-> marker_room)
  else $error("hfh_out: marker arrived with the marker queue full");
  logic [MARK_W+SLOT_W-1:0] waiting_total;

  always_comb begin
    waiting_total = '0;
    for (int mark = 0; mark < MARK_VALUES; mark++) begin
      waiting_total += (MARK_W + SLOT_W)'(waiting[mark]);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   waiting_total + (MARK_W + SLOT_W)'(due_count) == (MARK_W + SLOT_W)'(marker_count))
  else $error("hfh_out: waiting and due markers disagree with the marker queue");
  for (genvar mark = 0; mark < MARK_VALUES; mark++) begin : g_waiting_checks
    assert property (@(posedge clk) disable iff (!rst_n)
                     waiting[mark] != '0 |-> SLOT_W'(SLOT_W'(mark) - records_left) <= record_count)
    else $error("hfh_out: marker waits for more records than are queued");
  end
  assert property (@(posedge clk) disable iff (!rst_n) outcome_valid |-> marker_valid)
  else $error("hfh_out: outcome offered with the marker queue empty");
  assert property (@(posedge clk) disable iff (!rst_n) records_held <= SLOT_W'(RECORD_SLOTS))
  else $error("hfh_out: record slots overrun");
  assert property (@(posedge clk) disable iff (!rst_n) markers_held <= MARK_W'(MARKER_SLOTS))
  else $error("hfh_out: marker slots overrun");
  assert property (@(posedge clk) disable iff (!rst_n) m_rec_tvalid && !m_rec_tready |=> m_rec_tvalid
                   && $stable(
      m_rec_tdata
  ))
  else $error("hfh_out: record changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) outcome_valid && !outcome_ready |=> outcome_valid
                   && $stable(
      outcome
  ))
  else $error("hfh_out: outcome changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) reissue_answer |-> reissues_open != '0)
  else $error("hfh_out: conflated record without an open reissue");
  assert property (@(posedge clk) disable iff (!rst_n) reissue_valid && !reissue_ready |=> reissue_valid
                   && $stable(
      reissue_instrument
  ))
  else $error("hfh_out: reissue withdrawn before it was taken");
`endif

endmodule
