// Unit testbench of hfh_out: ordering, credits, markers and conflation.
module tb_hfh_out;

  import hfh_pkg::*;

  localparam hfh_cfg_t CFG = HFH_CFG;
  localparam int unsigned WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  logic                                      rec_valid;
  book_rec_t                                 rec;
  logic                                      rec_epoch;
  logic      [             MAX_CHANNELS-1:0] chan_epoch;
  logic                                      rec_credit;
  logic                                      marker_credit;
  logic                                      dirty_push_valid;
  inst_t                                     dirty_push_instrument;
  logic                                      conflate_valid;
  logic                                      reissue_valid;
  logic                                      reissue_ready;
  inst_t                                     reissue_instrument;
  logic      [                 RECORD_W-1:0] m_rec_tdata;
  logic                                      m_rec_tvalid;
  logic                                      m_rec_tready;
  logic                                      outcome_valid;
  logic                                      outcome_ready;
  outcome_t                                  outcome;
  stat_inc_t                                 stat_record;
  stat_inc_t                                 stat_conflated;
  logic      [$clog2(CFG.instruments+1)-1:0] dirty_count;

  hfh_out #(
      .CFG(CFG)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .rec_valid            (rec_valid),
      .rec                  (rec),
      .rec_epoch            (rec_epoch),
      .rec_credit           (rec_credit),
      .marker_credit        (marker_credit),
      .dirty_push_valid     (dirty_push_valid),
      .dirty_push_instrument(dirty_push_instrument),
      .conflate_valid       (conflate_valid),
      .reissue_valid        (reissue_valid),
      .reissue_ready        (reissue_ready),
      .reissue_instrument   (reissue_instrument),
      .m_rec_tdata          (m_rec_tdata),
      .m_rec_tvalid         (m_rec_tvalid),
      .m_rec_tready         (m_rec_tready),
      .outcome_valid        (outcome_valid),
      .outcome_ready        (outcome_ready),
      .outcome              (outcome),
      .chan_epoch           (chan_epoch),
      .stat_record          (stat_record),
      .stat_conflated       (stat_conflated),
      .dirty_count          (dirty_count)
  );

  // SCOREBOARD
  // Records are expected in book order, and each marker after every record the book sent before it
  typedef struct {
    book_rec_t item;
    bit        epoch;
    int        records_before;
  } marker_note_t;

  book_rec_t    expected          [     $];
  marker_note_t markers_expected  [     $];
  longint       record_sent       [     $];  // cycle each expected record left the book
  int           records_sent = 0;
  longint       cycle = 0;
  bit           check_wait = 1'b0;  // a record must leave the cycle after the book sends it
  inst_t       dirty_expected    [     $];
  inst_t       reissue_pending   [     $];
  bit          dirty_set         [inst_t];
  int          errors = 0;
  int          records_seen = 0;
  int          markers_seen = 0;
  int          reissues_seen = 0;
  int          conflations_sent = 0;
  int          conflations_counted = 0;
  int unsigned seed;
  int unsigned sink_hold_percent;
  int unsigned outcome_hold_percent = 20;

  function automatic record_t format(book_rec_t item);
    record_t record;
    record              = '0;
    record.stamp        = item.trigger.stamp;
    record.seq          = item.trigger.seq;
    record.bid_price    = item.view.bid_price;
    record.ask_price    = item.view.ask_price;
    record.bid_size     = item.view.bid_size;
    record.ask_size     = item.view.ask_size;
    record.bid_venues   = item.view.bid_venues;
    record.ask_venues   = item.view.ask_venues;
    record.stale_venues = item.view.stale_venues;
    record.instrument   = 16'(item.instrument);
    record.channel      = 8'(item.trigger.channel);
    record.bid_valid    = item.view.bid_valid;
    record.ask_valid    = item.view.ask_valid;
    record.locked       = item.view.locked;
    record.crossed      = item.view.crossed;
    record.reason       = item.reason;
    return record;
  endfunction

  function automatic book_rec_t random_record(inst_t instrument, reason_e reason);
    book_rec_t item;
    item                   = '0;
    item.instrument        = instrument;
    item.view.bid_price    = {$urandom, $urandom};
    item.view.ask_price    = {$urandom, $urandom};
    item.view.bid_size     = $urandom;
    item.view.ask_size     = $urandom;
    item.view.bid_venues   = 8'($urandom);
    item.view.ask_venues   = 8'($urandom);
    item.view.stale_venues = 8'($urandom);
    item.view.bid_valid    = 1'($urandom);
    item.view.ask_valid    = 1'($urandom);
    item.view.locked       = 1'($urandom);
    item.view.crossed      = 1'($urandom);
    item.trigger.channel   = 6'($urandom);
    item.trigger.seq       = {$urandom, $urandom};
    item.trigger.stamp     = {$urandom, $urandom};
    item.reason            = reason;
    return item;
  endfunction

  function automatic void expect_item(book_rec_t item, bit epoch = 1'b0);
    if (item.marker) begin
      markers_expected.push_back('{item: item, epoch: epoch, records_before: records_sent});
    end else begin
      expected.push_back(item);
      records_sent++;
    end
  endfunction

  // SINKS
  always @(posedge clk) begin
    int records_earlier;  // records taken in earlier cycles
    records_earlier = records_seen;
    cycle <= cycle + 1;
    if (rst_n && rec_valid && !rec.marker) record_sent.push_back(cycle);
    if (rst_n && m_rec_tvalid && m_rec_tready) begin
      book_rec_t want;
      if (expected.size() == 0) begin
        $error("record with nothing expected");
        errors++;
      end else begin
        longint sent;
        sent = record_sent.pop_front();
        want = expected.pop_front();
        if (m_rec_tdata !== format(want)) begin
          $error("record mismatch: instrument %0d", want.instrument);
          errors++;
        end
        if (check_wait && cycle != sent + 1) begin
          $error("record of instrument %0d waited %0d cycles with the sink ready", want.instrument,
                 cycle - sent - 1);
          errors++;
        end
        records_seen++;
      end
    end
    if (rst_n && outcome_valid && outcome_ready) begin
      marker_note_t want;
      if (markers_expected.size() == 0) begin
        $error("outcome with nothing expected");
        errors++;
      end else begin
        want = markers_expected.pop_front();
        if (outcome.channel != want.item.marker_channel || outcome.outcome != want.item.outcome
            || outcome.token_kind != want.item.token_kind
            || chan_epoch[outcome.channel] != want.epoch) begin
          $error("outcome mismatch");
          errors++;
        end
        if (records_earlier < want.records_before) begin
          $error("outcome taken after %0d records, %0d were sent before its marker",
                 records_earlier, want.records_before);
          errors++;
        end
        markers_seen++;
      end
    end
    if (rst_n && stat_conflated.valid) begin
      if (stat_conflated.id != STAT_ID_W'(GLOBAL_STAT_BASE + STAT_CONFLATED)) begin
        $error("conflation counted under id %0d", stat_conflated.id);
        errors++;
      end
      conflations_counted++;
    end
    if (rst_n && reissue_valid && reissue_ready) begin
      if (dirty_expected.size() == 0 || dirty_expected[0] != reissue_instrument) begin
        $error("reissue order: got %0d", reissue_instrument);
        errors++;
      end else begin
        void'(dirty_expected.pop_front());
      end
      reissue_pending.push_back(reissue_instrument);
      reissues_seen++;
    end
  end

  // A reissue offer keeps its instrument until the book takes it
  bit    reissue_waiting = 1'b0;
  inst_t reissue_offered;

  always @(posedge clk) begin
    if (!rst_n) begin
      reissue_waiting <= 1'b0;
    end else begin
      if (reissue_waiting && !(reissue_valid && reissue_instrument == reissue_offered)) begin
        $error("reissue of %0d withdrawn before it was taken", reissue_offered);
        errors++;
      end
      reissue_waiting <= reissue_valid && !reissue_ready;
      reissue_offered <= reissue_instrument;
    end
  end

  always @(negedge clk) begin
    m_rec_tready  <= ($urandom_range(99) >= sink_hold_percent);
    outcome_ready <= ($urandom_range(99) >= outcome_hold_percent);
    reissue_ready <= ($urandom_range(99) >= 30);
  end

  // BOOK MODEL
  // Sends at most one item every other cycle, honouring the registered credits.
  task automatic book_slot(input int unsigned records_wanted, input int unsigned span = 64);
    int sent = 0;
    int pushes = 0;
    while (sent < records_wanted || reissue_pending.size() != 0) begin
      @(negedge clk);
      rec_valid        <= 1'b0;
      dirty_push_valid <= 1'b0;
      conflate_valid   <= 1'b0;
      if (reissue_pending.size() != 0 && $urandom_range(3) == 0) begin
        book_rec_t item = random_record(reissue_pending.pop_front(), REASON_CONFLATED);
        dirty_set.delete(item.instrument);
        rec       <= item;
        rec_valid <= 1'b1;
        expect_item(item);
      end else if (sent < records_wanted) begin
        int unsigned pick = $urandom_range(99);
        inst_t instrument = inst_t'($urandom_range(span - 1));
        if (pick < 5 && marker_credit) begin
          book_rec_t item = '0;
          item.marker         = 1'b1;
          item.marker_channel = 6'($urandom);
          item.outcome        = outcome_e'($urandom_range(2));
          item.token_kind     = token_e'($urandom_range(2));
          rec       <= item;
          rec_valid <= 1'b1;
          begin
            bit epoch = 1'($urandom);
            rec_epoch <= epoch;
            expect_item(item, epoch);
          end
        end else if (rec_credit && !dirty_set.exists(instrument)) begin
          book_rec_t item = random_record(instrument, REASON_UPDATE);
          rec       <= item;
          rec_valid <= 1'b1;
          expect_item(item);
        end else if (!dirty_set.exists(instrument)) begin
          dirty_set[instrument] = 1'b1;
          dirty_push_valid      <= 1'b1;
          dirty_push_instrument <= instrument;
          conflate_valid        <= 1'b1;
          conflations_sent++;
          dirty_expected.push_back(instrument);
          pushes++;
        end else begin
          // Held back again while the instrument is on the dirty list
          conflate_valid <= 1'b1;
          conflations_sent++;
        end
        sent++;
      end
      @(negedge clk);
      rec_valid        <= 1'b0;
      dirty_push_valid <= 1'b0;
      conflate_valid   <= 1'b0;
    end
  endtask

  // As many markers as tokens can be outstanding, behind records held at the sink. The book must
  // never find marker credit withheld here, because it would stop taking messages.
  task automatic held_markers(input int unsigned count);
    for (int unsigned index = 0; index < count; index++) begin
      book_rec_t item = '0;
      bit epoch = 1'($urandom);
      @(negedge clk);
      if (!marker_credit) begin
        $error("marker credit withheld for marker %0d behind a held sink", index);
        errors++;
      end
      item.marker         = 1'b1;
      item.marker_channel = 6'(index);
      item.outcome        = outcome_e'($urandom_range(2));
      rec       <= item;
      rec_valid <= 1'b1;
      rec_epoch <= epoch;
      expect_item(item, epoch);
      @(negedge clk);
      rec_valid <= 1'b0;
    end
  endtask

  // A marker and a record every four cycles with the sink ready and hfh_gap taking no outcome.
  // Each record must leave the cycle after it is sent, and neither credit may fall.
  task automatic marker_burst(input int unsigned count);
    for (int unsigned index = 0; index < count; index++) begin
      book_rec_t item = '0;
      bit epoch = 1'($urandom);
      @(negedge clk);
      if (!marker_credit || !rec_credit) begin
        $error("credit withheld in a marker burst: marker %0d, record %0d", marker_credit,
               rec_credit);
        errors++;
      end
      item.marker         = 1'b1;
      item.marker_channel = 6'(index);
      item.token_kind     = TOKEN_GAP;
      item.outcome        = outcome_e'($urandom_range(2));
      rec       <= item;
      rec_valid <= 1'b1;
      rec_epoch <= epoch;
      expect_item(item, epoch);
      @(negedge clk);
      rec_valid <= 1'b0;
      @(negedge clk);
      item = random_record(inst_t'(index), REASON_UPDATE);
      rec       <= item;
      rec_valid <= 1'b1;
      expect_item(item);
      @(negedge clk);
      rec_valid <= 1'b0;
    end
  endtask

  task automatic drain();
    int guard = 0;
    while ((expected.size() != 0 || markers_expected.size() != 0 || dirty_expected.size() != 0
            || reissue_pending.size() != 0) && guard < 100000) begin
      book_slot(0);
      @(negedge clk);
      guard++;
    end
  endtask

  // SEQUENCE
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n                 = 1'b0;
    rec_valid             = 1'b0;
    rec                   = '0;
    dirty_push_valid      = 1'b0;
    conflate_valid        = 1'b0;
    dirty_push_instrument = '0;
    sink_hold_percent     = 10;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // Free-flowing sink
    book_slot(2000);
    drain();

    // Sink held for long stretches
    sink_hold_percent = 95;
    book_slot(3000);
    sink_hold_percent = 10;
    drain();

    // Sink stopped then released
    sink_hold_percent = 100;
    book_slot(1000);
    sink_hold_percent = 0;
    drain();

    // Markers queued behind a stopped sink
    sink_hold_percent = 100;
    book_slot(40);
    held_markers(18 - markers_expected.size());
    sink_hold_percent = 10;
    drain();

    // Marker burst with the sink ready while hfh_gap takes nothing, then one outcome in eight
    sink_hold_percent = 0;
    outcome_hold_percent = 100;
    repeat (4) @(negedge clk);
    check_wait = 1'b1;
    marker_burst(18);
    outcome_hold_percent = 88;
    drain();
    check_wait = 1'b0;
    outcome_hold_percent = 20;
    sink_hold_percent = 10;

    // Wide spread with the sink stopped, so the dirty FIFO pointers wrap
    sink_hold_percent = 100;
    book_slot(9000, CFG.instruments);
    sink_hold_percent = 5;
    drain();
    sink_hold_percent = 100;
    book_slot(4000, CFG.instruments);
    sink_hold_percent = 5;
    drain();

    if (conflations_counted != conflations_sent || conflations_sent <= reissues_seen) begin
      $error("%0d conflations counted, %0d held back, %0d reissues", conflations_counted,
             conflations_sent, reissues_seen);
      errors++;
    end

    // Reset in mid-traffic, then a record in the first cycle after it
    sink_hold_percent = 50;
    fork
      book_slot(400);
      begin
        repeat (300) @(negedge clk);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    @(negedge clk);
    rec_valid        = 1'b0;
    rec_epoch        = 1'b0;
    dirty_push_valid = 1'b0;
    conflate_valid   = 1'b0;
    expected.delete();
    markers_expected.delete();
    record_sent.delete();
    records_sent = records_seen;
    dirty_expected.delete();
    reissue_pending.delete();
    dirty_set.delete();
    rst_n = 1'b1;
    @(negedge clk);
    if (m_rec_tvalid || outcome_valid || reissue_valid || dirty_count != '0) begin
      $error("state left after reset");
      errors++;
    end
    repeat (2) @(negedge clk);
    sink_hold_percent = 10;
    book_slot(500);
    drain();

    if (expected.size() != 0 || markers_expected.size() != 0 || dirty_expected.size() != 0) begin
      $error("left over: %0d records, %0d markers, %0d dirty", expected.size(),
             markers_expected.size(), dirty_expected.size());
      errors++;
    end
    $display("records %0d markers %0d reissues %0d", records_seen, markers_seen, reissues_seen);
    if (errors == 0 && records_seen > 0 && reissues_seen > 0)
      $display("PASS tb_hfh_out seed %0d", seed);
    else $fatal(1, "FAIL tb_hfh_out seed %0d errors %0d", seed, errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "FAIL tb_hfh_out watchdog");
  end

endmodule
