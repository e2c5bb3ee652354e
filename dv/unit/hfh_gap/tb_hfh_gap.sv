// Unit testbench for gap control: timers, token outcomes, records, replay admission and events.
module tb_hfh_gap;

  import hfh_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam hfh_cfg_t CFG = HFH_CFG;
  localparam int CHANNELS = CFG.channels;
  localparam int TEMPLATES = CFG.templates;
  localparam int RECORDS = 4;
  localparam int TIMEOUT_BOUND = 4 * RECORDS * CHANNELS + 200;
  localparam int SCAN_CYCLES = CHANNELS;  // timer resolution: latest offer after t0 + W
  localparam longint unsigned WATCHDOG = 1_500_000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = ~clk;

  // DUT
  chan_cfg_t                       chan_cfg          [ CHANNELS];
  template_t                       templates         [TEMPLATES];
  logic         [MAX_CHANNELS-1:0] chan_epoch;
  time_t                           ptp_time;
  logic                            init_done;
  logic                            hole_evt_valid;
  logic                            hole_evt_ready;
  hole_evt_t                       hole_evt;
  logic                            declare_cmd_valid;
  logic                            declare_cmd_ready;
  declare_cmd_t                    declare_cmd;
  logic                            outcome_valid;
  logic                            outcome_ready;
  outcome_t                        outcome;
  logic                            replay_tvalid;
  logic                            replay_tready;
  logic         [            63:0] replay_tdata;
  logic         [             7:0] replay_tkeep;
  logic                            replay_tlast;
  chan_t                           replay_tdest;
  logic                            replay_beat_valid;
  logic                            replay_beat_ready;
  pay_beat_t                       replay_beat;
  replay_desc_t                    replay_desc;
  logic                            replay_done_valid;
  chan_t                           replay_done_channel;
  logic                            evt_tvalid;
  logic                            evt_tready;
  logic         [     EVENT_W-1:0] evt_tdata;
  stat_inc_t                       stat_inc;
  logic                            chan_cfg_wr_valid;
  chan_cfg_wr_t                    chan_cfg_wr;

  hfh_gap #(
      .CFG(CFG)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .chan_cfg_wr_valid(chan_cfg_wr_valid),
      .chan_cfg_wr      (chan_cfg_wr),
      .templates        (templates),
      .chan_epoch       (chan_epoch),
      .ptp_time         (ptp_time),
      .init_done        (init_done),
      .hole_evt_valid   (hole_evt_valid),
      .hole_evt_ready   (hole_evt_ready),
      .hole_evt         (hole_evt),
      .declare_cmd_valid(declare_cmd_valid),
      .declare_cmd_ready(declare_cmd_ready),
      .declare_cmd      (declare_cmd),
      .outcome_valid    (outcome_valid),
      .outcome_ready    (outcome_ready),
      .outcome          (outcome),
      .replay_tvalid    (replay_tvalid),
      .replay_tready    (replay_tready),
      .replay_tdata     (replay_tdata),
      .replay_tkeep     (replay_tkeep),
      .replay_tlast     (replay_tlast),
      .replay_tdest     (replay_tdest),
      .replay_beat_valid(replay_beat_valid),
      .replay_beat_ready(replay_beat_ready),
      .replay_beat      (replay_beat),
      .replay_desc      (replay_desc),
      .replay_done_valid  (replay_done_valid),
      .replay_done_channel(replay_done_channel),
      .evt_tvalid       (evt_tvalid),
      .evt_tready       (evt_tready),
      .evt_tdata        (evt_tdata),
      .stat_inc         (stat_inc)
  );

  // CONFIGURATION BROADCAST
  // Plays hfh_csr: a changed channel word is sent whole, one channel a cycle, and every channel
  // is sent again after a reset.
  chan_cfg_t cfg_sent [CHANNELS];
  bit        cfg_known[CHANNELS];
  bit        cfg_pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_cfg_wr_valid <= 1'b0;
      foreach (cfg_known[channel]) cfg_known[channel] = 0;
      cfg_pending = 1;
    end else begin
      bit found;
      found = 0;
      chan_cfg_wr_valid <= 1'b0;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (!found && (!cfg_known[channel] || cfg_sent[channel] != chan_cfg[channel])) begin
          found = 1;
          chan_cfg_wr_valid <= 1'b1;
          chan_cfg_wr <= '{channel: chan_t'(channel), cfg: chan_cfg[channel]};
          cfg_sent[channel] = chan_cfg[channel];
          cfg_known[channel] = 1;
        end
      end
      cfg_pending = found;
    end
  end

  // Returns once every configuration change has reached the unit
  task automatic sync_config();
    @(posedge clk);
    while (cfg_pending) @(posedge clk);
    repeat (2) @(posedge clk);
  endtask

  // TEST CONTROLS
  int unsigned     seed;
  int unsigned     errors;
  longint unsigned cycle;  // cycles since the last reset release
  int unsigned     declare_ready_percent;
  int unsigned     outcome_hold_percent;
  int unsigned     event_ready_percent;
  int unsigned     forward_ready_percent;
  bit              event_hold;  // event sink held off
  bit              unchecked;  // traffic the model does not follow
  longint          holes_queued;
  longint          holes_taken;
  int unsigned     events_seen;
  int unsigned     packets_forwarded;
  int unsigned     stories_done;

  // REFERENCE MODEL
  typedef struct {
    bit       open;
    bit       done;
    longint   lo;
    longint   hi;
    longint   frontier;
    session_t session;
    bit       epoch;
    longint   opened;
  } record_model_t;

  typedef struct {
    event_t beat;
    longint earliest;  // no stamp may be older
  } expected_event_t;

  typedef struct packed {
    logic [63:0] data;
    logic [7:0]  keep;
    logic        last;
    chan_t       dest;
  } replay_in_t;

  typedef struct packed {
    pay_beat_t    beat;
    replay_desc_t desc;
  } forward_t;

  hole_evt_t   hole_q      [       $];
  outcome_t    outcome_q   [       $];
  replay_in_t  replay_q    [       $];
  longint      armed_at    [CHANNELS];  // accepted open, -1 when idle
  hole_id_t    armed_hole  [CHANNELS];  // name of the hole the timer runs for
  bit          timer_armed [CHANNELS];
  int          declares    [CHANNELS];  // declare commands taken
  longint      declare_seen[CHANNELS];  // first cycle the command was offered
  longint      accepted_at [       $];  // acceptance cycles of hole events, in order
  int unsigned stat_seen   [int unsigned];

  // HELPERS
  function automatic int unsigned pick(int unsigned low, int unsigned high);
    /* verilator no_inline_task */
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    /* verilator no_inline_task */
    return ($urandom % 100) < percent;
  endfunction

  // Records and expected events of every channel
  class gap_model;
    record_model_t records[CHANNELS][RECORDS];
    expected_event_t ordered[CHANNELS][$];  // events of tokens, in order
    expected_event_t loose[CHANNELS][$];  // record closures, in any order
    forward_t forward_q[$];
    int unsigned stat_expected[int unsigned];
    longint now;
    int unsigned dropped;
    int unsigned failures;

    function void clear();
      for (int channel = 0; channel < CHANNELS; channel++) begin
        ordered[channel].delete();
        loose[channel].delete();
        for (int slot = 0; slot < RECORDS; slot++) records[channel][slot] = '{default: 0};
      end
      forward_q.delete();
      stat_expected.delete();
    endfunction

    static function event_t make_event(event_e kind, int channel, longint lo, longint hi,
                                       session_t session, bit epoch, int cause, outcome_e result,
                                       bit late, bit at_cap);
      event_t beat;
      beat = '0;
      beat.kind = kind;
      beat.channel = 8'(channel);
      beat.lo = seq_t'(lo);
      beat.hi = seq_t'(hi);
      beat.session = session;
      beat.epoch = epoch;
      unique case (kind)
        EVENT_ABANDONED: beat.flags = {3'(cause), 4'b0000};
        EVENT_DECLARED: beat.flags = {3'b000, result, late, at_cap};
        EVENT_LATE_ABORT, EVENT_SESSION: beat.flags = {3'b000, result, 2'b00};
        default: beat.flags = '0;
      endcase
      return beat;
    endfunction

    function void expect_ordered(event_t beat);
      ordered[beat.channel].push_back('{beat: beat, earliest: now});
    endfunction

    function void expect_loose(event_t beat);
      loose[beat.channel].push_back('{beat: beat, earliest: now});
    endfunction

    function void count_stat(int unsigned id);
      if (stat_expected.exists(id)) stat_expected[id]++;
      else stat_expected[id] = 1;
    endfunction

    function bit channel_quiet(int channel);
      return ordered[channel].size() == 0 && loose[channel].size() == 0;
    endfunction

    // Events of one token outcome, in order
    function void model_outcome(hole_evt_t hole, outcome_e result, bit epoch_now, bit replay_on);
      int     channel;
      token_e kind;
      bit     ranged;
      bit     close;
      int     cause;
      bit     epoch;
      channel = hole.channel;
      epoch = epoch_now;
      kind = (hole.kind == HOLE_SESSION) ? TOKEN_SESSION :
          ((hole.kind == HOLE_ABORT && hole.delivered_any) ? TOKEN_ABORT : TOKEN_GAP);
      ranged = (hole.kind == HOLE_DECLARED) || (hole.kind == HOLE_ABORT && hole.declared_now);
      close = (kind == TOKEN_SESSION) || (result != OUTCOME_REUSE);
      cause = (kind == TOKEN_SESSION) ? 4 : ((result == OUTCOME_MERGE) ? 2 : 3);
      if (close) begin
        for (int slot = 0; slot < RECORDS; slot++) begin
          if (records[channel][slot].open) begin
            expect_ordered(make_event(
                           EVENT_ABANDONED,
                           channel,
                           records[channel][slot].lo,
                           records[channel][slot].hi,
                           records[channel][slot].session,
                           records[channel][slot].epoch,
                           cause,
                           OUTCOME_FLIP,
                           0,
                           0
                           ));
            records[channel][slot].open = 0;
            // A closure the record owed is replaced by this one
            for (int item = loose[channel].size() - 1; item >= 0; item--) begin
              if (loose[channel][item].beat.lo == seq_t'(records[channel][slot].lo)) begin
                loose[channel].delete(item);
              end
            end
          end
        end
      end
      if (kind == TOKEN_SESSION && hole.lo != hole.hi) begin
        expect_ordered(
            make_event(
            EVENT_ABANDONED, channel, hole.lo, hole.hi, hole.session, epoch, 5, OUTCOME_FLIP, 0, 0
            ));
      end
      unique case (kind)
        TOKEN_SESSION: begin
          expect_ordered(make_event(
                         EVENT_SESSION,
                         channel,
                         hole.new_first,
                         hole.new_first,
                         hole.new_session,
                         epoch,
                         0,
                         result,
                         0,
                         0
                         ));
          if (hole.prev_valid) begin
            expect_ordered(make_event(
                           EVENT_SESSION_END, channel, hole.hi, hole.hi, hole.session, epoch, 0,
                           OUTCOME_FLIP, 0, 0));
          end
        end
        TOKEN_ABORT:
        expect_ordered(
            make_event(
            EVENT_LATE_ABORT, channel, hole.lo, hole.hi, hole.session, epoch, 0, result, 0, 0));
        default:
        expect_ordered(make_event(
                       EVENT_DECLARED,
                       channel,
                       hole.lo,
                       hole.hi,
                       hole.session,
                       epoch,
                       0,
                       result,
                       hole.kind == HOLE_ABORT,
                       hole.at_cap
                       ));
      endcase
      if (kind == TOKEN_ABORT && ranged) begin
        expect_ordered(
            make_event(
            EVENT_DECLARED, channel, hole.lo, hole.hi, hole.session, epoch, 0, result, 1, 0));
      end
      if (ranged && hole.lo != hole.hi) begin
        int free_slot;
        int extended;
        free_slot = -1;
        extended  = -1;
        // A REUSE range that continues an open record of the same epoch extends it
        for (int slot = RECORDS - 1; slot >= 0; slot--) begin
          if (!close && records[channel][slot].open && records[channel][slot].hi == hole.lo &&
              records[channel][slot].session == hole.session &&
              records[channel][slot].epoch == epoch) begin
            extended = slot;
          end
        end
        for (int slot = RECORDS - 1; slot >= 0; slot--) begin
          if (!records[channel][slot].open) free_slot = slot;
        end
        if (result == OUTCOME_MERGE) begin
          expect_ordered(
              make_event(
              EVENT_ABANDONED, channel, hole.lo, hole.hi, hole.session, epoch, 2, OUTCOME_FLIP, 0, 0
              ));
        end else if (!replay_on) begin
          expect_ordered(
              make_event(
              EVENT_ABANDONED, channel, hole.lo, hole.hi, hole.session, epoch, 0, OUTCOME_FLIP, 0, 0
              ));
        end else if (extended >= 0) begin
          records[channel][extended].hi = hole.hi;
          expect_ordered(
              make_event(
              EVENT_REQUEST, channel, hole.lo, hole.hi, hole.session, epoch, 0, OUTCOME_FLIP, 0, 0
              ));
        end else if (free_slot < 0) begin
          expect_ordered(
              make_event(
              EVENT_ABANDONED, channel, hole.lo, hole.hi, hole.session, epoch, 6, OUTCOME_FLIP, 0, 0
              ));
        end else begin
          records[channel][free_slot] = '{
              open: 1,
              done: 0,
              lo: hole.lo,
              hi: hole.hi,
              frontier: hole.lo,
              session: hole.session,
              epoch: epoch,
              opened: -1
          };
          expect_ordered(
              make_event(
              EVENT_REQUEST, channel, hole.lo, hole.hi, hole.session, epoch, 0, OUTCOME_FLIP, 0, 0
              ));
        end
      end
    endfunction

    // Replay admission from the record state, and what the port must forward
    function void model_replay(int channel, longint first, int count, session_t session,
                               replay_in_t beats[$], bit enable, bit replay_on, bit epoch_now);
      int matched;
      matched = -1;
      if (!enable) begin
        count_stat(GLOBAL_STAT_BASE + STAT_REPLAY_NO_CHAN);
        dropped++;
        return;
      end
      for (int slot = 0; slot < RECORDS; slot++) begin
        record_model_t r;
        r = records[channel][slot];
        if (matched < 0 && replay_on && r.open && !r.done &&
            r.epoch == epoch_now && r.session == session && first <= r.frontier &&
            r.frontier < first + count) begin
          matched = slot;
        end
      end
      if (matched < 0) begin
        count_stat(CHAN_STAT_BASE + 16 * channel + STAT_CHAN_REPLAY_DROP);
        dropped++;
        return;
      end
      begin
        longint   upper;
        forward_t item;
        upper = (first + count < records[channel][matched].hi) ? first + count :
            records[channel][matched].hi;
        item = '0;
        item.desc.channel = chan_t'(channel);
        item.desc.epoch = records[channel][matched].epoch;
        item.desc.first_seq = seq_t'(records[channel][matched].frontier);
        item.desc.count = count_t'(upper - records[channel][matched].frontier);
        item.desc.skip = count_t'(records[channel][matched].frontier - first);
        item.desc.template_id = chan_cfg[channel].template_id;
        item.desc.venue = chan_cfg[channel].venue;
        item.desc.key_kind = chan_cfg[channel].key_kind;
        item.desc.every_change = chan_cfg[channel].every_change;
        foreach (beats[index]) begin
          item.beat.data = beats[index].data;
          item.beat.keep = beats[index].keep;
          item.beat.last = beats[index].last;
          item.beat.first = (index == 0);
          item.beat.aborted = 1'b0;
          forward_q.push_back(item);
        end
        records[channel][matched].frontier = upper;
        if (upper == records[channel][matched].hi) begin
          records[channel][matched].done = 1;
          records[channel][matched].open = 0;
          expect_loose(make_event(
                       EVENT_RECOVERED,
                       channel,
                       records[channel][matched].lo,
                       records[channel][matched].hi,
                       records[channel][matched].session,
                       records[channel][matched].epoch,
                       0,
                       OUTCOME_FLIP,
                       0,
                       0
                       ));
        end
      end
    endfunction

    // A replay packet cut short at k moves its record's frontier back and asks for the rest again
    function void rewind(int channel, longint k);
      for (int slot = 0; slot < RECORDS; slot++) begin
        record_model_t r;
        r = records[channel][slot];
        if ((r.open || r.done) && r.lo <= k && k < (r.done ? r.hi : r.frontier)) begin
          for (int item = loose[channel].size() - 1; item >= 0; item--) begin
            if (loose[channel][item].beat.kind == EVENT_RECOVERED &&
                loose[channel][item].beat.lo == seq_t'(r.lo)) begin
              loose[channel].delete(item);
            end
          end
          records[channel][slot].open = 1;
          records[channel][slot].done = 0;
          records[channel][slot].frontier = k;
          expect_ordered(make_event(EVENT_REQUEST, channel, k, r.hi, r.session, r.epoch, 0,
                                    OUTCOME_FLIP, 0, 0));
        end
      end
    endfunction

    // A timeout closes the record no earlier than its timeout and within one walk of the records
    function void check_timeout(int channel, event_t got, longint limit);
      for (int slot = 0; slot < RECORDS; slot++) begin
        if (records[channel][slot].open && records[channel][slot].lo == longint'(got.lo)) begin
          longint limit;
          limit = chan_cfg[channel].recovery_timeout;
          if (longint'(got.stamp) < records[channel][slot].opened + limit ||
              longint'(got.stamp) > records[channel][slot].opened + limit + TIMEOUT_BOUND) begin
            $display("ERROR: channel %0d record [%0d, %0d) timed out at %0d, opened %0d, limit %0d",
                     channel, got.lo, got.hi, got.stamp, records[channel][slot].opened, limit);
            failures++;
          end
          records[channel][slot].open = 0;
        end
      end
    endfunction

    // Replay packet with a header laid out by the template
    function void build_replay(ref replay_in_t beats[$], input template_t layout, input int channel,
                               input longint first, input int count, input session_t session,
                               input int extra_bytes);
      byte unsigned bytes[$];
      int           size;
      size = layout.header_bytes + extra_bytes;
      for (int index = 0; index < size; index++) bytes.push_back(8'($urandom));
      put_field(bytes, layout.seq, longint'(first), layout.little_endian);
      put_field(bytes, layout.count, longint'(count), layout.little_endian);
      put_field(bytes, layout.session, longint'(session), layout.little_endian);
      for (int index = 0; index < size; index += 8) begin
        replay_in_t beat;
        beat = '0;
        beat.dest = chan_t'(channel);
        for (int lane = 0; lane < 8; lane++) begin
          if (index + lane < size) begin
            beat.data[8*lane+:8] = bytes[index+lane];
            beat.keep[lane] = 1'b1;
          end else begin
            beat.data[8*lane+:8] = 8'($urandom);
          end
        end
        beat.last = (index + 8 >= size);
        beats.push_back(beat);
      end
    endfunction

    static function void put_field(ref byte unsigned bytes[$], input field_t field,
                                   input longint value, input bit little);
      int width;
      int at;
      width = (field.bytes > 8) ? 8 : field.bytes;
      for (int index = 0; index < width; index++) begin
        at = int'(field.offset) + (little ? index : width - 1 - index);
        if (at < bytes.size()) bytes[at] = 8'(value >> (8 * index));
      end
    endfunction

  endclass

  gap_model model = new;

  // DRIVERS AND MONITORS
  bit hole_busy;
  bit outcome_busy;
  bit replay_busy;
  bit replay_in_packet;  // a replay packet's first beat was taken and its last was not
  longint done_due[$];  // forwarded packets that hfh_arb passes on whole, and when
  chan_t done_channel[$];
  longint cut_at[CHANNELS];  // the channel's next forwarded packet is cut short here, or -1
  replay_desc_t forward_desc;
  bit done_hold;  // hfh_arb holds its completions back
  time_t replay_stamp;  // ptp_time when the current replay packet's first beat was taken

  always @(posedge clk) begin
    if (!rst_n) begin
      hole_evt_valid <= 1'b0;
      outcome_valid <= 1'b0;
      replay_tvalid <= 1'b0;
      declare_cmd_ready <= 1'b0;
      evt_tready <= 1'b0;
      replay_beat_ready <= 1'b0;
      replay_in_packet = 1'b0;
      replay_done_valid <= 1'b0;
      done_due.delete();
      done_channel.delete();
      foreach (cut_at[channel]) cut_at[channel] = -1;
      if (cycle > 1 && (evt_tvalid || declare_cmd_valid || replay_beat_valid || hole_evt_ready ||
                        outcome_ready || replay_tready)) begin
        $display("ERROR cycle %0d: port active in reset", cycle);
        errors++;
      end
    end else begin
      cycle <= cycle + 1;
      ptp_time <= time_t'(cycle + 1);
      model.now = cycle;

      // Declare commands: never before t0 + W of the channel's window
      if (declare_cmd_valid) begin
        int channel;
        longint window;
        channel = declare_cmd.channel;
        window  = (chan_cfg[channel].wait_window <= 1) ? 1 : chan_cfg[channel].wait_window;
        if (declare_seen[channel] < 0) declare_seen[channel] = cycle;
        if (timer_armed[channel] && declare_cmd.hole_id != armed_hole[channel]) begin
          $display("ERROR cycle %0d: declare for channel %0d names hole %0h, armed for %0h", cycle,
                   channel, declare_cmd.hole_id, armed_hole[channel]);
          errors++;
        end
        if (!timer_armed[channel] || cycle < armed_at[channel] + window) begin
          $display("ERROR cycle %0d: declare for channel %0d not due (armed %0d at %0d, W %0d)",
                   cycle, channel, timer_armed[channel], armed_at[channel], window);
          errors++;
        end
        if (declare_cmd_ready) begin
          declares[channel]++;
          timer_armed[channel] = 0;
        end
      end
      declare_cmd_ready <= chance(declare_ready_percent);

      // Hole events
      if (hole_evt_valid && hole_evt_ready) begin
        void'(hole_q.pop_front());
        holes_taken++;
        accepted_at.push_back(cycle);
        if (hole_evt.kind == HOLE_OPEN ||
            (hole_evt.kind == HOLE_ABORT && !hole_evt.declared_now && hole_evt.lo != hole_evt.hi)) begin
          timer_armed[hole_evt.channel] = 1;
          armed_at[hole_evt.channel] = cycle;
          armed_hole[hole_evt.channel] = hole_evt.hole_id;
        end else if (hole_evt.kind == HOLE_FILLED || hole_evt.kind == HOLE_DECLARED ||
                     (hole_evt.kind == HOLE_SESSION && hole_evt.token_sent)) begin
          timer_armed[hole_evt.channel] = 0;
        end
        if (!hole_evt.token_sent && hole_evt.lo != hole_evt.hi &&
            (hole_evt.kind == HOLE_SESSION || (hole_evt.kind == HOLE_ABORT && hole_evt.declared_now))) begin
          model.expect_ordered(model.make_event(
                               EVENT_ABANDONED,
                               hole_evt.channel,
                               hole_evt.lo,
                               hole_evt.hi,
                               hole_evt.session,
                               chan_epoch[hole_evt.channel],
                               5,
                               OUTCOME_FLIP,
                               0,
                               0
                               ));
        end
        if (!hole_evt.token_sent && hole_evt.lo == hole_evt.hi && hole_evt.kind == HOLE_SESSION) begin
          model.expect_ordered(model.make_event(
                               EVENT_SESSION,
                               hole_evt.channel,
                               hole_evt.lo,
                               hole_evt.lo,
                               hole_evt.new_session,
                               chan_epoch[hole_evt.channel],
                               0,
                               OUTCOME_REUSE,
                               0,
                               0
                               ));
        end
      end
      if (!hole_evt_valid || hole_evt_ready) begin
        hole_evt_valid <= (hole_q.size() != 0);
        if (hole_q.size() != 0) hole_evt <= hole_q[0];
      end

      // Outcomes
      if (outcome_valid && outcome_ready) begin
        void'(outcome_q.pop_front());
      end
      if (!outcome_valid || outcome_ready) begin
        outcome_valid <= (outcome_q.size() != 0) && !chance(outcome_hold_percent);
        if (outcome_q.size() != 0) outcome <= outcome_q[0];
      end

      // Replay input
      if (replay_tvalid && replay_tready) begin
        void'(replay_q.pop_front());
        if (!replay_in_packet) replay_stamp = ptp_time;
        replay_in_packet = !replay_tlast;
      end
      if (!replay_tvalid || replay_tready) begin
        if (replay_q.size() != 0 && chance(90)) begin
          replay_tvalid <= 1'b1;
          replay_tdata  <= replay_q[0].data;
          replay_tkeep  <= replay_q[0].keep;
          replay_tlast  <= replay_q[0].last;
          replay_tdest  <= replay_q[0].dest;
        end else begin
          replay_tvalid <= 1'b0;
        end
      end

      // Completion of each forwarded packet as hfh_arb reports it: whole, or cut short at k
      if (replay_beat_valid && replay_beat_ready) begin
        if (replay_beat.first) forward_desc = replay_desc;
        if (replay_beat.last && cut_at[forward_desc.channel] >= 0) begin
          hole_evt_t cut;
          cut = new_hole(HOLE_REPLAY, forward_desc.channel, cut_at[forward_desc.channel],
                         forward_desc.first_seq + seq_t'(forward_desc.count), '0);
          queue_hole(cut);
          model.rewind(forward_desc.channel, cut_at[forward_desc.channel]);
          cut_at[forward_desc.channel] = -1;
        end else if (replay_beat.last) begin
          done_due.push_back(cycle + pick(1, 30));
          done_channel.push_back(forward_desc.channel);
        end
      end
      replay_done_valid <= 1'b0;
      if (!done_hold && done_due.size() != 0 && done_due[0] <= cycle) begin
        replay_done_valid   <= 1'b1;
        replay_done_channel <= done_channel.pop_front();
        void'(done_due.pop_front());
      end

      // Forwarded replay
      if (replay_beat_valid && replay_beat_ready && !unchecked) begin
        if (model.forward_q.size() == 0) begin
          $display("ERROR cycle %0d: unexpected forwarded replay beat", cycle);
          errors++;
        end else begin
          forward_t expected;
          expected = model.forward_q.pop_front();
          expected.desc.stamp = replay_stamp;
          if (replay_beat !== expected.beat ||
              (replay_beat.first && replay_desc !== expected.desc)) begin
            $display(
                "ERROR cycle %0d: forwarded beat mismatch first %0d desc ch %0d seq %0d n %0d e %0d, expected ch %0d seq %0d n %0d e %0d",
                cycle, replay_beat.first, replay_desc.channel, replay_desc.first_seq,
                replay_desc.count, replay_desc.epoch, expected.desc.channel,
                expected.desc.first_seq, expected.desc.count, expected.desc.epoch);
            errors++;
          end
          if (replay_beat.last) packets_forwarded++;
        end
      end
      replay_beat_ready <= chance(forward_ready_percent);

      // Events
      if (evt_tvalid && evt_tready && !unchecked) begin
        event_t got;
        event_t masked;
        int channel;
        bit found;
        got = event_t'(evt_tdata);
        masked = got;
        masked.stamp = '0;
        channel = got.channel;
        found = 0;
        events_seen++;
        if (channel >= CHANNELS) begin
          $display("ERROR cycle %0d: event for channel %0d", cycle, channel);
          errors++;
        end else begin
          if (model.ordered[channel].size() != 0 && masked == model.ordered[channel][0].beat) begin
            if (longint'(got.stamp) < model.ordered[channel][0].earliest) begin
              $display("ERROR cycle %0d: event stamp %0d before its cause", cycle, got.stamp);
              errors++;
            end
            void'(model.ordered[channel].pop_front());
            found = 1;
          end
          for (int item = 0; item < model.loose[channel].size() && !found; item++) begin
            if (masked == model.loose[channel][item].beat) begin
              model.loose[channel].delete(item);
              found = 1;
            end
          end
          if (!found) begin
            $display(
                "ERROR cycle %0d: unexpected event kind %0d ch %0d [%0d, %0d) session %0d flags %b epoch %0d",
                cycle, got.kind, channel, got.lo, got.hi, got.session, got.flags, got.epoch);
            if (model.ordered[channel].size() != 0) begin
              $display("  expected kind %0d [%0d, %0d) session %0d flags %b epoch %0d",
                       model.ordered[channel][0].beat.kind, model.ordered[channel][0].beat.lo,
                       model.ordered[channel][0].beat.hi, model.ordered[channel][0].beat.session,
                       model.ordered[channel][0].beat.flags, model.ordered[channel][0].beat.epoch);
            end
            errors++;
          end
          if (got.kind == EVENT_REQUEST) begin
            for (int slot = 0; slot < RECORDS; slot++) begin
              if (model.records[channel][slot].open && model.records[channel][slot].opened < 0 &&
                  model.records[channel][slot].lo == longint'(got.lo)) begin
                model.records[channel][slot].opened = longint'(got.stamp);
              end
            end
          end
          if (got.kind == EVENT_ABANDONED && got.flags[6:4] == 3'd1) begin
            model.check_timeout(channel, got, chan_cfg[channel].recovery_timeout);
          end
        end
      end
      evt_tready <= !event_hold && chance(event_ready_percent);

      // Statistics
      if (stat_inc.valid) begin
        if (stat_seen.exists(stat_inc.id)) stat_seen[stat_inc.id]++;
        else stat_seen[stat_inc.id] = 1;
      end
    end
  end

  // STIMULUS TASKS
  function automatic hole_evt_t new_hole(hole_kind_e kind, int channel, longint lo, longint hi,
                                         session_t session);
    /* verilator no_inline_task */
    hole_evt_t hole;
    hole = '0;
    hole.kind = kind;
    hole.channel = chan_t'(channel);
    hole.lo = seq_t'(lo);
    hole.hi = seq_t'(hi);
    hole.session = session;
    hole.hole_id = hole_id_t'($urandom);
    return hole;
  endfunction

  // A template without a session field has session zero
  function automatic session_t channel_session(int channel);
    return (templates[chan_cfg[channel].template_id].session.bytes == 0) ? '0 :
        session_t'(channel + 100);
  endfunction

  function automatic void queue_hole(hole_evt_t hole);
    holes_queued++;
    hole_q.push_back(hole);
  endfunction

  // Returns once this event is taken, whatever waits behind it
  task automatic send_hole(hole_evt_t hole);
    longint number;
    number = holes_queued + 1;
    queue_hole(hole);
    while (holes_taken < number && hole_q.size() != 0) @(posedge clk);
    @(posedge clk);
  endtask

  // Token outcome as the book would report it, epoch flipped first on FLIP
  task automatic send_outcome(hole_evt_t hole, outcome_e result);
    outcome_t item;
    if (result == OUTCOME_FLIP) chan_epoch[hole.channel] = !chan_epoch[hole.channel];
    item.channel = hole.channel;
    item.token_kind = (hole.kind == HOLE_SESSION) ? TOKEN_SESSION :
        ((hole.kind == HOLE_ABORT && hole.delivered_any) ? TOKEN_ABORT : TOKEN_GAP);
    item.outcome = result;
    model.model_outcome(hole, result, chan_epoch[hole.channel], chan_cfg[hole.channel].replay_on);
    outcome_q.push_back(item);
    while (outcome_q.size() != 0) @(posedge clk);
    // The book's epoch moves on only after this outcome's events are out
    wait_quiet(hole.channel, "outcome");
  endtask

  task automatic wait_quiet(int channel, string name);
    longint start;
    start = cycle;
    while (!model.channel_quiet(
        channel
    )) begin
      @(posedge clk);
      if (cycle - start > 100_000) begin
        $display("ERROR: %s on channel %0d left %0d model.ordered and %0d model.loose events",
                 name, channel, model.ordered[channel].size(), model.loose[channel].size());
        if (model.ordered[channel].size() != 0)
          $display(
              "  next kind %0d [%0d, %0d)",
              model.ordered[channel][0].beat.kind,
              model.ordered[channel][0].beat.lo,
              model.ordered[channel][0].beat.hi
          );
        errors++;
        model.ordered[channel].delete();
        model.loose[channel].delete();
        break;
      end
    end
  endtask

  // Replay packet with a header laid out by the channel's template
  task automatic send_replay(int channel, longint first, int count, session_t session,
                             int extra_bytes, bit model_it);
    template_t  layout;
    replay_in_t beats  [$];
    layout = templates[chan_cfg[channel].template_id];
    model.build_replay(beats, layout, channel, first, count, session, extra_bytes);
    // A layout without a session field reads session zero
    if (layout.session.bytes == 0) session = '0;
    if (model_it)
      model.model_replay(channel, first, count, session, beats, chan_cfg[channel].enable,
                         chan_cfg[channel].replay_on, chan_epoch[channel]);
    foreach (beats[index]) replay_q.push_back(beats[index]);
  endtask

  task automatic wait_replay_drained();
    longint start;
    start = cycle;
    while (replay_q.size() != 0 || replay_tvalid || model.forward_q.size() != 0) begin
      @(posedge clk);
      if (cycle - start > 100_000) begin
        $display("ERROR: replay did not drain (%0d in, %0d forwarded left)", replay_q.size(),
                 model.forward_q.size());
        errors++;
        break;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  // Declared gap for a channel, by timer, with the outcome the book gives
  task automatic declared_gap(int channel, longint lo, longint hi, outcome_e result);
    hole_evt_t hole;
    int        declared_count;
    longint    start;
    declared_count = declares[channel];
    send_hole(new_hole(HOLE_OPEN, channel, lo, hi, channel_session(channel)));
    start = cycle;
    while (declares[channel] == declared_count) begin
      @(posedge clk);
      if (cycle - start > 100_000) begin
        $display("ERROR: channel %0d window never expired", channel);
        errors++;
        return;
      end
    end
    hole = new_hole(HOLE_DECLARED, channel, lo, hi, channel_session(channel));
    hole.token_sent = 1'b1;
    send_hole(hole);
    repeat (pick(1, 20)) @(posedge clk);
    send_outcome(hole, result);
  endtask

  // Replay of a record in pieces, with copies and strays that must be dropped
  task automatic replay_record(int channel, longint lo, longint hi);
    longint   position;
    session_t session;
    session  = channel_session(channel);
    position = lo;
    while (position < hi) begin
      int count;
      count = pick(1, 6);
      if (chance(20)) send_replay(channel, position + 1, count, session, pick(0, 40), 1);
      if (chance(15)) send_replay(channel, position, count, session + 1, pick(0, 40), 1);
      if (chance(20) && position > lo) begin
        send_replay(channel, lo, int'(position - lo), session, pick(0, 20), 1);
      end
      send_replay(channel, position - (chance(30) ? 1 : 0), count + 1, session, pick(0, 60), 1);
      position = records_frontier(channel, lo);
      wait_replay_drained();
      if (position == -1) break;
    end
  endtask

  function automatic longint records_frontier(int channel, longint lo);
    for (int slot = 0; slot < RECORDS; slot++) begin
      if (model.records[channel][slot].lo == lo && model.records[channel][slot].session ==
          channel_session(
              channel
          )) begin
        return model.records[channel][slot].done ? model.records[channel][slot].hi :
            model.records[channel][slot].frontier;
      end
    end
    return -1;
  endfunction

  // Returns during the given cycle, after its register updates
  task automatic wait_cycle(longint target);
    while (cycle < target) begin
      @(posedge clk);
      #0.5;
    end
  endtask

  // DIRECTED TESTS
  task automatic test_expiry();
    hole_evt_t hole;
    longint    t0;
    // A fill in cycle t0 + W - 1 is silent
    chan_cfg[1].wait_window = 16'd20;
    sync_config();
    declare_ready_percent = 100;
    declare_seen[1] = -1;
    send_hole(new_hole(HOLE_OPEN, 1, 100, 110, channel_session(1)));
    t0 = armed_at[1];
    wait_cycle(t0 + 20 - 2);
    queue_hole(new_hole(HOLE_FILLED, 1, 100, 110, channel_session(1)));
    while (hole_q.size() != 0) @(posedge clk);
    repeat (40) @(posedge clk);
    if (accepted_at[$] != t0 + 19 || declare_seen[1] >= 0) begin
      $display("ERROR: fill at t0 + W - 1 (cycle %0d, t0 %0d) was not silent, command at %0d",
               accepted_at[$], t0, declare_seen[1]);
      errors++;
    end

    // With no fill the command is offered in cycle t0 + W
    declare_seen[1] = -1;
    send_hole(new_hole(HOLE_OPEN, 1, 200, 210, channel_session(1)));
    t0 = armed_at[1];
    while (declares[1] == 0) @(posedge clk);
    if (declare_seen[1] < t0 + 20 || declare_seen[1] > t0 + 20 + SCAN_CYCLES) begin
      $display("ERROR: window of 20 opened at %0d offered at %0d", t0, declare_seen[1]);
      errors++;
    end
    hole = new_hole(HOLE_NONE, 1, 210, 210, channel_session(1));
    send_hole(hole);

    // A fill that meets the offer withdraws it
    declare_seen[1] = -1;
    declare_ready_percent = 0;
    send_hole(new_hole(HOLE_OPEN, 1, 300, 310, channel_session(1)));
    t0 = armed_at[1];
    while (declare_seen[1] < 0) begin
      @(posedge clk);
      #0.5;
    end
    queue_hole(new_hole(HOLE_FILLED, 1, 300, 310, channel_session(1)));
    while (hole_q.size() != 0) @(posedge clk);
    repeat (5) @(posedge clk);
    if (accepted_at[$] < declare_seen[1] || declare_seen[1] < t0 + 20 ||
        declare_seen[1] > t0 + 20 + SCAN_CYCLES) begin
      $display("ERROR: fill at %0d with offer at %0d, t0 %0d", accepted_at[$], declare_seen[1],
               t0);
      errors++;
    end
    if (declare_cmd_valid) begin
      $display("ERROR: offer not withdrawn after its hole filled");
      errors++;
    end
    declare_ready_percent = 100;

    // Windows of 0 and 1 offer in the next cycle, and several channels due together
    chan_cfg[2].wait_window = 16'd0;
    chan_cfg[3].wait_window = 16'd1;
    sync_config();
    declare_seen[2] = -1;
    declare_seen[3] = -1;
    send_hole(new_hole(HOLE_OPEN, 2, 10, 11, channel_session(2)));
    repeat (3) @(posedge clk);
    if (declare_seen[2] != armed_at[2] + 1) begin
      $display("ERROR: window 0 opened at %0d offered at %0d", armed_at[2], declare_seen[2]);
      errors++;
    end
    send_hole(new_hole(HOLE_OPEN, 3, 10, 11, channel_session(3)));
    repeat (3) @(posedge clk);
    if (declare_seen[3] != armed_at[3] + 1) begin
      $display("ERROR: window 1 opened at %0d offered at %0d", armed_at[3], declare_seen[3]);
      errors++;
    end

    // Windows of 2 and 3 are offered in cycle t0 + W, longer ones within a scan of it
    for (int window = 2; window <= 5; window++) begin
      longint latest;
      chan_cfg[2].wait_window = 16'(window);
      sync_config();
      declare_seen[2] = -1;
      send_hole(new_hole(HOLE_OPEN, 2, 20 * window, 20 * window + 1, channel_session(2)));
      latest = armed_at[2] + window + ((window > 3) ? SCAN_CYCLES : 0);
      repeat (window + 2 + ((window > 3) ? SCAN_CYCLES : 0)) @(posedge clk);
      if (declare_seen[2] < armed_at[2] + window || declare_seen[2] > latest) begin
        $display("ERROR: window %0d opened at %0d offered at %0d", window, armed_at[2],
                 declare_seen[2]);
        errors++;
      end
    end
    for (int index = 0; index < 10; index++) begin
      chan_cfg[(10+index)%CHANNELS].wait_window = 16'd30;
    end
    sync_config();
    for (int index = 0; index < 10; index++) begin
      int channel;
      channel = (10 + index) % CHANNELS;
      declares[channel] = 0;
      queue_hole(new_hole(HOLE_OPEN, channel, 1, 2, channel_session(channel)));
    end
    declare_ready_percent = 50;
    repeat (120 + SCAN_CYCLES) @(posedge clk);
    for (int index = 0; index < 10; index++) begin
      int channel;
      channel = (10 + index) % CHANNELS;
      if (declares[channel] != 1) begin
        $display("ERROR: channel %0d declared %0d times", channel, declares[channel]);
        errors++;
      end
    end
    declare_ready_percent = 100;
    $display("expiry: fills at t0 + W - 1 silent, offers from t0 + W within a scan");
  endtask

  task automatic test_outcomes();
    hole_evt_t hole;
    // FLIP opens a record, REUSE adds a second, MERGE closes both and abandons its range
    declared_gap(4, 1000, 1010, OUTCOME_FLIP);
    wait_quiet(4, "flip");
    declared_gap(4, 1020, 1030, OUTCOME_REUSE);
    wait_quiet(4, "reuse");
    declared_gap(4, 1040, 1050, OUTCOME_MERGE);
    wait_quiet(4, "merge");

    // A REUSE range that continues the open record extends it, and replay recovers the whole
    declared_gap(15, 300, 310, OUTCOME_FLIP);
    declared_gap(15, 310, 325, OUTCOME_REUSE);
    wait_quiet(15, "extension");
    if (model.records[15][0].hi != 325 || model.records[15][1].open) begin
      $display("ERROR: model did not extend the record");
      errors++;
    end
    send_replay(15, 300, 25, channel_session(15), 40, 1);
    wait_replay_drained();
    wait_quiet(15, "extended replay");

    // Replay off abandons the range at once
    chan_cfg[5].replay_on = 1'b0;
    sync_config();
    declared_gap(5, 50, 60, OUTCOME_FLIP);
    wait_quiet(5, "replay off");

    // Four model.records, then one with no free record
    for (int index = 0; index < 5; index++) begin
      declared_gap(6, 100 * index, 100 * index + 10, (index == 0) ? OUTCOME_FLIP : OUTCOME_REUSE);
    end
    wait_quiet(6, "no record");

    // Late aborts: reopened hole, declared at once with and without delivery
    hole = new_hole(HOLE_ABORT, 6, 700, 710, channel_session(6));
    hole.delivered_any = 1'b1;
    hole.token_sent = 1'b1;
    send_hole(hole);
    send_outcome(hole, OUTCOME_FLIP);
    hole = new_hole(HOLE_FILLED, 6, 700, 710, channel_session(6));
    send_hole(hole);
    hole = new_hole(HOLE_ABORT, 6, 720, 730, channel_session(6));
    hole.delivered_any = 1'b1;
    hole.declared_now = 1'b1;
    hole.token_sent = 1'b1;
    send_hole(hole);
    send_outcome(hole, OUTCOME_REUSE);
    hole = new_hole(HOLE_ABORT, 6, 740, 750, channel_session(6));
    hole.declared_now = 1'b1;
    hole.token_sent = 1'b1;
    send_hole(hole);
    send_outcome(hole, OUTCOME_FLIP);
    wait_quiet(6, "late aborts");

    // Old-session ranges are reported at once
    hole = new_hole(HOLE_ABORT, 7, 30, 35, channel_session(7));
    hole.declared_now = 1'b1;
    send_hole(hole);
    hole = new_hole(HOLE_SESSION, 7, 40, 44, channel_session(7));
    send_hole(hole);
    wait_quiet(7, "old session");

    // A first session started without a token is announced at once
    hole = new_hole(HOLE_SESSION, 8, 77, 77, channel_session(8));
    hole.new_session = channel_session(8);
    send_hole(hole);
    wait_quiet(8, "first session");

    // Session token closes model.records whatever the outcome
    declared_gap(7, 60, 70, OUTCOME_FLIP);
    hole = new_hole(HOLE_SESSION, 7, 80, 90, channel_session(7));
    hole.token_sent = 1'b1;
    hole.new_session = 64'd999;
    hole.new_first = 64'd5;
    hole.prev_valid = 1'b1;
    send_hole(hole);
    send_outcome(hole, OUTCOME_REUSE);
    wait_quiet(7, "session");
    $display("outcomes: FLIP, REUSE, MERGE, replay off, no record, aborts and sessions");
  endtask

  // Outcome taken ahead of its token, as the book reports it, without waiting for its events
  task automatic queue_outcome(hole_evt_t hole, outcome_e result);
    outcome_t item;
    if (result == OUTCOME_FLIP) chan_epoch[hole.channel] = !chan_epoch[hole.channel];
    item.channel = hole.channel;
    item.token_kind = TOKEN_GAP;
    item.outcome = result;
    model.model_outcome(hole, result, chan_epoch[hole.channel], chan_cfg[hole.channel].replay_on);
    outcome_q.push_back(item);
    while (outcome_q.size() != 0) @(posedge clk);
    @(posedge clk);
  endtask

  task automatic test_queued_outcomes();
    hole_evt_t tokens[4];
    for (int index = 0; index < 4; index++) begin
      tokens[index] = new_hole(HOLE_DECLARED, 9, 2000 + 20 * index, 2010 + 20 * index,
                               channel_session(9));
      tokens[index].token_sent = 1'b1;
    end
    // Each token's events carry the epoch its own outcome left, although a later FLIP of the
    // channel is already taken when they are sent
    tokens[2].lo = 2030;
    queue_outcome(tokens[0], OUTCOME_REUSE);
    queue_outcome(tokens[1], OUTCOME_FLIP);
    send_hole(tokens[0]);
    send_hole(tokens[1]);
    wait_quiet(9, "queued reuse");

    // Same with a REUSE that extends the open record
    queue_outcome(tokens[2], OUTCOME_REUSE);
    queue_outcome(tokens[3], OUTCOME_FLIP);
    send_hole(tokens[2]);
    send_hole(tokens[3]);
    wait_quiet(9, "queued extension");
    $display("queued outcomes: events carry the epoch of their own token");
  endtask

  task automatic test_replay();
    // A record recovered in pieces, with drops for strays, copies and wrong sessions
    declared_gap(8, 5000, 5040, OUTCOME_FLIP);
    wait_quiet(8, "replay request");
    replay_record(8, 5000, 5040);
    wait_quiet(8, "recovered");

    // Little-endian template without a session field
    chan_cfg[9].template_id = 3'd1;
    sync_config();
    declared_gap(9, 77, 99, OUTCOME_FLIP);
    wait_quiet(9, "request");
    send_replay(9, 77, 30, 0, 16, 1);
    wait_replay_drained();
    wait_quiet(9, "little-endian replay");

    // A replay packet waits after its first beat while its channel's token is out
    begin
      hole_evt_t hole;
      int        waiting_beats;
      declared_gap(8, 6000, 6010, OUTCOME_FLIP);
      wait_quiet(8, "second request");
      hole = new_hole(HOLE_DECLARED, 8, 6020, 6030, channel_session(8));
      hole.token_sent = 1'b1;
      send_hole(hole);
      send_replay(8, 6000, 4, session_t'(108), 20, 0);
      waiting_beats = replay_q.size();
      repeat (50) @(posedge clk);
      if (replay_q.size() != waiting_beats - 1 || replay_tready) begin
        $display("ERROR: replay taken past its first beat while the channel's token was out");
        errors++;
      end
      // The outcome closes the record, so the waiting packet is then dropped
      send_outcome(hole, OUTCOME_FLIP);
      model.count_stat(CHAN_STAT_BASE + 16 * 8 + STAT_CHAN_REPLAY_DROP);
      model.dropped++;
      wait_replay_drained();
      wait_quiet(8, "stalled replay");
    end

    // Disabled channel, replay off and a header past the buffer
    chan_cfg[11].enable = 1'b0;
    sync_config();
    send_replay(11, 1, 1, 0, 10, 1);
    chan_cfg[12].replay_on = 1'b0;
    sync_config();
    send_replay(12, 1, 1, 0, 10, 1);
    chan_cfg[13].template_id = 3'd2;
    sync_config();
    send_replay(13, 1, 1, 0, 10, 0);
    model.count_stat(CHAN_STAT_BASE + 16 * 13 + STAT_CHAN_REPLAY_DROP);
    model.dropped++;
    wait_replay_drained();
    $display("replay: admitted at the frontier, strays dropped, stall while a token is out");
  endtask

  // A replay packet cut short moves its record's frontier back to the first message it did not
  // deliver and asks for the rest again. The next packet of its channel waits for the verdict.
  task automatic test_replay_cut();
    session_t session;
    int       waiting_beats;
    int       cut_channel;
    int       held_channel;
    // Channels 16 and 17, folded into the reduced build
    cut_channel  = 16 % CHANNELS;
    held_channel = 17 % CHANNELS;
    session = channel_session(cut_channel);
    declared_gap(cut_channel, 5100, 5120, OUTCOME_FLIP);
    wait_quiet(cut_channel, "request before cuts");

    // Cut inside the record, then the last packet cut after it reached hi
    cut_at[cut_channel] = 5104;
    send_replay(cut_channel, 5100, 10, session, 8, 1);
    wait_replay_drained();
    wait_quiet(cut_channel, "rest after a cut");
    cut_at[cut_channel] = 5117;
    send_replay(cut_channel, 5104, 16, session, 8, 1);
    wait_replay_drained();
    wait_quiet(cut_channel, "rest after a cut last packet");

    // A cut that delivered nothing, then the rest arrives whole
    cut_at[cut_channel] = 5117;
    send_replay(cut_channel, 5117, 3, session, 8, 1);
    wait_replay_drained();
    wait_quiet(cut_channel, "rest after an empty cut");
    send_replay(cut_channel, 5117, 3, session, 8, 1);
    wait_replay_drained();
    wait_quiet(cut_channel, "recovered after cuts");

    // A second packet of a channel waits at the port while the first is in flight
    declared_gap(held_channel, 700, 720, OUTCOME_FLIP);
    wait_quiet(held_channel, "request before a held packet");
    done_hold = 1'b1;
    send_replay(held_channel, 700, 10, channel_session(held_channel), 8, 1);
    send_replay(held_channel, 710, 10, channel_session(held_channel), 8, 1);
    while (model.forward_q.size() > 4) @(posedge clk);
    repeat (20) @(posedge clk);
    waiting_beats = replay_q.size();
    repeat (100) @(posedge clk);
    if (waiting_beats == 0 || replay_q.size() != waiting_beats) begin
      $display("ERROR: second replay packet taken while the first was in flight");
      errors++;
    end
    done_hold = 1'b0;
    wait_replay_drained();
    wait_quiet(held_channel, "recovered after a held packet");
    $display("replay cut short: frontier moved back and the rest requested, one packet in flight");
  endtask

  task automatic test_timeout();
    chan_cfg[14].recovery_timeout = 32'd3000;
    sync_config();
    declared_gap(14, 10, 20, OUTCOME_FLIP);
    declared_gap(14, 30, 40, OUTCOME_REUSE);
    wait_quiet(14, "timeout request");
    for (int slot = 0; slot < 2; slot++) begin
      model.expect_loose(model.make_event(
                         EVENT_ABANDONED,
                         14,
                         model.records[14][slot].lo,
                         model.records[14][slot].hi,
                         model.records[14][slot].session,
                         model.records[14][slot].epoch,
                         1,
                         OUTCOME_FLIP,
                         0,
                         0
                         ));
    end
    wait_quiet(14, "timeout");
    chan_cfg[14].recovery_timeout = 32'd0;
    sync_config();
    $display("timeout: records abandoned within %0d cycles of their limit", TIMEOUT_BOUND);
  endtask

  task automatic test_event_hold();
    // Sink held off across many outcomes on many channels
    event_hold = 1'b1;
    for (int index = 0; index < 20 && index < CHANNELS; index++) begin
      automatic int c = (20 + index) % CHANNELS;
      fork
        declared_gap(c, 10, 20 + c, chance(50) ? OUTCOME_FLIP : OUTCOME_MERGE);
      join_none
    end
    repeat (3000) @(posedge clk);
    event_hold = 1'b0;
    wait fork;
    for (int index = 0; index < 20 && index < CHANNELS; index++) begin
      wait_quiet((20 + index) % CHANNELS, "held sink");
    end
    $display("event hold: no event lost with the sink held off");
  endtask

  // Outcomes of 16 channels offered back to back with the event sink ready, as hfh_out offers a
  // burst of due markers. Past the eighth token the outcomes arrive ahead of their hole events.
  task automatic test_outcome_burst();
    hole_evt_t tokens[16];
    for (int index = 0; index < 16; index++) begin
      automatic int c = (40 + index) % CHANNELS;
      tokens[index] = new_hole(HOLE_DECLARED, c, 3000, 3010 + index, channel_session(c));
      tokens[index].token_sent = 1'b1;
      queue_hole(tokens[index]);
    end
    for (int index = 0; index < 16; index++) begin
      outcome_t item;
      outcome_e result;
      result = chance(50) ? OUTCOME_FLIP : OUTCOME_REUSE;
      if (result == OUTCOME_FLIP)
        chan_epoch[tokens[index].channel] = !chan_epoch[tokens[index].channel];
      item.channel = tokens[index].channel;
      item.token_kind = TOKEN_GAP;
      item.outcome = result;
      model.model_outcome(tokens[index], result, chan_epoch[tokens[index].channel],
                          chan_cfg[tokens[index].channel].replay_on);
      outcome_q.push_back(item);
    end
    while (outcome_q.size() != 0 || hole_q.size() != 0) @(posedge clk);
    for (int index = 0; index < 16; index++) begin
      wait_quiet(tokens[index].channel, "outcome burst");
    end
    $display("outcome burst: 16 outcomes back to back, each with its events");
  endtask

  // RANDOM TRAFFIC
  task automatic random_story(int channel);
    int unsigned draw;
    longint      base;
    base = 1_000_000 * (channel + 1) + 10_000 * stories_done;
    draw = $urandom % 10;
    if (draw < 5) begin
      outcome_e result;
      result = chance(60) ? OUTCOME_FLIP : (chance(50) ? OUTCOME_REUSE : OUTCOME_MERGE);
      declared_gap(channel, base, base + pick(1, 40), result);
      wait_quiet(channel, "random gap");
      if (result != OUTCOME_MERGE && chan_cfg[channel].replay_on && chance(70)) begin
        for (int slot = 0; slot < RECORDS; slot++) begin
          if (model.records[channel][slot].open && !model.records[channel][slot].done &&
              model.records[channel][slot].lo == base) begin
            replay_record(channel, base, model.records[channel][slot].hi);
          end
        end
        wait_quiet(channel, "random replay");
      end
    end else if (draw < 7) begin
      hole_evt_t hole;
      hole = new_hole(HOLE_ABORT, channel, base, base + pick(0, 10), channel_session(channel));
      hole.delivered_any = chance(60);
      hole.declared_now = chance(50);
      hole.token_sent = hole.delivered_any || hole.declared_now;
      send_hole(hole);
      if (hole.token_sent) send_outcome(hole, chance(50) ? OUTCOME_FLIP : OUTCOME_REUSE);
      if (!hole.declared_now && hole.lo != hole.hi)
        send_hole(new_hole(HOLE_FILLED, channel, base, base, channel_session(channel)));
      wait_quiet(channel, "random abort");
    end else if (draw < 8) begin
      hole_evt_t hole;
      hole = new_hole(HOLE_SESSION, channel, base, base + pick(0, 5), channel_session(channel));
      hole.token_sent = 1'b1;
      hole.new_session = {$urandom, $urandom};
      hole.new_first = seq_t'(pick(1, 1000));
      hole.prev_valid = chance(70);
      send_hole(hole);
      send_outcome(hole, chance(50) ? OUTCOME_FLIP : OUTCOME_MERGE);
      wait_quiet(channel, "random session");
    end else begin
      send_hole(new_hole(HOLE_OPEN, channel, base, base + 5, channel_session(channel)));
      repeat (pick(0, 2 * chan_cfg[channel].wait_window)) @(posedge clk);
      if (timer_armed[channel]) begin
        send_hole(new_hole(HOLE_FILLED, channel, base, base + 5, channel_session(channel)));
      end else begin
        send_hole(new_hole(HOLE_NONE, channel, base, base, channel_session(channel)));
      end
    end
    stories_done++;
  endtask

  task automatic test_random(int channels, int stories);
    int finished;
    finished = 0;
    for (int channel = 0; channel < channels; channel++) begin
      automatic int c = channel;
      fork
        begin
          for (int story = 0; story < stories; story++) random_story(c);
          finished++;
        end
      join_none
    end
    while (finished != channels) @(posedge clk);
  endtask

  // Tokens, outcomes, timers and replay in flight when the reset comes
  task automatic test_reset_in_traffic();
    for (int index = 0; index < 8; index++) begin
      hole_evt_t hole;
      outcome_t  item;
      int        channel;
      channel = (40 + index) % CHANNELS;
      queue_hole(new_hole(HOLE_OPEN, channel, 1, 5, channel_session(channel)));
      hole = new_hole(HOLE_DECLARED, channel, 10, 20, channel_session(channel));
      hole.token_sent = 1'b1;
      queue_hole(hole);
      item.channel = chan_t'(channel);
      item.token_kind = TOKEN_GAP;
      item.outcome = OUTCOME_FLIP;
      outcome_q.push_back(item);
      send_replay(channel, 10, 3, channel_session(channel), 30, 0);
    end
    event_ready_percent = 20;
    unchecked = 1'b1;
    repeat (pick(20, 200)) @(posedge clk);
    $display("reset in traffic at cycle %0d", cycle);
    apply_reset();
    unchecked = 1'b0;
    repeat (300) @(posedge clk);
    event_ready_percent = 50;
  endtask

  // SETUP
  task automatic configure();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      chan_cfg[channel] = '0;
      chan_cfg[channel].enable = 1'b1;
      chan_cfg[channel].replay_on = chance(85);
      chan_cfg[channel].template_id = 3'(chance(70) ? 0 : 1);
      chan_cfg[channel].wait_window = 16'(pick(5, 60));
      chan_cfg[channel].recovery_timeout = '0;
    end
    for (int index = 0; index < TEMPLATES; index++) templates[index] = '0;
    // Big-endian with a session
    templates[0].header_bytes = 8'd20;
    templates[0].seq = '{offset: 8'd0, bytes: 4'd8};
    templates[0].count = '{offset: 8'd8, bytes: 4'd2};
    templates[0].session = '{offset: 8'd10, bytes: 4'd8};
    // Little-endian, no session
    templates[1].little_endian = 1'b1;
    templates[1].header_bytes = 8'd12;
    templates[1].seq = '{offset: 8'd4, bytes: 4'd4};
    templates[1].count = '{offset: 8'd0, bytes: 4'd2};
    // Header past the hold buffer
    templates[2].header_bytes = 8'd80;
    templates[2].seq = '{offset: 8'd70, bytes: 4'd8};
    templates[2].count = '{offset: 8'd2, bytes: 4'd2};
  endtask

  task automatic clear_model();
    hole_q.delete();
    holes_queued = 0;
    holes_taken  = 0;
    outcome_q.delete();
    replay_q.delete();
    model.forward_q.delete();
    accepted_at.delete();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      model.ordered[channel].delete();
      model.loose[channel].delete();
      timer_armed[channel] = 0;
      armed_at[channel] = -1;
      cut_at[channel] = -1;
      declares[channel] = 0;
      declare_seen[channel] = -1;
      for (int slot = 0; slot < RECORDS; slot++) model.records[channel][slot] = '{default: 0};
    end
    chan_epoch = '0;
    model.clear();
    stat_seen.delete();
  endtask

  task automatic apply_reset();
    #0.2 rst_n = 1'b0;
    clear_model();
    repeat (pick(2, 5)) @(posedge clk);
    #0.2 rst_n = 1'b1;
    cycle = 0;
    sync_config();
  endtask

  task automatic check_stats();
    foreach (model.stat_expected[id]) begin
      if (!stat_seen.exists(id) || stat_seen[id] != model.stat_expected[id]) begin
        $display("ERROR: statistic %0d counted %0d, expected %0d", id, stat_seen.exists(id
                 ) ? stat_seen[id] : 0, model.stat_expected[id]);
        errors++;
      end
    end
    foreach (stat_seen[id]) begin
      if (!model.stat_expected.exists(id)) begin
        $display("ERROR: statistic %0d counted %0d times, expected none", id, stat_seen[id]);
        errors++;
      end
    end
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    ptp_time = '0;
    init_done = 1'b1;
    event_hold = 1'b0;
    unchecked = 1'b0;
    done_hold = 1'b0;
    stories_done = 0;
    declare_ready_percent = 100;
    outcome_hold_percent = 0;
    event_ready_percent = 100;
    forward_ready_percent = 100;
    hole_evt = '0;
    outcome = '0;
    replay_tdata = '0;
    replay_tkeep = '0;
    replay_tlast = 1'b0;
    replay_tdest = '0;
    configure();
    clear_model();
    for (int channel = 0; channel < 20; channel++) chan_cfg[channel].replay_on = 1'b1;
    for (int channel = 0; channel < 20; channel++) chan_cfg[channel].template_id = 3'd0;
    for (int channel = 0; channel < 20; channel++) chan_cfg[channel].recovery_timeout = '0;
    apply_reset();

    test_expiry();
    test_outcomes();
    test_queued_outcomes();
    test_replay();
    test_replay_cut();
    test_timeout();
    test_event_hold();
    test_outcome_burst();
    check_stats();

    // Random stories on every channel with backpressure everywhere
    declare_ready_percent = 60;
    outcome_hold_percent  = 30;
    event_ready_percent   = 50;
    forward_ready_percent = 60;
    test_reset_in_traffic();
    configure();
    sync_config();
    test_random(CHANNELS, 4);
    for (int channel = 0; channel < CHANNELS; channel++) wait_quiet(channel, "random");
    check_stats();

    // Access in the first cycle after reset
    #0.2 rst_n = 1'b0;
    clear_model();
    repeat (3) @(posedge clk);
    send_replay(0, 1, 1, 0, 4, 1);
    queue_hole(new_hole(HOLE_OPEN, 0, 1, 2, channel_session(0)));
    #0.2 rst_n = 1'b1;
    cycle = 0;
    wait_replay_drained();
    while (hole_q.size() != 0) @(posedge clk);
    repeat (100) @(posedge clk);
    check_stats();

    $display("events %0d forwarded %0d dropped %0d stories %0d", events_seen, packets_forwarded,
             model.dropped, stories_done);
    errors += model.failures;
    if (errors != 0) begin
      $display("FAIL: %0d errors, seed %0d", errors, seed);
      $fatal(1);
    end
    $display("PASS tb_hfh_gap seed %0d", seed);
    $finish;
  end

  // WATCHDOG
  initial begin
    #(2 * WATCHDOG);
    $display("FAIL: watchdog at cycle %0d, seed %0d", cycle, seed);
    $fatal(1);
  end

endmodule
