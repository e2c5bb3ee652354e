// Book and sweep unit testbench, checked against a one-operation-at-a-time model.
module tb_hfh_book;

  import hfh_pkg::*;

  // CONFIGURATION
  // A small book so that passes end often and instruments collide in the pipeline
  localparam hfh_cfg_t CFG = '{
      ports: 4,
      channels: 8,
      venues: 8,
      instruments: 32,
      templates: 8,
      seq_bits: 64,
      buffer_bytes: 16384,
      match_entries: 16,
      ticker_slots: 64,
      stash_entries: 8,
      skid_records: 4
  };
  localparam int CHANNELS = CFG.channels;
  localparam int VENUES = CFG.venues;
  localparam int INSTRUMENTS = CFG.instruments;
  localparam int CREDIT_LAG = 5;  // rec_credit is sampled this many cycles after the grant
  localparam int OUTPUT_LAG = 6;  // records, pushes and read responses follow the grant by this
  localparam longint WATCHDOG = 3_000_000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // DUT PORTS
  logic                              upd_valid;
  logic                              upd_ready;
  book_upd_t                         upd;
  logic                              reissue_valid;
  logic                              reissue_ready;
  inst_t                             reissue_instrument;
  logic                              book_read_valid;
  logic                              book_read_ready;
  book_read_req_t                    book_read_req;
  logic                              book_read_done;
  book_read_rsp_t                    book_read_rsp;
  logic                              sweep_valid;
  logic                              sweep_ready;
  sweep_req_t                        sweep;
  logic                              pass_start_valid;
  pass_start_t                       pass_start;
  logic                              pass_end_valid;
  logic                              pass_end_ready;
  chan_t                             pass_end;
  logic           [MAX_CHANNELS-1:0] every_change;
  logic                              rec_credit;
  logic                              marker_credit;
  logic                              rec_valid;
  book_rec_t                         rec;
  logic                              rec_epoch;
  logic                              dirty_push_valid;
  logic                              conflate_valid;
  inst_t                             dirty_push_instrument;
  stat_inc_t                         stat_inc;
  stat_inc_t                         stat_message;
  logic                              init_done;

  hfh_book #(
      .CFG(CFG)
  ) u_book (
      .clk                  (clk),
      .rst_n                (rst_n),
      .upd_valid            (upd_valid),
      .upd_ready            (upd_ready),
      .upd                  (upd),
      .reissue_valid        (reissue_valid),
      .reissue_ready        (reissue_ready),
      .reissue_instrument   (reissue_instrument),
      .book_read_valid      (book_read_valid),
      .book_read_ready      (book_read_ready),
      .book_read_req        (book_read_req),
      .book_read_done       (book_read_done),
      .book_read_rsp        (book_read_rsp),
      .sweep_valid          (sweep_valid),
      .sweep_ready          (sweep_ready),
      .sweep                (sweep),
      .pass_start_valid     (pass_start_valid),
      .pass_start           (pass_start),
      .pass_end_valid       (pass_end_valid),
      .pass_end_ready       (pass_end_ready),
      .pass_end             (pass_end),
      .rec_credit           (rec_credit),
      .marker_credit        (marker_credit),
      .rec_valid            (rec_valid),
      .rec                  (rec),
      .rec_epoch            (rec_epoch),
      .dirty_push_valid     (dirty_push_valid),
      .dirty_push_instrument(dirty_push_instrument),
      .conflate_valid       (conflate_valid),
      .stat_inc             (stat_inc),
      .stat_message         (stat_message),
      .init_done            (init_done)
  );

  hfh_sweep #(
      .CFG(CFG)
  ) u_sweep (
      .clk             (clk),
      .rst_n           (rst_n),
      .sweep_valid     (sweep_valid),
      .sweep_ready     (sweep_ready),
      .sweep           (sweep),
      .pass_start_valid(pass_start_valid),
      .pass_start      (pass_start),
      .pass_end_valid  (pass_end_valid),
      .pass_end_ready  (pass_end_ready),
      .pass_end        (pass_end)
  );

  // TEST STATE
  int unsigned seed;
  longint      cycle = 0;
  int          errors = 0;
  string       test_name = "reset";

  // Counts for the summary and the directed checks
  int          records_seen = 0;
  int          markers_seen = 0;
  int          pushes_seen = 0;
  int          conflations_seen = 0;
  int          conflations_expected = 0;
  int          reissues_sent = 0;
  int          replay_drops = 0;
  int          model_drops = 0;
  int          applied_counts[CHANNELS];
  int          model_applied[CHANNELS];
  int          refused_sides = 0;
  int          merges = 0;
  int          reuses = 0;
  int          flips = 0;
  int          pass_ends = 0;
  int          resets_in_traffic = 0;
  int          venue_forwards = 0;  // read from the design for the summary only
  int          cons_forwards = 0;

  function automatic void fail(string message);
    errors++;
    $display("ERROR [%0s] cycle %0d: %0s", test_name, cycle, message);
    if (errors > 20) $fatal(1, "FAIL: too many errors");
  endfunction

  // REFERENCE MODEL
  venue_entry_t m_entry        [INSTRUMENTS] [VENUES];
  view_t        m_view         [INSTRUMENTS];
  trigger_t     m_trigger      [INSTRUMENTS];
  bit           m_dirty        [INSTRUMENTS];
  bit           m_epoch        [   CHANNELS];
  bit           m_merge        [   CHANNELS];
  bit           m_fresh        [   CHANNELS];
  bit           m_running      [   CHANNELS];
  bit           m_init_seen;

  // Pass accounting seen at the sweep ports
  bit           pass_open      [   CHANNELS];
  int           pass_steps     [   CHANNELS];
  int           last_pass_steps[   CHANNELS];
  longint       last_grant;
  longint       m_init_due;

  // Last record delivered per instrument, for the drain check
  bit           delivered_valid[INSTRUMENTS];
  int           records_of     [INSTRUMENTS];
  view_t        delivered      [INSTRUMENTS];

  typedef enum {
    EV_UPDATE,
    EV_TOKEN,
    EV_REISSUE,
    EV_READ,
    EV_SWEEP,
    EV_INIT,
    EV_PASS_END
  } event_kind_e;

  typedef struct {
    event_kind_e             kind;
    longint                  cycle;
    book_upd_t               update;
    inst_t                   instrument;
    venue_t                  venue;
    logic [MAX_CHANNELS-1:0] channels;
    bit                      every_change;
    chan_t                   channel;
  } event_s;

  typedef struct {
    longint    due;
    book_rec_t rec;
    bit        epoch;  // markers only
  } expected_rec_s;

  typedef struct {
    longint due;
    inst_t  instrument;
  } expected_push_s;

  typedef struct {
    longint         due;
    book_read_rsp_t rsp;
  } expected_read_s;

  event_s events[$];

  function automatic event_s new_event(event_kind_e kind, longint at);
    event_s operation;
    operation.kind         = kind;
    operation.cycle        = at;
    operation.update       = '0;
    operation.instrument   = '0;
    operation.venue        = '0;
    operation.channels     = '0;
    operation.every_change = 1'b0;
    operation.channel      = '0;
    return operation;
  endfunction
  expected_rec_s  expected_recs  [ $];
  expected_push_s expected_pushes[ $];
  expected_read_s expected_reads [ $];
  chan_t          expected_starts[ $];
  chan_t          seen_starts    [ $];
  bit             credit_log     [64];
  book_rec_t      seen_recs      [ $];  // for directed checks

  function automatic bit side_live(venue_entry_t entry, bit ask);
    side_state_t state;
    state = ask ? entry.ask.state : entry.bid.state;
    return !state.stale && state.tag == m_epoch[entry.channel] && !m_merge[entry.channel];
  endfunction

  // Best bid is the highest price and best ask the lowest over live, quoted, running venues
  function automatic view_t model_view(int instrument);
    view_t view;
    view = '0;
    for (int venue = 0; venue < VENUES; venue++) begin
      venue_entry_t entry;
      bit live_bid;
      bit live_ask;
      entry    = m_entry[instrument][venue];
      live_bid = side_live(entry, 1'b0);
      live_ask = side_live(entry, 1'b1);
      if (!live_bid || !live_ask) view.stale_venues[venue] = 1'b1;
      if (live_bid && !entry.halted && entry.bid.size != 0) begin
        if (!view.bid_valid || entry.bid.price > view.bid_price) begin
          view.bid_valid  = 1'b1;
          view.bid_price  = entry.bid.price;
          view.bid_size   = sum_t'(entry.bid.size);
          view.bid_venues = 8'(1) << venue;
        end else if (entry.bid.price == view.bid_price) begin
          view.bid_size += sum_t'(entry.bid.size);
          view.bid_venues[venue] = 1'b1;
        end
      end
      if (live_ask && !entry.halted && entry.ask.size != 0) begin
        if (!view.ask_valid || entry.ask.price < view.ask_price) begin
          view.ask_valid  = 1'b1;
          view.ask_price  = entry.ask.price;
          view.ask_size   = sum_t'(entry.ask.size);
          view.ask_venues = 8'(1) << venue;
        end else if (entry.ask.price == view.ask_price) begin
          view.ask_size += sum_t'(entry.ask.size);
          view.ask_venues[venue] = 1'b1;
        end
      end
    end
    view.locked  = view.bid_valid && view.ask_valid && view.bid_price == view.ask_price;
    view.crossed = view.bid_valid && view.ask_valid && view.bid_price > view.ask_price;
    return view;
  endfunction

  // Record, or dirty mark when the sink has no room or the instrument is dirty already
  function automatic void model_publish(int instrument, view_t view, trigger_t trigger,
                                        reason_e reason, bit needed, bit credit, longint due);
    book_rec_t record;
    bit        reissue_op;
    reissue_op = (reason == REASON_CONFLATED);
    if (reissue_op || (needed && credit && !m_dirty[instrument])) begin
      record            = '0;
      record.instrument = inst_t'(instrument);
      record.view       = view;
      record.trigger    = trigger;
      record.reason     = reason;
      expected_recs.push_back('{due: due, rec: record, epoch: 1'b0});
      if (reissue_op) m_dirty[instrument] = 1'b0;
    end else if (needed) begin
      conflations_expected++;
      if (!m_dirty[instrument]) begin
        expected_pushes.push_back('{due: due, instrument: inst_t'(instrument)});
      end
      m_dirty[instrument] = 1'b1;
    end
    m_view[instrument]    = view;
    m_trigger[instrument] = trigger;
  endfunction

  function automatic book_upd_t with_output_mode(book_upd_t update);
    update.every_change = every_change[update.channel];
    return update;
  endfunction

  function automatic void model_update(event_s operation, bit credit, longint due);
    book_upd_t    update;
    int           instrument;
    int           venue;
    chan_t        channel;
    bit           replay;
    bit           want_bid;
    bit           want_ask;
    bit           write_bid;
    bit           write_ask;
    venue_entry_t entry;
    side_state_t  state;
    view_t        view;
    trigger_t     trigger;
    update     = operation.update;
    instrument = int'(update.instrument);
    venue      = int'(update.venue);
    channel    = update.channel;
    replay     = (update.origin == ORIGIN_REPLAY);

    if (replay && (update.epoch != m_epoch[int'(channel)] || m_merge[int'(channel)])) begin
      model_drops++;
      if (update.action != ACT_IGNORE) m_view[instrument] = model_view(instrument);
      return;
    end
    m_fresh[int'(channel)] = 1'b0;
    model_applied[int'(channel)]++;
    if (update.action == ACT_IGNORE) return;

    want_bid = update.action inside {ACT_QUOTE2, ACT_HALT} ||
        (update.action inside {ACT_QUOTE1, ACT_CLEAR} && update.side == SIDE_BID);
    want_ask = update.action inside {ACT_QUOTE2, ACT_HALT} ||
        (update.action inside {ACT_QUOTE1, ACT_CLEAR} && update.side == SIDE_ASK);

    if (venue < VENUES) begin
      entry     = m_entry[instrument][venue];
      write_bid = want_bid;
      write_ask = want_ask;
      // A replay is refused whole when any side it names was written live in the epoch of the
      // entry's channel. A merge-stale channel does not pass its own live writes.
      if (replay) begin
        bit refuse_bid;
        bit refuse_ask;
        refuse_bid = !entry.bid.state.stale && entry.bid.state.tag == m_epoch[entry.channel] &&
            !entry.bid.state.replayed;
        refuse_ask = !entry.ask.state.stale && entry.ask.state.tag == m_epoch[entry.channel] &&
            !entry.ask.state.replayed;
        if ((want_bid && refuse_bid) || (want_ask && refuse_ask)) begin
          write_bid = 1'b0;
          write_ask = 1'b0;
          refused_sides++;
        end
      end
      state = '{stale: 1'b0, tag: m_epoch[int'(channel)], replayed: replay};
      if (write_bid) begin
        entry.bid.state = state;
        entry.bid.price = 0;
        entry.bid.size  = 0;
        if (update.action inside {ACT_QUOTE2, ACT_QUOTE1}) begin
          entry.bid.price = update.bid_price;
          entry.bid.size  = update.bid_size;
        end
      end
      if (write_ask) begin
        entry.ask.state = state;
        entry.ask.price = 0;
        entry.ask.size  = 0;
        if (update.action inside {ACT_QUOTE2, ACT_QUOTE1}) begin
          entry.ask.price = update.ask_price;
          entry.ask.size  = update.ask_size;
        end
      end
      if (write_bid || write_ask) begin
        if (entry.channel != channel) begin
          if (!write_bid) entry.bid.state.stale = 1'b1;
          if (!write_ask) entry.ask.state.stale = 1'b1;
        end
        entry.channel = channel;
        entry.halted  = (update.action == ACT_HALT) ? update.halted : 1'b0;
      end
      m_entry[instrument][venue] = entry;
    end

    view = model_view(instrument);
    trigger = '{channel: channel, seq: update.seq, stamp: update.stamp};
    model_publish(instrument, view, trigger, replay ? REASON_REPLAY : REASON_UPDATE,
                  operation.every_change || view != m_view[instrument], credit, due);
  endfunction

  function automatic void model_token(event_s operation, longint due);
    chan_t     channel;
    outcome_e  outcome;
    book_rec_t marker;
    channel = operation.update.channel;
    if (m_fresh[int'(channel)]) begin
      outcome = OUTCOME_REUSE;
      reuses++;
    end else if (m_running[int'(channel)]) begin
      outcome = OUTCOME_MERGE;
      m_merge[int'(channel)] = 1'b1;
      merges++;
    end else begin
      outcome = OUTCOME_FLIP;
      m_epoch[int'(channel)] = !m_epoch[int'(channel)];
      m_fresh[int'(channel)] = 1'b1;
      m_running[int'(channel)] = 1'b1;
      expected_starts.push_back(channel);
      flips++;
    end
    marker                = '0;
    marker.marker         = 1'b1;
    marker.outcome        = outcome;
    marker.token_kind     = operation.update.token_kind;
    marker.marker_channel = channel;
    expected_recs.push_back('{due: due, rec: marker, epoch: m_epoch[int'(channel)]});
  endfunction

  function automatic void model_pass_end(chan_t channel);
    if (!m_running[int'(channel)])
      fail($sformatf("pass end for channel %0d with no pass", channel));
    m_running[int'(channel)] = 1'b0;
    pass_ends++;
    if (m_merge[int'(channel)]) begin
      m_epoch[int'(channel)]   = !m_epoch[int'(channel)];
      m_merge[int'(channel)]   = 1'b0;
      m_fresh[int'(channel)]   = 1'b1;
      m_running[int'(channel)] = 1'b1;
      expected_starts.push_back(channel);
    end
  endfunction

  function automatic void model_sweep(event_s operation, bit credit, longint due);
    int instrument;
    bit changed;
    instrument = int'(operation.instrument);
    changed = 1'b0;
    for (int venue = 0; venue < VENUES; venue++) begin
      venue_entry_t entry;
      bit           epoch;
      entry = m_entry[instrument][venue];
      if (operation.channels[entry.channel]) begin
        epoch = m_epoch[entry.channel];
        if (!entry.bid.state.stale && entry.bid.state.tag != epoch) begin
          entry.bid.state = '{stale: 1'b1, tag: epoch, replayed: 1'b1};
          changed = 1'b1;
        end
        if (!entry.ask.state.stale && entry.ask.state.tag != epoch) begin
          entry.ask.state = '{stale: 1'b1, tag: epoch, replayed: 1'b1};
          changed = 1'b1;
        end
      end
      m_entry[instrument][venue] = entry;
    end
    model_publish(instrument, model_view(instrument), m_trigger[instrument], REASON_SWEEP, changed,
                  credit, due);
  endfunction

  function automatic void model_process(event_s operation);
    bit     credit;
    longint due;
    int     instrument;
    credit     = credit_log[(operation.cycle+CREDIT_LAG)%64];
    due        = operation.cycle + OUTPUT_LAG;
    instrument = int'(operation.instrument);
    unique case (operation.kind)
      EV_UPDATE:   model_update(operation, credit, due);
      EV_TOKEN:    model_token(operation, due);
      EV_REISSUE: begin
        model_publish(instrument, model_view(instrument), m_trigger[instrument], REASON_CONFLATED,
                      1'b1, credit, due);
      end
      EV_READ: begin
        book_read_rsp_t rsp;
        venue_entry_t   entry;
        entry = m_entry[instrument][operation.venue];
        rsp.entry = entry;
        rsp.live_bid = side_live(entry, 1'b0);
        rsp.live_ask = side_live(entry, 1'b1);
        rsp.cons = '{
            view: m_view[instrument],
            trigger: m_trigger[instrument],
            dirty: m_dirty[instrument]
        };
        expected_reads.push_back('{due: due + 1, rsp: rsp});
      end
      EV_SWEEP:    model_sweep(operation, credit, due);
      EV_INIT: begin
        for (int venue = 0; venue < VENUES; venue++) begin
          m_entry[instrument][venue] = '0;
          m_entry[instrument][venue].bid.state.stale = 1'b1;
          m_entry[instrument][venue].ask.state.stale = 1'b1;
        end
        m_view[instrument]    = '0;
        m_trigger[instrument] = '0;
        m_dirty[instrument]   = 1'b0;
        if (instrument == INSTRUMENTS - 1) begin
          m_init_seen = 1'b1;
          m_init_due  = due;
        end
      end
      EV_PASS_END: model_pass_end(operation.channel);
      default:     ;
    endcase
  endfunction

  function automatic void model_reset();
    events.delete();
    expected_recs.delete();
    expected_pushes.delete();
    expected_reads.delete();
    expected_starts.delete();
    seen_starts.delete();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      pass_open[channel]       = 1'b0;
      pass_steps[channel]      = 0;
      m_epoch[int'(channel)]   = 1'b0;
      m_merge[int'(channel)]   = 1'b0;
      m_fresh[int'(channel)]   = 1'b0;
      m_running[int'(channel)] = 1'b0;
    end
    for (int instrument = 0; instrument < INSTRUMENTS; instrument++) begin
      delivered_valid[instrument] = 1'b0;
    end
    m_init_seen = 1'b0;
  endfunction

  // HFH_OUT STAND-IN
  // Dirty list and reissue requests, as hfh_out would drive them
  inst_t dirty_list[$];
  bit    dirty_member[INSTRUMENTS];
  bit    reissue_enable = 1'b1;

  // MONITOR
  always @(posedge clk) begin
    if (rst_n) begin
      event_s operation;
      credit_log[cycle%64] = rec_credit;

      if (!init_done && ((upd_valid && upd_ready) || (book_read_valid && book_read_ready) ||
                         (reissue_valid && reissue_ready))) begin
        fail("transfer taken before init_done");
      end

      // Handshakes in grant order; a pass end goes ahead of the operation granted with it
      if (pass_end_valid && pass_end_ready) begin
        operation         = new_event(EV_PASS_END, cycle);
        operation.channel = pass_end;
        events.push_back(operation);
      end
      operation = new_event(EV_UPDATE, cycle);
      if (upd_valid && upd_ready) begin
        last_grant             = cycle;
        operation.kind         = upd.token ? EV_TOKEN : EV_UPDATE;
        operation.update       = upd;
        operation.instrument   = upd.instrument;
        operation.every_change = every_change[upd.channel];
        events.push_back(operation);
      end
      if (book_read_valid && book_read_ready) begin
        operation.kind       = EV_READ;
        operation.instrument = book_read_req.instrument;
        operation.venue      = book_read_req.venue;
        events.push_back(operation);
      end
      if (reissue_valid && reissue_ready) begin
        operation.kind       = EV_REISSUE;
        operation.instrument = reissue_instrument;
        events.push_back(operation);
      end
      if (sweep_valid && sweep_ready) begin
        operation.kind       = sweep.init ? EV_INIT : EV_SWEEP;
        operation.instrument = sweep.instrument;
        operation.channels   = sweep.channels;
        events.push_back(operation);
      end

      while (events.size() != 0 &&
             (events[0].kind == EV_PASS_END || cycle >= events[0].cycle + longint'(CREDIT_LAG))) begin
        model_process(events.pop_front());
      end

      // Records and markers
      if (expected_recs.size() != 0 && expected_recs[0].due < cycle) begin
        fail("record or marker missing");
        void'(expected_recs.pop_front());
      end
      if (rec_valid) begin
        if (expected_recs.size() == 0 || expected_recs[0].due != cycle) begin
          fail($sformatf(
               "unexpected record: marker %0d instrument %0d reason %0d",
               rec.marker,
               rec.instrument,
               rec.reason
               ));
        end else begin
          expected_rec_s expected;
          expected = expected_recs.pop_front();
          if (expected.rec.marker) begin
            if (!rec.marker || rec.outcome != expected.rec.outcome ||
                rec.token_kind != expected.rec.token_kind ||
                rec.marker_channel != expected.rec.marker_channel ||
                rec_epoch != expected.epoch) begin
              fail($sformatf(
                   "marker mismatch: got marker %0d outcome %0d channel %0d, want outcome %0d channel %0d",
                   rec.marker,
                   rec.outcome,
                   rec.marker_channel,
                   expected.rec.outcome,
                   expected.rec.marker_channel
                   ));
            end
            markers_seen++;
          end else begin
            if (rec.marker || rec.instrument != expected.rec.instrument ||
                rec.view != expected.rec.view || rec.trigger != expected.rec.trigger ||
                rec.reason != expected.rec.reason) begin
              fail($sformatf(
                   "record mismatch for instrument %0d: got %p want %p",
                   rec.instrument,
                   rec,
                   expected.rec
                   ));
            end
            records_seen++;
            records_of[rec.instrument]++;
            delivered_valid[rec.instrument] = 1'b1;
            delivered[rec.instrument] = rec.view;
          end
          seen_recs.push_back(rec);
          if (seen_recs.size() > 64) void'(seen_recs.pop_front());
        end
      end

      // Dirty pushes, and the hfh_out list that takes them
      if (expected_pushes.size() != 0 && expected_pushes[0].due < cycle) begin
        fail("dirty push missing");
        void'(expected_pushes.pop_front());
      end
      if (conflate_valid) conflations_seen++;
      if (dirty_push_valid) begin
        pushes_seen++;
        if (expected_pushes.size() == 0 || expected_pushes[0].due != cycle ||
            expected_pushes[0].instrument != dirty_push_instrument) begin
          fail($sformatf("unexpected dirty push of instrument %0d", dirty_push_instrument));
        end else begin
          void'(expected_pushes.pop_front());
        end
        if (dirty_member[dirty_push_instrument]) begin
          fail($sformatf(
               "instrument %0d pushed while already on the dirty list", dirty_push_instrument));
        end
        dirty_member[dirty_push_instrument] = 1'b1;
        dirty_list.push_back(dirty_push_instrument);
      end

      // Read responses
      if (expected_reads.size() != 0 && expected_reads[0].due < cycle) begin
        fail("read response missing");
        void'(expected_reads.pop_front());
      end
      if (book_read_done) begin
        if (expected_reads.size() == 0 || expected_reads[0].due != cycle) begin
          fail("unexpected read response");
        end else begin
          expected_read_s expected;
          expected = expected_reads.pop_front();
          if (book_read_rsp != expected.rsp) begin
            fail($sformatf("read response mismatch: got %p want %p", book_read_rsp, expected.rsp));
          end
        end
      end

      // Every pass is one step per instrument carrying its channel
      if (sweep_valid && sweep_ready && !sweep.init) begin
        for (int channel = 0; channel < CHANNELS; channel++) begin
          if (sweep.channels[channel]) begin
            if (!pass_open[channel])
              fail($sformatf("step carries channel %0d with no pass", channel));
            pass_steps[channel]++;
          end
        end
      end
      if (pass_end_valid && pass_end_ready) begin
        if (pass_steps[pass_end] != INSTRUMENTS) begin
          fail($sformatf("pass of channel %0d ended after %0d steps", pass_end, pass_steps[pass_end]
               ));
        end
        last_pass_steps[pass_end] = pass_steps[pass_end];
        pass_open[pass_end] = 1'b0;
      end
      if (pass_start_valid) begin
        pass_open[pass_start.channel]  = 1'b1;
        pass_steps[pass_start.channel] = 0;
      end

      // Pass starts, in order
      if (pass_start_valid) seen_starts.push_back(pass_start.channel);
      while (seen_starts.size() != 0 && expected_starts.size() != 0) begin
        chan_t seen_channel;
        chan_t expected_channel;
        seen_channel = seen_starts.pop_front();
        expected_channel = expected_starts.pop_front();
        if (seen_channel != expected_channel) begin
          fail($sformatf("pass start for channel %0d, expected %0d", seen_channel, expected_channel
               ));
        end
      end
      if (seen_starts.size() > 2) fail("pass start with no flip in the model");

      // Statistics
      if (stat_inc.valid) begin
        replay_drops++;
        if (stat_inc.id < STAT_ID_W'(CHAN_STAT_BASE) ||
            ((int'(stat_inc.id) - CHAN_STAT_BASE) % 16) != STAT_CHAN_REPLAY_STALE) begin
          fail($sformatf("unexpected statistics id %0d", stat_inc.id));
        end
      end
      if (stat_message.valid) begin
        int offset;
        offset = int'(stat_message.id) - CHAN_STAT_BASE;
        if (offset < 0 || offset / 16 >= CHANNELS || offset % 16 != STAT_CHAN_MESSAGES) begin
          fail($sformatf("unexpected message counter id %0d", stat_message.id));
        end else begin
          applied_counts[offset/16]++;
        end
      end

      // Initialization
      if (init_done != (m_init_seen && cycle >= m_init_due)) begin
        fail($sformatf("init_done is %0d", init_done));
      end
    end
    cycle <= cycle + 1;
  end

  // DRIVERS
  book_upd_t      update_queue                                                  [$];
  book_read_req_t read_queue                                                    [$];
  bit             read_pending = 1'b0;
  book_read_rsp_t last_read;
  int             credit_mode = 0;  // 0 random stretches, 1 held on, 2 held off
  int             credit_left = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid       <= 1'b0;
      book_read_valid <= 1'b0;
      reissue_valid   <= 1'b0;
    end else begin
      if (upd_valid && upd_ready) upd_valid <= 1'b0;
      if ((!upd_valid || upd_ready) && update_queue.size() != 0) begin
        upd       <= with_output_mode(update_queue.pop_front());
        upd_valid <= 1'b1;
      end

      if (book_read_valid && book_read_ready) book_read_valid <= 1'b0;
      if ((!book_read_valid || book_read_ready) && read_queue.size() != 0) begin
        book_read_req   <= read_queue.pop_front();
        book_read_valid <= 1'b1;
      end

      if (reissue_valid && reissue_ready) begin
        reissue_valid <= 1'b0;
        reissues_sent++;
      end
      if ((!reissue_valid || reissue_ready) && reissue_enable && dirty_list.size() != 0 &&
          rec_credit && ($urandom % 3 == 0)) begin
        inst_t instrument;
        instrument = dirty_list.pop_front();
        dirty_member[instrument] = 1'b0;
        reissue_instrument <= instrument;
        reissue_valid      <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (book_read_done) begin
      last_read    <= book_read_rsp;
      read_pending <= 1'b0;
    end
  end

  // Marker credit drops now and then
  always @(posedge clk) marker_credit <= ($urandom % 8) != 0;

  // Credit in long stretches, held, or toggling
  always @(posedge clk) begin
    int choice;
    choice = int'($urandom % 4);
    case (credit_mode)
      1: rec_credit <= 1'b1;
      2: rec_credit <= 1'b0;
      default: begin
        if (credit_left == 0) begin
          case (choice)
            0: begin
              credit_left <= 200 + int'($urandom % 2000);
              rec_credit  <= 1'b0;
            end
            1: begin
              credit_left <= 100 + int'($urandom % 300);
              rec_credit  <= 1'b1;
            end
            default: credit_left <= 50 + int'($urandom % 200);
          endcase
        end else begin
          credit_left <= credit_left - 1;
          if (credit_left % 200 < 60) rec_credit <= ($urandom % 2) != 0;
        end
      end
    endcase
  end

  // STIMULUS HELPERS
  seq_t next_seq[CHANNELS];

  function automatic book_upd_t make_message(
      chan_t channel, int instrument, int venue, action_e action, side_e side, int bid_price,
      int bid_size, int ask_price, int ask_size, bit replay = 1'b0, bit epoch = 1'b0,
      bit halted = 1'b0);
    book_upd_t update;
    update            = '0;
    update.action     = action;
    update.side       = side;
    update.halted     = halted;
    update.instrument = inst_t'(instrument);
    update.venue      = venue_t'(venue);
    update.bid_price  = price_t'(bid_price);
    update.bid_size   = size_t'(bid_size);
    update.ask_price  = price_t'(ask_price);
    update.ask_size   = size_t'(ask_size);
    update.channel    = channel;
    update.origin     = replay ? ORIGIN_REPLAY : origin_e'($urandom % 2);
    update.epoch      = epoch;
    update.seq        = next_seq[channel];
    update.stamp      = time_t'(cycle);
    next_seq[channel] = next_seq[channel] + 1;
    return update;
  endfunction

  function automatic book_upd_t make_token(chan_t channel, token_e kind);
    book_upd_t update;
    update            = '0;
    update.token      = 1'b1;
    update.token_kind = kind;
    update.channel    = channel;
    update.seq        = next_seq[channel];
    update.stamp      = time_t'(cycle);
    return update;
  endfunction

  task automatic send(book_upd_t update);
    update_queue.push_back(update);
    while (update_queue.size() != 0 || upd_valid) @(posedge clk);
  endtask

  task automatic settle(int cycles = 12);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic host_read(int instrument, int venue, output book_read_rsp_t rsp);
    read_pending = 1'b1;
    read_queue.push_back('{instrument: inst_t'(instrument), venue: venue_t'(venue),
                         consolidated: 1'b0});
    while (read_pending) @(posedge clk);
    @(posedge clk);
    rsp = last_read;
  endtask

  task automatic wait_pass_idle(chan_t channel);
    int guard;
    guard = 0;
    while (m_running[int'(channel)] || events.size() != 0) begin
      @(posedge clk);
      guard++;
      if (guard > 20000) begin
        fail($sformatf("pass of channel %0d never ended", channel));
        break;
      end
    end
  endtask

  task automatic expect_outcome(chan_t channel, outcome_e outcome);
    settle();
    for (int index = seen_recs.size() - 1; index >= 0; index--) begin
      if (seen_recs[index].marker && seen_recs[index].marker_channel == channel) begin
        if (seen_recs[index].outcome != outcome) begin
          fail($sformatf("token outcome %0d, expected %0d", seen_recs[index].outcome, outcome));
        end
        return;
      end
    end
    fail("no marker seen");
  endtask

  task automatic start_test(string name);
    test_name = name;
    $display("test %0s at cycle %0d", name, cycle);
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    $display("reset at cycle %0d for %0d cycles", cycle, cycles);
    rst_n = 1'b0;
    update_queue.delete();
    read_queue.delete();
    read_pending = 1'b0;
    dirty_list.delete();
    for (int instrument = 0; instrument < INSTRUMENTS; instrument++) begin
      dirty_member[instrument] = 1'b0;
    end
    model_reset();
    // Drops counted before the reset may belong to operations the reset cut off
    replay_drops = 0;
    model_drops  = 0;
    applied_counts = '{default: 0};
    model_applied = '{default: 0};
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    // Offer an update and a host read in the first cycle after the reset; both wait for init_done
    update_queue.push_back(random_update());
    read_queue.push_back('{instrument: inst_t'($urandom % INSTRUMENTS),
                         venue: venue_t'($urandom % VENUES), consolidated: 1'b0});
    read_pending = 1'b1;
  endtask

  task automatic wait_init();
    int guard;
    guard = 0;
    while (!init_done) begin
      @(posedge clk);
      guard++;
      if (guard > 10 * INSTRUMENTS + 100) $fatal(1, "FAIL: initialization did not finish");
    end
  endtask

  // DIRECTED TESTS

  // A token before any message of its channel flips, because fresh is clear out of reset
  task automatic book_token_after_reset();
    start_test("book_token_after_reset");
    credit_mode = 1;
    send(make_token(chan_t'(4), TOKEN_GAP));
    expect_outcome(chan_t'(4), OUTCOME_FLIP);
    wait_pass_idle(chan_t'(4));
  endtask

  // A replay admitted in one epoch reaches the book after a second flip and must be dropped
  task automatic book_replay_epoch_stamp();
    book_read_rsp_t rsp;
    int             drops;
    chan_t          channel;
    start_test("book_replay_epoch_stamp");
    channel = 1;
    credit_mode = 1;
    send(make_message(channel, 5, 1, ACT_QUOTE2, SIDE_BID, 100, 10, 105, 10));
    send(make_token(channel, TOKEN_GAP));
    expect_outcome(channel, OUTCOME_FLIP);
    wait_pass_idle(channel);
    send(make_message(channel, 5, 1, ACT_QUOTE1, SIDE_BID, 150, 20, 0, 0));
    settle();
    host_read(5, 1, rsp);
    if (!rsp.live_bid || rsp.entry.bid.price != 150) fail("live refresh not shown live");
    send(make_token(channel, TOKEN_GAP));
    expect_outcome(channel, OUTCOME_FLIP);
    drops = replay_drops;
    send(make_message(
         channel, 5, 1, ACT_QUOTE1, SIDE_BID, 103, 30, 0, 0, 1'b1, !m_epoch[int'(channel)]));
    settle();
    if (replay_drops != drops + 1) fail("replay with an old epoch stamp was not dropped");
    host_read(5, 1, rsp);
    if (rsp.live_bid || rsp.entry.bid.price != 150) fail("old-epoch replay changed the side");
    wait_pass_idle(channel);
  endtask

  // A conflated reissue after a flip recomputes liveness and shows the flipped venue stale
  task automatic book_reissue_after_flip();
    chan_t channel;
    int    instrument;
    int    guard;
    bit    found;
    start_test("book_reissue_after_flip");
    channel = 2;
    // Put the instrument far from the sweep pointer so the reissue comes first
    instrument = (int'(u_sweep.pointer) + INSTRUMENTS / 2) % INSTRUMENTS;
    credit_mode = 1;
    send(make_message(channel, instrument, 2, ACT_QUOTE2, SIDE_BID, 500, 7, 510, 7));
    settle();
    credit_mode = 2;
    reissue_enable = 1'b0;
    send(make_message(channel, instrument, 2, ACT_QUOTE2, SIDE_BID, 501, 8, 509, 8));
    settle();
    if (!dirty_member[instrument]) fail("instrument not listed dirty");
    send(make_token(channel, TOKEN_GAP));
    reissue_enable = 1'b1;
    credit_mode = 1;
    guard = 0;
    found = 1'b0;
    while (!found && guard < 200) begin
      @(posedge clk);
      guard++;
      if (rec_valid && !rec.marker && rec.instrument == inst_t'(instrument)) begin
        found = 1'b1;
        if (rec.reason != REASON_CONFLATED) fail("first record after the flip is not the reissue");
        if (!rec.view.stale_venues[2] || rec.view.bid_venues[2] || rec.view.bid_valid) begin
          fail("reissue shows the flipped venue live");
        end
      end
    end
    if (!found) fail("no reissue record");
    wait_pass_idle(channel);
  endtask

  // The dirty list gets an instrument once, however many records it misses
  task automatic book_dirty_push_once();
    int pushes;
    int records;
    int instrument;
    int conflations;
    int conflations_model;
    start_test("book_dirty_push_once");
    instrument = 9;
    credit_mode = 2;
    reissue_enable = 1'b0;
    pushes = pushes_seen;
    conflations = conflations_seen;
    conflations_model = conflations_expected;
    for (int index = 0; index < 12; index++) begin
      send(make_message(3, instrument, 3, ACT_QUOTE2, SIDE_BID, 200 + index, 1 + index, 300, 5));
      send(make_message(4, instrument, 4, ACT_QUOTE1, SIDE_ASK, 0, 0, 290 - index, 2));
    end
    settle();
    if (pushes_seen != pushes + 1) begin
      fail($sformatf("%0d pushes for one dirty instrument", pushes_seen - pushes));
    end

    // Every record held back counts, not only the first one that lists the instrument
    if (conflations_seen - conflations != conflations_expected - conflations_model ||
        conflations_expected - conflations_model < 2) begin
      fail($sformatf("%0d conflations counted, model %0d", conflations_seen - conflations,
                     conflations_expected - conflations_model));
    end

    // With room again, a dirty instrument still waits for its reissue
    credit_mode = 1;
    records = records_of[instrument];
    send(make_message(3, instrument, 3, ACT_QUOTE2, SIDE_BID, 250, 9, 300, 5));
    settle();
    if (records_of[instrument] != records)
      fail("dirty instrument sent a record before its reissue");
    if (pushes_seen != pushes + 1) fail("dirty instrument pushed twice");
    reissue_enable = 1'b1;
    settle(40);
    if (m_dirty[instrument]) fail("dirty instrument never reissued");
    if (!delivered_valid[instrument] || delivered[instrument] != m_view[instrument]) begin
      fail("final view not delivered");
    end

    // A second miss lists it again
    credit_mode = 2;
    reissue_enable = 1'b0;
    send(make_message(3, instrument, 3, ACT_QUOTE2, SIDE_BID, 260, 9, 300, 5));
    settle();
    if (pushes_seen != pushes + 2) fail("second miss did not list the instrument again");
    credit_mode = 1;
    reissue_enable = 1'b1;
    settle(40);
    if (m_dirty[instrument] || delivered[instrument] != m_view[instrument]) begin
      fail("second conflation not delivered");
    end
  endtask

  // A replayed halt is applied whole or refused whole
  task automatic book_replayed_halt();
    book_read_rsp_t rsp;
    chan_t          channel;
    int             refused;
    start_test("book_replayed_halt");
    channel = 5;
    credit_mode = 1;
    send(make_message(channel, 12, 5, ACT_QUOTE2, SIDE_BID, 70, 3, 72, 3));
    send(make_message(channel, 13, 5, ACT_QUOTE2, SIDE_BID, 80, 3, 82, 3));
    send(make_token(channel, TOKEN_GAP));
    wait_pass_idle(channel);
    // Live refresh of one side, then a replayed halt that would overwrite it
    send(make_message(channel, 12, 5, ACT_QUOTE1, SIDE_BID, 71, 4, 0, 0));
    settle();
    refused = refused_sides;
    send(make_message(
         channel, 12, 5, ACT_HALT, SIDE_BID, 0, 0, 0, 0, 1'b1, m_epoch[int'(channel)], 1'b1));
    settle();
    host_read(12, 5, rsp);
    if (rsp.entry.halted || rsp.entry.bid.price != 71 || !rsp.entry.ask.state.stale) begin
      fail("replayed halt applied over a live refresh");
    end
    if (refused_sides == refused) fail("replayed halt not refused");
    // Both sides stale: the replayed halt applies to both
    send(make_message(
         channel, 13, 5, ACT_HALT, SIDE_BID, 0, 0, 0, 0, 1'b1, m_epoch[int'(channel)], 1'b1));
    settle();
    host_read(13, 5, rsp);
    if (!rsp.entry.halted || !rsp.live_bid || !rsp.live_ask || !rsp.entry.bid.state.replayed) begin
      fail("replayed halt over stale sides not applied");
    end
    if (rsp.cons.view.stale_venues[5] || rsp.cons.view.bid_venues[5]) begin
      fail("halted venue counted stale or quoted");
    end
  endtask

  // A token that finds its channel fresh reuses the epoch; one after a message merges
  task automatic book_fresh_reuse();
    book_read_rsp_t rsp;
    chan_t          channel;
    bit             epoch;
    start_test("book_fresh_reuse");
    channel = 6;
    credit_mode = 1;
    send(make_message(channel, 20, 6, ACT_QUOTE2, SIDE_BID, 40, 2, 42, 2));
    send(make_token(channel, TOKEN_GAP));
    expect_outcome(channel, OUTCOME_FLIP);
    epoch = m_epoch[int'(channel)];
    send(make_token(channel, TOKEN_ABORT));
    expect_outcome(channel, OUTCOME_REUSE);
    if (m_epoch[int'(channel)] != epoch) fail("reuse changed the epoch");
    send(make_message(channel, 21, 6, ACT_QUOTE2, SIDE_BID, 44, 2, 46, 2));
    send(make_token(channel, TOKEN_GAP));
    expect_outcome(channel, OUTCOME_MERGE);
    host_read(21, 6, rsp);
    if (rsp.live_bid || rsp.live_ask) fail("merge-stale channel shown live");
    wait_pass_idle(channel);
    if (m_epoch[int'(channel)] == epoch) fail("no follow-up flip at the end of the merged pass");
    send(make_token(channel, TOKEN_SESSION));
    expect_outcome(channel, OUTCOME_REUSE);
    wait_pass_idle(channel);
  endtask

  // Two updates of one instrument a given number of slots apart. The second is put on the port
  // in the write cycle before its slot, so it is waiting when the slot is given.
  task automatic send_spaced(book_upd_t first, book_upd_t second, int slots, output int spacing);
    longint first_grant;
    update_queue.push_back(first);
    if (slots == 1) update_queue.push_back(second);
    @(posedge clk iff (upd_valid && upd_ready));
    first_grant = cycle;
    if (slots > 1) begin
      repeat (2 * slots - 2) @(negedge clk);
      update_queue.push_back(second);
    end
    @(posedge clk iff (upd_valid && upd_ready));
    spacing = int'(cycle - first_grant);
  endtask

  // A halt still on its way to the bank when a later quote of the instrument is read
  task automatic book_ce_forward_after_write();
    book_read_rsp_t rsp;
    int             spacing;
    start_test("book_ce_forward_after_write");
    credit_mode = 1;
    for (int slots = 1; slots <= 4; slots++) begin
      send_spaced(make_message(0, 3, 0, ACT_HALT, SIDE_BID, 0, 0, 0, 0, 1'b0, 1'b0, 1'b1),
                  make_message(0, 3, 0, ACT_QUOTE2, SIDE_BID, 60 + slots, 5, 70, 5), slots,
                  spacing);
      if (spacing != 2 * slots)
        fail($sformatf("updates %0d cycles apart, wanted %0d", spacing, 2 * slots));
      settle();
      host_read(3, 0, rsp);
      if (rsp.entry.halted || rsp.entry.bid.price != price_t'(60 + slots)) begin
        fail($sformatf("quote %0d slots after a halt did not merge onto it", slots));
      end
    end
  endtask

  // A follow-up pass must still cover an instrument written while the channel was merge-stale
  task automatic book_ce_pass_wrap_in_flight();
    book_read_rsp_t rsp;
    chan_t          channel;
    start_test("book_ce_pass_wrap_in_flight");
    channel = 7;
    credit_mode = 1;
    wait_pass_idle(channel);
    send(make_message(channel, 1, 7, ACT_QUOTE2, SIDE_BID, 90, 1, 95, 1));
    send(make_token(channel, TOKEN_GAP));
    expect_outcome(channel, OUTCOME_FLIP);
    send(make_message(channel, 0, 7, ACT_QUOTE2, SIDE_BID, 91, 1, 94, 1));
    send(make_token(channel, TOKEN_GAP));
    expect_outcome(channel, OUTCOME_MERGE);
    send(make_message(channel, 1, 7, ACT_QUOTE2, SIDE_BID, 92, 1, 93, 1));
    wait_pass_idle(channel);
    if (last_pass_steps[channel] != INSTRUMENTS) fail("follow-up pass not one step per instrument");
    host_read(1, 7, rsp);
    if (rsp.live_bid || rsp.live_ask || !rsp.entry.bid.state.stale) begin
      fail("side written while merge-stale was not swept by the follow-up pass");
    end
  endtask

  // Channel b takes over two entries of a while b is merge-stale, and a then replays both. One
  // replay follows b's write in the next slot and sees the forwarded row, the other reads the
  // bank. The burst fills every slot, so b's pass cannot end before the replays arrive.
  task automatic book_replay_merge_stale_owner();
    book_read_rsp_t rsp;
    chan_t          a;
    chan_t          b;
    bit             replay_epoch;
    int             refused;
    start_test("book_replay_merge_stale_owner");
    a = 2;
    b = 3;
    credit_mode = 1;
    wait_pass_idle(a);
    wait_pass_idle(b);
    for (int instrument = 14; instrument <= 15; instrument++) begin
      send(make_message(a, instrument, 1, ACT_QUOTE2, SIDE_BID, 990, 5, 1110, 5));
    end
    send(make_message(b, 16, 1, ACT_QUOTE2, SIDE_BID, 1000, 3, 1100, 3));
    settle();
    replay_epoch = !m_epoch[int'(a)];
    refused = refused_sides;

    // Burst
    update_queue.push_back(make_token(b, TOKEN_GAP));
    update_queue.push_back(make_message(b, 16, 1, ACT_QUOTE2, SIDE_BID, 1001, 3, 1099, 3));
    update_queue.push_back(make_token(b, TOKEN_GAP));
    update_queue.push_back(make_token(a, TOKEN_GAP));
    update_queue.push_back(make_message(b, 15, 1, ACT_QUOTE2, SIDE_BID, 1005, 7, 1095, 7));
    update_queue.push_back(make_message(b, 14, 1, ACT_QUOTE2, SIDE_BID, 1005, 7, 1095, 7));
    update_queue.push_back(make_message(a, 14, 1, ACT_QUOTE2, SIDE_BID, 990, 5, 1110, 5, 1'b1,
                                        replay_epoch));
    update_queue.push_back(make_message(a, 15, 1, ACT_QUOTE2, SIDE_BID, 990, 5, 1110, 5, 1'b1,
                                        replay_epoch));
    while (update_queue.size() != 0 || upd_valid) @(posedge clk);
    settle(CREDIT_LAG + 1);
    if (!m_merge[int'(b)]) fail("pass of b ended before the replays");
    if (m_epoch[int'(a)] != replay_epoch) fail("token of a did not flip");
    if (refused_sides != refused + 2) fail("model did not refuse both replays");

    // Both entries keep the quote of b
    for (int instrument = 14; instrument <= 15; instrument++) begin
      host_read(instrument, 1, rsp);
      if (rsp.entry.channel != b || rsp.entry.bid.price != price_t'(1005) ||
          rsp.entry.ask.price != price_t'(1095) || rsp.entry.bid.state.replayed ||
          rsp.entry.ask.state.replayed) begin
        fail($sformatf("instrument %0d: replay of a overwrote the live quote of merge-stale b",
                       instrument));
      end
    end
    wait_pass_idle(a);
    wait_pass_idle(b);
  endtask

  // Back-to-back updates of one instrument across venues while the best venue clears its sides.
  // Every venue is written by its own channel, so the channel field, which the shared bank
  // holds, tells the venues apart. Clears and halts write price 0 and size 0.
  task automatic book_shared_bank_burst();
    book_read_rsp_t rsp;
    int             instrument;
    int             forwards;
    int             best;
    int             bid_price   [VENUES];
    int             bid_size    [VENUES];
    int             ask_price   [VENUES];
    int             ask_size    [VENUES];
    bit             halted      [VENUES];
    start_test("book_shared_bank_burst");
    credit_mode = 1;
    instrument = 11;
    best = 3;

    // Quotes on every venue, the best one on both sides
    for (int venue = 0; venue < VENUES; venue++) begin
      bid_price[venue] = (venue == best) ? 300 : 200 + venue;
      ask_price[venue] = (venue == best) ? 350 : 400 - venue;
      bid_size[venue]  = venue + 1;
      ask_size[venue]  = venue + 11;
      halted[venue]    = 1'b0;
      update_queue.push_back(make_message(chan_t'(venue % CHANNELS), instrument, venue, ACT_QUOTE2,
                                          SIDE_BID, bid_price[venue], bid_size[venue],
                                          ask_price[venue], ask_size[venue]));
    end
    while (update_queue.size() != 0 || upd_valid) @(posedge clk);
    settle();

    // Burst, one update a slot
    forwards = venue_forwards;
    update_queue.push_back(make_message(chan_t'(5 % CHANNELS), instrument, 5, ACT_QUOTE1,
                                        SIDE_BID, 299, 9, 0, 0));
    bid_price[5] = 299;
    bid_size[5]  = 9;
    update_queue.push_back(make_message(chan_t'(best % CHANNELS), instrument, best, ACT_CLEAR,
                                        SIDE_BID, 0, 0, 0, 0));
    bid_price[best] = 0;
    bid_size[best]  = 0;
    update_queue.push_back(make_message(chan_t'(6 % CHANNELS), instrument, 6, ACT_QUOTE1,
                                        SIDE_ASK, 0, 0, 351, 4));
    ask_price[6] = 351;
    ask_size[6]  = 4;
    update_queue.push_back(make_message(chan_t'(best % CHANNELS), instrument, best, ACT_CLEAR,
                                        SIDE_ASK, 0, 0, 0, 0));
    ask_price[best] = 0;
    ask_size[best]  = 0;
    update_queue.push_back(make_message(chan_t'(7 % CHANNELS), instrument, 7, ACT_HALT,
                                        SIDE_BID, 0, 0, 0, 0, 1'b0, 1'b0, 1'b1));
    halted[7]    = 1'b1;
    bid_price[7] = 0;
    bid_size[7]  = 0;
    ask_price[7] = 0;
    ask_size[7]  = 0;
    update_queue.push_back(make_message(chan_t'(0), instrument, 0, ACT_QUOTE1, SIDE_ASK, 0, 0,
                                        352, 6));
    ask_price[0] = 352;
    ask_size[0]  = 6;
    while (update_queue.size() != 0 || upd_valid) @(posedge clk);
    settle();
    if (venue_forwards < forwards + 5) fail("burst updates were not forwarded back to back");

    for (int venue = 0; venue < VENUES; venue++) begin
      host_read(instrument, venue, rsp);
      if (rsp.entry.channel != chan_t'(venue % CHANNELS) || rsp.entry.halted != halted[venue] ||
          rsp.entry.bid.price != price_t'(bid_price[venue]) ||
          rsp.entry.bid.size != size_t'(bid_size[venue]) ||
          rsp.entry.ask.price != price_t'(ask_price[venue]) ||
          rsp.entry.ask.size != size_t'(ask_size[venue])) begin
        fail($sformatf("venue %0d entry %h after the burst", venue, rsp.entry));
      end
    end
    if (rsp.cons.view.bid_price != price_t'(299) || rsp.cons.view.bid_venues != 8'b0010_0000 ||
        rsp.cons.view.ask_price != price_t'(351) || rsp.cons.view.ask_venues != 8'b0100_0000) begin
      fail($sformatf("consolidated view %h after the best venue cleared", rsp.cons.view));
    end
  endtask

  // RANDOM TRAFFIC
  function automatic book_upd_t random_update();
    chan_t   channel;
    int      instrument;
    int      venue;
    action_e action;
    side_e   side;
    int      pick;
    bit      replay;
    bit      epoch;
    channel = chan_t'($urandom % CHANNELS);
    if ($urandom % 1000 < 6) return make_token(channel, token_e'($urandom % 3));
    instrument = ($urandom % 2 != 0) ? int'($urandom % 3) : int'($urandom % INSTRUMENTS);
    venue = ($urandom % 10 == 0) ? int'($urandom % VENUES) : int'(channel) % VENUES;
    side = side_e'($urandom % 2);
    pick = int'($urandom % 100);
    if (pick < 30) action = ACT_QUOTE2;
    else if (pick < 60) action = ACT_QUOTE1;
    else if (pick < 80) action = ACT_CLEAR;
    else if (pick < 90) action = ACT_HALT;
    else action = ACT_IGNORE;
    // Clear the side of the venue now at best
    if (action == ACT_CLEAR && $urandom % 2 == 0) begin
      view_t view;
      view = m_view[instrument];
      for (int index = 0; index < VENUES; index++) begin
        if (side == SIDE_BID ? view.bid_venues[index] : view.ask_venues[index]) venue = index;
      end
    end
    replay = ($urandom % 5 == 0);
    epoch  = ($urandom % 4 == 0) ? !m_epoch[int'(channel)] : m_epoch[int'(channel)];
    return make_message(
        channel,
        instrument,
        venue,
        action,
        side,
        100 + int'($urandom % 4),
        int'($urandom % 4),
        102 + int'($urandom % 4),
        int'($urandom % 4),
        replay,
        epoch,
        ($urandom % 3) != 0
    );
  endfunction

  task automatic random_traffic(int operations, bit reset_midway);
    int reset_at;
    bit burst;
    reset_at = reset_midway ? operations / 3 + int'($urandom % (operations / 3)) : -1;
    burst = 1'b1;
    for (int index = 0; index < operations; index++) begin
      // Bursts fill every slot, quiet stretches leave slots to the sweep
      if (index % 200 == 0) burst = ($urandom % 2) != 0;
      if (index == reset_at) begin
        apply_reset(2 + int'($urandom % 5));
        resets_in_traffic++;
        every_change = {$urandom, $urandom};
        wait_init();
      end
      while (update_queue.size() > 1) @(posedge clk);
      update_queue.push_back(random_update());
      if ($urandom % 50 == 0 && !read_pending && read_queue.size() == 0) begin
        read_queue.push_back('{instrument: inst_t'($urandom % INSTRUMENTS),
                             venue: venue_t'($urandom % VENUES), consolidated: 1'b0});
      end
      if (!burst && $urandom % 2 == 0) repeat (1 + $urandom % 10) @(posedge clk);
    end
  endtask

  task automatic drain();
    int guard;
    start_test("drain");
    while (update_queue.size() != 0 || upd_valid) @(posedge clk);
    credit_mode = 1;
    reissue_enable = 1'b1;
    guard = 0;
    while ((dirty_list.size() != 0 || reissue_valid || events.size() != 0 ||
            expected_recs.size() != 0) && guard < 100000) begin
      @(posedge clk);
      guard++;
    end
    settle(40);
    for (int instrument = 0; instrument < INSTRUMENTS; instrument++) begin
      if (m_dirty[instrument]) fail($sformatf("instrument %0d still dirty", instrument));
      if (delivered_valid[instrument] && delivered[instrument] != m_view[instrument]) begin
        fail($sformatf("instrument %0d: last record is not its final view", instrument));
      end
    end
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    every_change       = {$urandom, $urandom};
    rec_credit         = 1'b1;
    marker_credit      = 1'b1;
    upd                = '0;
    book_read_req      = '0;
    reissue_instrument = '0;
    for (int channel = 0; channel < CHANNELS; channel++) next_seq[channel] = seq_t'($urandom);
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait_init();

    // Directed tests run in every-change and consolidated modes alike
    book_token_after_reset();
    book_replay_epoch_stamp();
    book_reissue_after_flip();
    book_dirty_push_once();
    book_replayed_halt();
    book_fresh_reuse();
    book_ce_forward_after_write();
    book_ce_pass_wrap_in_flight();
    book_shared_bank_burst();
    book_replay_merge_stale_owner();

    start_test("random");
    credit_mode = 0;
    random_traffic(30000, 1'b1);
    random_traffic(30000, 1'b1);
    start_test("random consolidated");
    // Each update takes its mode as it goes on the port, so the mode changes with the port idle
    while (update_queue.size() != 0 || upd_valid) @(posedge clk);
    every_change = '0;
    random_traffic(20000, 1'b0);
    drain();

    $display("records %0d markers %0d pushes %0d reissues %0d replay drops %0d refused sides %0d",
             records_seen, markers_seen, pushes_seen, reissues_sent, replay_drops, refused_sides);
    $display("flips %0d merges %0d reuses %0d pass ends %0d resets in traffic %0d", flips, merges,
             reuses, pass_ends, resets_in_traffic);
    $display("forwarded venue rows %0d consolidated entries %0d", venue_forwards, cons_forwards);
    if (replay_drops != model_drops)
      fail($sformatf("replay drops %0d, model %0d", replay_drops, model_drops));
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (applied_counts[channel] != model_applied[channel])
        fail($sformatf("channel %0d counted %0d applied messages, model %0d", channel,
                       applied_counts[channel], model_applied[channel]));
    end
    if (errors != 0) $fatal(1, "FAIL: %0d errors, seed %0d", errors, seed);
    $display("PASS tb_hfh_book seed %0d", seed);
    $finish;
  end

  always @(posedge clk) begin
    if (rst_n && u_book.u_hazard.venue_forward) venue_forwards++;
    if (rst_n && u_book.u_hazard.cons_forward) cons_forwards++;
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > WATCHDOG) $fatal(1, "FAIL: watchdog at cycle %0d in %0s", cycle, test_name);
  end

endmodule
