// RECOVERY TESTS

localparam int CAUSE_NEW_EPOCH = 3;
localparam int CAUSE_SESSION_RESET = 4;

// HOST REPLAY RESPONDER
// Plays the host software that answers EVENT_REQUEST with retransmitted packets.

typedef enum int {
  ANSWER_FULL,       // the whole record once
  ANSWER_NONE,
  ANSWER_TRUNCATED,  // ends inside a message, and the request for the rest gets the whole record
  ANSWER_MALFORMED,  // a zero-length message, then the same as a truncated answer
  ANSWER_CUT_ONLY,   // ends inside a message, and the request for the rest is not answered
  ANSWER_TWICE,      // the whole record, then again once it has closed
  ANSWER_RANDOM
} answer_e;

typedef struct {
  int channel;
  int session_index;
  longint unsigned lo;
  longint unsigned hi;
  answer_e kind;
  int fault_at;  // message of the cut or the bad length
  longint due;
  int after_packet;  // replay packet that must have left first, or -1
  int after_gap;  // cycles after that packet's last beat
} answer_t;

answer_e answer_policy[int];
answer_e answer_kinds[string];  // first answer of each record, by channel, session and end
longint unsigned answer_lo[string];
longint unsigned answer_cut[string];  // first sequence the faulty answer did not deliver
int answer_delay[int];
answer_t answers_pending[$];
int answer_scan;
bit answering;
int answer_generation;  // a responder from an earlier case stops when this moves on
int answers_sent;

function automatic answer_e pick_answer(int channel);
  int roll = $urandom_range(99);
  bit may_stay_open = model.channels[channel].timeout > 0;
  if (roll < 50) return ANSWER_FULL;
  if (roll < 62) return ANSWER_TRUNCATED;
  if (roll < 72) return ANSWER_MALFORMED;
  if (roll < 82) return ANSWER_TWICE;
  if (!may_stay_open) return ANSWER_FULL;
  return roll < 92 ? ANSWER_NONE : ANSWER_CUT_ONLY;
endfunction

function automatic string answer_key(int channel, int session_index, longint unsigned hi);
  return $sformatf("%0d/%0d/%0d", channel, session_index, hi);
endfunction

function automatic void plan_answer(event_t beat);
  answer_t item;
  int channel = int'(beat.channel);
  string key;
  item.channel = channel;
  item.session_index = model.session_index(channel, beat.session);
  item.lo = beat.lo;
  item.hi = beat.hi;
  key = answer_key(channel, item.session_index, item.hi);

  // A second request for a record follows a cut answer and asks for the rest
  if (answer_kinds.exists(key)) begin
    if (answer_kinds[key] == ANSWER_CUT_ONLY) return;
    item.kind = ANSWER_FULL;
    item.lo = answer_lo[key];
  end else begin
    item.kind = answer_policy.exists(channel) ? answer_policy[channel] : ANSWER_FULL;
    if (item.kind == ANSWER_RANDOM) item.kind = pick_answer(channel);
    answer_kinds[key] = item.kind;
    answer_lo[key] = item.lo;
  end
  if (item.kind == ANSWER_NONE) return;
  item.fault_at = $urandom_range(int'(beat.hi - beat.lo) - 1);
  item.due = core_cycle + (answer_delay.exists(channel) ? answer_delay[channel] :
      $urandom_range(100, 800));
  item.after_packet = -1;
  item.after_gap = 0;
  answers_pending.push_back(item);
endfunction

// Message offsets of a replay payload, by the channel's template
function automatic void payload_messages(int channel, const ref byte unsigned packet[],
                                         output int offsets[$], output int lengths[$]);
  longint unsigned session, seq;
  int count;
  void'(model.parse_payload(channel, packet, 0, packet.size(), session, seq, count, offsets,
                            lengths));
endfunction

function automatic void answer_packet(answer_t item, output byte unsigned packet[]);
  byte unsigned payload[$];
  int offsets[$];
  int lengths[$];
  layout_t layout = model.layouts[model.channels[item.channel].template_id];
  model.replay_payload(item.channel, item.session_index, item.lo, item.hi, payload);
  packet = payload;
  if (item.kind inside {ANSWER_FULL, ANSWER_TWICE}) return;
  payload_messages(item.channel, packet, offsets, lengths);
  if (item.fault_at >= offsets.size()) return;
  if (item.kind == ANSWER_MALFORMED) begin
    // The length field is set so that the 16-bit sum with the adjustment is zero
    int position = offsets[item.fault_at] + layout.length_offset;
    longint unsigned value = (64'h1_0000 - longint'(layout.length_adjust)) & 64'hFFFF;
    for (int i = 0; i < layout.length_bytes; i++) begin
      int shift = layout.little ? 8 * i : 8 * (layout.length_bytes - 1 - i);
      packet[position+i] = 8'(value >> shift);
    end
  end else begin
    packet = new[offsets[item.fault_at] + lengths[item.fault_at] / 2](packet);
  end
endfunction

task automatic send_due_answers();
  for (int i = 0; i < answers_pending.size(); i++) begin
    answer_t item = answers_pending[i];
    byte unsigned packet[];
    if (core_cycle < item.due) continue;
    if (item.after_packet >= 0) begin
      if (replay.packets[item.after_packet].last_cycle < 0) continue;
      if (core_cycle < replay.packets[item.after_packet].last_cycle + item.after_gap) continue;
    end
    answers_pending.delete(i);
    i--;
    answer_packet(item, packet);
    replay.enqueue(item.channel, packet);
    answers_sent++;
    if (item.kind inside {ANSWER_TRUNCATED, ANSWER_MALFORMED, ANSWER_CUT_ONLY})
      answer_cut[answer_key(item.channel, item.session_index, item.hi)] = item.lo + item.fault_at;
    if (item.kind == ANSWER_TWICE) begin
      // The copy waits for the first packet, so it meets a closed record
      answer_t repeat_item = item;
      repeat_item.kind = ANSWER_FULL;
      repeat_item.after_packet = replay.packets.size() - 1;
      repeat_item.after_gap = 4000;
      repeat_item.due = 0;
      answers_pending.push_back(repeat_item);
    end
  end
endtask

task automatic answer_requests();
  int generation = ++answer_generation;
  answering = 1;
  while (answering && generation == answer_generation) begin
    while (answer_scan < event_sink.beats.size()) begin
      event_t beat = event_t'(event_sink.beats[answer_scan].data);
      answer_scan++;
      if (beat.kind == EVENT_REQUEST) plan_answer(beat);
    end
    send_due_answers();
    wait_cycles(16);
  end
endtask

function automatic bit answers_idle();
  return answers_pending.size() == 0 && replay.idle();
endfunction

// Replay of a range that no request asks for, sent at once
task automatic send_replay(int channel, int session_index, longint unsigned lo,
                           longint unsigned hi);
  byte unsigned payload[$];
  byte unsigned packet[];
  model.replay_payload(channel, session_index, lo, hi, payload);
  packet = payload;
  replay.enqueue(channel, packet);
endtask

// EVENTS AND RECORDS

function automatic event_t event_at(int index);
  return event_t'(event_sink.beats[index].data);
endfunction

function automatic int cause_of(event_t beat);
  return int'(beat.flags[6:4]);
endfunction

function automatic int outcome_of(event_t beat);
  return int'(beat.flags[3:2]);
endfunction

// Event indices of a channel in stream order, all kinds or one
function automatic void channel_events(int channel, int kind, longint from_cycle,
                                       output int found[$]);
  found.delete();
  foreach (event_sink.beats[i]) begin
    event_t beat = event_at(i);
    if (event_sink.beats[i].accept_cycle < from_cycle) continue;
    if (int'(beat.channel) != channel) continue;
    if (kind >= 0 && int'(beat.kind) != kind) continue;
    if (kind < 0 && beat.kind == EVENT_SESSION_END) continue;  // second beat of its session event
    found.push_back(i);
  end
endfunction

function automatic int count_channel_events(int channel, int kind, longint from_cycle = 0);
  int found[$];
  channel_events(channel, kind, from_cycle, found);
  return found.size();
endfunction

function automatic string event_line(int index);
  return $sformatf("event %0d at %0d: %s", index, event_sink.beats[index].accept_cycle,
                   model.event_text(event_at(index)));
endfunction

// The channel's events must be exactly this sequence of kinds
task automatic expect_sequence(int channel, int kinds[$], longint from_cycle = 0);
  int found[$];
  string seen = "";
  bit same;
  channel_events(channel, -1, from_cycle, found);
  same = found.size() == kinds.size();
  foreach (found[k]) begin
    seen = {seen, $sformatf(" %0d", event_at(found[k]).kind)};
    if (k < kinds.size() && int'(event_at(found[k]).kind) != kinds[k]) same = 0;
  end
  if (!same) begin
    string wanted = "";
    foreach (kinds[k]) wanted = {wanted, $sformatf(" %0d", kinds[k])};
    error($sformatf("channel %0d events are%s, expected%s", channel, seen, wanted));
  end
endtask

// Replayed messages that reach the book, skipped ones excluded
function automatic int replayed_in_book(int channel, longint unsigned lo, longint unsigned hi);
  int count = 0;
  for (longint unsigned seq = lo; seq < hi; seq++) begin
    string name = model.message_name(channel, model.sessions[channel][0], seq);
    if (model.messages.exists(name) && model.messages[name].effect) count++;
  end
  return count;
endfunction

function automatic int replay_record_count(int channel, longint unsigned lo, longint unsigned hi);
  int count = 0;
  foreach (record_sink.beats[i]) begin
    record_t record = record_t'(record_sink.beats[i].data);
    if (record.reason == REASON_REPLAY && int'(record.channel) == channel &&
        record.seq >= lo && record.seq < hi)
      count++;
  end
  return count;
endfunction

// Last beat of the earlier copy of the packet that starts at seq
function automatic longint packet_done_cycle(int channel, longint unsigned seq);
  longint earliest = -1;
  for (int port = 0; port < PORTS; port++) begin
    foreach (port_frames[port][index]) begin
      tb_frame frame = port_frames[port][index];
      longint done;
      if (frame.channel != channel || frame.seq != seq || !frame.finished) continue;
      if (frame.beats_sent == 0) continue;
      done = frame.beat_cycle[frame.beats_sent-1];
      if (earliest < 0 || done < earliest) earliest = done;
    end
  end
  return earliest;
endfunction

// Last message of a channel for an instrument within [lo, hi)
function automatic tb_message message_for(int channel, int instrument, longint unsigned lo,
                                          longint unsigned hi, int session_index = 0);
  tb_message found = null;
  foreach (model.message_list[m]) begin
    tb_message message = model.message_list[m];
    if (message.channel != channel || message.instrument != instrument) continue;
    if (message.session_index != session_index || message.seq < lo || message.seq >= hi) continue;
    if (found == null || message.seq > found.seq) found = message;
  end
  return found;
endfunction

// BOOK READ WINDOW

task automatic book_read(int instrument, int venue, output book_read_rsp_t entry);
  host_status_e result;
  logic [511:0] window = '0;
  table_command(HOST_BOOK_READ, 24'({venue[2:0], instrument[12:0]}), 0, 0, 0, result);
  if (result != HOST_OK) error($sformatf("book read of %0d/%0d answered %s", instrument, venue,
                                         result.name()));
  for (int word = 0; word < 14; word++) begin
    logic [31:0] value;
    reg_read(BOOK_WINDOW_BASE + 20'(4 * word), value);
    window[32*word+:32] = value;
  end
  entry = book_read_rsp_t'(window[$bits(book_read_rsp_t)-1:0]);
endtask

// One side of a venue entry against the expected price, size and state
task automatic expect_side(string what, side_t side, bit live, tb_message message, bit ask,
                           bit replayed);
  longint unsigned price = message == null ? 0 : (ask ? message.ask_price : message.bid_price);
  longint unsigned size = message == null ? 0 : (ask ? message.ask_size : message.bid_size);
  if (message != null && message.action == int'(ACT_QUOTE1)) begin
    price = message.bid_price;
    size  = message.bid_size;
  end
  if (message != null && (side.price != price_t'(price) || side.size != size_t'(size)))
    error($sformatf("%s holds %0d x%0d, expected %0d x%0d from sequence %0d", what, side.price,
                    side.size, price, size, message.seq));
  if (message != null && live && (side.state.stale || side.state.replayed != replayed))
    error($sformatf("%s state stale %0d replayed %0d, expected live with replayed %0d", what,
                    side.state.stale, side.state.replayed, replayed));
endtask

// CHANNEL REGISTERS

task automatic read_chan_next(int channel, output longint unsigned value);
  logic [31:0] low, high;
  reg_read(channel_register(channel, CHAN_NEXT_LO), low);
  reg_read(channel_register(channel, CHAN_NEXT_HI), high);
  value = {high, low};
endtask

task automatic read_chan_state(int channel, output logic [31:0] state);
  reg_read(channel_register(channel, CHAN_STATE), state);
endtask

task automatic expect_counter(int channel, int index, longint unsigned expected, string what);
  longint unsigned value;
  channel_counter(channel, index, value);
  if (value != expected)
    error($sformatf("channel %0d %s counts %0d, expected %0d", channel, what, value, expected));
endtask

// Common end of a recovery test: drain, passes, quiet, then the model
task automatic finish_recovery(longint limit, bit counters = 1);
  wait_traffic_done(limit);
  while (!answers_idle() && core_cycle < watchdog_limit - 50_000) wait_cycles(200);
  record_sink.set_ready(100);
  event_sink.set_ready(100);
  wait_passes_done();
  wait_pass_bound();
  wait_cycles(longest_timeout());
  wait_quiet(3000);
  while (!answers_idle() && core_cycle < watchdog_limit - 50_000) wait_cycles(200);
  wait_quiet(3000);
  answering = 0;
  check_model(era_start, core_cycle + 1, 1, counters);
endtask

// A pass at half load takes at most 4 cycles a step, and a merge adds the follow-up pass. The
// wait does not rely on CHAN_STATE, so the final views are checked after every pass.
task automatic wait_pass_bound();
  localparam longint PASS_BOUND = 4 * longint'(HFH_CFG.instruments) + 2000;
  longint deadline = 0;
  foreach (event_sink.beats[i]) begin
    event_t beat = event_at(i);
    longint span = 0;
    if (event_sink.beats[i].accept_cycle < era_start) continue;
    if (!(beat.kind inside {EVENT_DECLARED, EVENT_LATE_ABORT, EVENT_SESSION})) continue;
    if (outcome_of(beat) == int'(OUTCOME_FLIP)) span = PASS_BOUND;
    if (outcome_of(beat) == int'(OUTCOME_MERGE)) span = 2 * PASS_BOUND;
    if (event_sink.beats[i].valid_cycle + span > deadline)
      deadline = event_sink.beats[i].valid_cycle + span;
  end
  while (core_cycle < deadline) wait_cycles(500);
endtask

// Records without replay close by their timeout, which can outlast the passes
function automatic longint longest_timeout();
  longint longest = 0;
  foreach (model.channels[channel])
  if (model.channels[channel].used && model.channels[channel].timeout > longest)
    longest = model.channels[channel].timeout;
  return longest;
endfunction

task automatic start_recovery_traffic(int record_ready = 75, int event_ready = 80);
  answer_scan = event_sink.beats.size();
  record_sink.set_ready(record_ready);
  event_sink.set_ready(event_ready);
  fork
    answer_requests();
  join_none
  start_macs();
endtask

// GAPS WITH REPLAY ON
// Every request is answered in full. Instrument 13 is written only in the lost packet, so replay
// alone refreshes it, and instrument 12 is written only before the gap, so it stays stale.

task automatic test_replay_on();
  int recovered = 0;
  watchdog_limit = 500_000;
  bring_up(case_directory, "replay_on");
  start_recovery_traffic();
  finish_recovery(300_000);
  for (int channel = 0; channel < 4; channel++) begin
    int requests[$];
    expect_sequence(channel, '{EVENT_SESSION, EVENT_DECLARED, EVENT_REQUEST, EVENT_RECOVERED});
    channel_events(channel, EVENT_REQUEST, 0, requests);
    recovered += count_channel_events(channel, EVENT_RECOVERED);
    expect_counter(channel, STAT_CHAN_REPLAY_DROP, 0, "STAT_CHAN_REPLAY_DROP");
    expect_counter(channel, STAT_CHAN_REPLAY_STALE, 0, "STAT_CHAN_REPLAY_STALE");
    if (requests.size() == 1) begin
      event_t request = event_at(requests[0]);
      book_read_rsp_t entry;
      tb_message lost = message_for(channel, 13, request.lo, request.hi);
      if (model.channels[channel].every && replay_record_count(channel, request.lo, request.hi) !=
          replayed_in_book(channel, request.lo, request.hi))
        error($sformatf("channel %0d sent %0d replay records for %0d replayed messages", channel,
                        replay_record_count(channel, request.lo, request.hi),
                        replayed_in_book(channel, request.lo, request.hi)));
      book_read(13, model.channels[channel].venue, entry);
      if (!entry.live_bid || !entry.live_ask)
        error($sformatf("channel %0d instrument 13 not live after its replay", channel));
      expect_side($sformatf("channel %0d instrument 13 bid", channel), entry.entry.bid, 1, lost, 0,
                  1);
      expect_side($sformatf("channel %0d instrument 13 ask", channel), entry.entry.ask, 1, lost, 1,
                  1);
      book_read(12, model.channels[channel].venue, entry);
      if (entry.live_bid || entry.live_ask)
        error($sformatf("channel %0d instrument 12 live although nothing refreshed it", channel));
    end
  end
  if (model.open_ranges() != 0) error($sformatf("%0d gap records never closed",
                                                model.open_ranges()));
  figure = $sformatf("%0d records recovered by replay", recovered);
endtask

// TIMEOUT, REPLAY OFF AND LATE REPLAY
// Channel 0 is never answered, channel 1 is answered after its timeout, channel 2 has replay off
// and channel 3 has no timeout, so its first record is closed by the next flip.

task automatic test_replay_timeout();
  localparam int LATE_ANSWER = 6000 + 3000;
  localparam int EVENT_SLACK = 500;  // event path delay allowed after the timeout
  longint unsigned value;
  watchdog_limit = 600_000;
  bring_up(case_directory, "replay_timeout");
  answer_policy[0] = ANSWER_NONE;
  answer_delay[1] = LATE_ANSWER;
  answer_policy[3] = ANSWER_NONE;
  start_recovery_traffic();
  fork
    begin
      // Replays that admission must drop: replay off, a closed record, a disabled channel
      int found[$];
      while (count_channel_events(2, EVENT_DECLARED) == 0 && !macs_done()) wait_cycles(50);
      channel_events(2, EVENT_DECLARED, 0, found);
      if (found.size() > 0) send_replay(2, 0, event_at(found[0]).lo, event_at(found[0]).hi);
      while (count_channel_events(3, EVENT_DECLARED) < 2 && core_cycle < 400_000) wait_cycles(50);
      channel_events(3, EVENT_DECLARED, 0, found);
      if (found.size() > 0) send_replay(3, 0, event_at(found[0]).lo, event_at(found[0]).hi);
      if (found.size() > 0) begin
        byte unsigned payload[$];
        byte unsigned packet[];
        model.replay_payload(0, 0, 1, 4, payload);
        packet = payload;
        replay.enqueue(9, packet);
      end
    end
  join_none
  finish_recovery(400_000);

  expect_sequence(0, '{EVENT_SESSION, EVENT_DECLARED, EVENT_REQUEST, EVENT_ABANDONED});
  expect_sequence(1, '{EVENT_SESSION, EVENT_DECLARED, EVENT_REQUEST, EVENT_ABANDONED});
  expect_sequence(2, '{EVENT_SESSION, EVENT_DECLARED, EVENT_ABANDONED});
  expect_sequence(3, '{
                  EVENT_SESSION,
                  EVENT_DECLARED,
                  EVENT_REQUEST,
                  EVENT_ABANDONED,
                  EVENT_DECLARED,
                  EVENT_REQUEST
                  });

  // Timeout: no earlier than window and timeout after the packet that opened the hole
  for (int channel = 0; channel < 2; channel++) begin
    int declared[$], requests[$], abandoned[$];
    channel_events(channel, EVENT_DECLARED, 0, declared);
    channel_events(channel, EVENT_REQUEST, 0, requests);
    channel_events(channel, EVENT_ABANDONED, 0, abandoned);
    if (declared.size() == 1 && requests.size() == 1 && abandoned.size() == 1) begin
      event_t gap = event_at(declared[0]);
      event_t closing = event_at(abandoned[0]);
      longint opened = packet_done_cycle(channel, gap.hi);
      longint timeout = model.channels[channel].timeout;
      longint closed = event_sink.beats[abandoned[0]].valid_cycle;
      if (cause_of(closing) != CAUSE_TIMEOUT || closing.lo != gap.lo || closing.hi != gap.hi)
        error({"timeout closed the wrong range or cause: ", event_line(abandoned[0])});
      if (opened < 0) error($sformatf("channel %0d: the packet after the hole never arrived",
                                      channel));
      else if (closed < opened + model.channels[channel].window + timeout)
        error($sformatf("channel %0d abandoned at %0d, before the hole at %0d plus %0d and %0d",
                        channel, closed, opened, model.channels[channel].window, timeout));
      if (closed > event_sink.beats[requests[0]].valid_cycle + timeout + EVENT_SLACK)
        error($sformatf("channel %0d abandoned at %0d, request at %0d with timeout %0d", channel,
                        closed, event_sink.beats[requests[0]].valid_cycle, timeout));
    end
  end

  // Replay off: abandoned by the token of the declaration
  begin
    int found[$];
    channel_events(2, -1, 0, found);
    if (found.size() == 3) begin
      event_t gap = event_at(found[1]);
      event_t closing = event_at(found[2]);
      if (cause_of(closing) != CAUSE_REPLAY_OFF || closing.lo != gap.lo || closing.hi != gap.hi)
        error({"replay-off range not abandoned with its declaration: ", event_line(found[2])});
    end
    channel_events(3, EVENT_ABANDONED, 0, found);
    if (found.size() == 1 && cause_of(event_at(found[0])) != CAUSE_NEW_EPOCH)
      error({"first record of channel 3 not closed by the new epoch: ", event_line(found[0])});
  end

  expect_counter(0, STAT_CHAN_REPLAY_DROP, 0, "STAT_CHAN_REPLAY_DROP");
  expect_counter(1, STAT_CHAN_REPLAY_DROP, 1, "STAT_CHAN_REPLAY_DROP");
  expect_counter(2, STAT_CHAN_REPLAY_DROP, 1, "STAT_CHAN_REPLAY_DROP");
  expect_counter(3, STAT_CHAN_REPLAY_DROP, 1, "STAT_CHAN_REPLAY_DROP");
  read_counter(STAT_REPLAY_NO_CHAN, value);
  if (value != 1) error($sformatf("STAT_REPLAY_NO_CHAN counts %0d, expected 1", value));
  if (count_reason(REASON_REPLAY) != 0) error("a dropped replay produced a record");
  if (model.open_ranges() != 1)
    error($sformatf("%0d records open at the end, expected channel 3's second", model.open_ranges()));
  begin
    logic [31:0] state;
    read_chan_state(3, state);
    if (!state[6]) error("CHAN_STATE.RECORD_OPEN clear on channel 3 with its record open");
    read_chan_state(0, state);
    if (state[6]) error("CHAN_STATE.RECORD_OPEN set on channel 0 after its timeout");
  end
  figure = $sformatf("%0d ranges abandoned", model.event_count(EVENT_ABANDONED));
endtask

// REPLAY AFTER A LIVE REFRESH
// The lost packet quotes instruments 8 to 13 and halts 10 and 11. Live traffic refreshes 8, 10,
// 11 and the bid of 12 before the replay is sent.

task automatic test_replay_refresh();
  watchdog_limit = 500_000;
  bring_up(case_directory, "replay_refresh");
  for (int channel = 0; channel < 4; channel++) answer_delay[channel] = 1_000_000;

  // Each channel's answer is released 2,000 cycles after its refresh packet has arrived
  fork
    begin
      bit released[4];
      int count = 0;
      while (count < 4 && core_cycle < 400_000) begin
        wait_cycles(50);
        for (int channel = 0; channel < 4; channel++) begin
          tb_frame refresh = port_frames[line_port(channel)][marked_frame(
              line_port(channel), "refresh", channel
          )];
          if (released[channel] || !refresh.finished) continue;
          if (core_cycle < refresh.beat_cycle[refresh.last_beat()] + 2000) continue;
          foreach (answers_pending[i]) begin
            if (answers_pending[i].channel != channel) continue;
            answers_pending[i].due = core_cycle;
            released[channel] = 1;
          end
          if (released[channel]) count++;
        end
      end
    end
  join_none
  start_recovery_traffic();
  finish_recovery(300_000);

  for (int channel = 0; channel < 4; channel++) begin
    int requests[$];
    int refresh_frame = marked_frame(line_port(channel), "refresh", channel);
    tb_frame refresh = port_frames[line_port(channel)][refresh_frame];
    longint unsigned refresh_lo = refresh.seq;
    longint unsigned refresh_hi = refresh.seq + refresh.count;
    int venue = model.channels[channel].venue;
    book_read_rsp_t entry;
    string name;
    expect_sequence(channel, '{EVENT_SESSION, EVENT_DECLARED, EVENT_REQUEST, EVENT_RECOVERED});
    channel_events(channel, EVENT_REQUEST, 0, requests);
    if (requests.size() != 1) continue;
    begin
      longint unsigned lo = event_at(requests[0]).lo;
      longint unsigned hi = event_at(requests[0]).hi;
      if (model.channels[channel].every &&
          replay_record_count(channel, lo, hi) != replayed_in_book(channel, lo, hi))
        error($sformatf("channel %0d sent %0d replay records for %0d messages, refused included",
                        channel, replay_record_count(channel, lo, hi),
                        replayed_in_book(channel, lo, hi)));

      // Bid refreshed live: the replayed bid is refused
      name = $sformatf("channel %0d instrument 8", channel);
      book_read(8, venue, entry);
      if (!entry.live_bid) error({name, " bid not live"});
      expect_side({name, " bid"}, entry.entry.bid, 1, message_for(channel, 8, refresh_lo,
                                                                 refresh_hi), 0, 0);

      // Not refreshed: the replay applies
      name = $sformatf("channel %0d instrument 9", channel);
      book_read(9, venue, entry);
      if (!entry.live_bid || !entry.live_ask) error({name, " not live after its replay"});
      expect_side({name, " bid"}, entry.entry.bid, 1, message_for(channel, 9, lo, hi), 0, 1);
      expect_side({name, " ask"}, entry.entry.ask, 1, message_for(channel, 9, lo, hi), 1, 1);

      // Both sides refreshed: the replayed halt is refused
      name = $sformatf("channel %0d instrument 10", channel);
      book_read(10, venue, entry);
      if (entry.entry.halted) error({name, " halted by a replay after its live quote"});
      expect_side({name, " bid"}, entry.entry.bid, 1, message_for(channel, 10, refresh_lo,
                                                                 refresh_hi), 0, 0);
      expect_side({name, " ask"}, entry.entry.ask, 1, message_for(channel, 10, refresh_lo,
                                                                 refresh_hi), 1, 0);

      // One side refreshed: the halt is refused whole, so the ask stays stale
      name = $sformatf("channel %0d instrument 11", channel);
      book_read(11, venue, entry);
      if (entry.entry.halted) error({name, " halted by a replay after its live bid"});
      if (!entry.live_bid || entry.live_ask)
        error($sformatf("%s liveness bid %0d ask %0d, expected 1 and 0", name, entry.live_bid,
                        entry.live_ask));
      expect_side({name, " bid"}, entry.entry.bid, 1, message_for(channel, 11, refresh_lo,
                                                                 refresh_hi), 0, 0);

      // Bid refreshed, ask replayed
      name = $sformatf("channel %0d instrument 12", channel);
      book_read(12, venue, entry);
      if (!entry.live_bid || !entry.live_ask) error({name, " not live on both sides"});
      expect_side({name, " bid"}, entry.entry.bid, 1, message_for(channel, 12, refresh_lo,
                                                                 refresh_hi), 0, 0);
      expect_side({name, " ask"}, entry.entry.ask, 1, message_for(channel, 12, lo, hi), 1, 1);
    end
  end
  figure = $sformatf("%0d replay records checked against live refreshes",
                     count_reason(REASON_REPLAY));
endtask

function automatic int line_port(int channel);
  return 2 * ((channel / 2) % 2);
endfunction

// TRUNCATED AND MALFORMED REPLAY
// The frontier returns to the first message not delivered and the record asks for the rest. The
// answer repeats the whole record, of which only the rest is admitted. Channel 2's second request
// is not answered, so its timeout closes the record.

task automatic test_replay_truncated();
  watchdog_limit = 500_000;
  bring_up(case_directory, "replay_truncated");
  answer_policy[0] = ANSWER_TRUNCATED;
  answer_policy[1] = ANSWER_MALFORMED;
  answer_policy[2] = ANSWER_CUT_ONLY;
  answer_policy[3] = ANSWER_MALFORMED;
  start_recovery_traffic();

  // Channel 3's bad length is in its first message, so nothing is delivered before the repeat
  fork
    begin
      while (answers_sent == 0 && core_cycle < 300_000) begin
        foreach (answers_pending[i])
        if (answers_pending[i].channel == 3 && answers_pending[i].after_packet < 0)
          answers_pending[i].fault_at = 0;
        wait_cycles(4);
      end
    end
  join_none
  finish_recovery(300_000);

  for (int channel = 0; channel < 4; channel++) begin
    int requests[$];
    expect_sequence(channel, '{
                    EVENT_SESSION,
                    EVENT_DECLARED,
                    EVENT_REQUEST,
                    EVENT_REQUEST,
                    channel == 2 ? EVENT_ABANDONED : EVENT_RECOVERED
                    });
    channel_events(channel, EVENT_REQUEST, 0, requests);
    if (requests.size() != 2) continue;
    begin
      longint unsigned lo = event_at(requests[0]).lo;
      longint unsigned hi = event_at(requests[0]).hi;
      string key = answer_key(channel, 0, hi);
      event_t again = event_at(requests[1]);
      if (again.hi != hi || !answer_cut.exists(key) || again.lo != answer_cut[key])
        error($sformatf("channel %0d asks again for %0d to %0d, expected %0d to %0d", channel,
                        again.lo, again.hi, answer_cut.exists(key) ? answer_cut[key] : lo, hi));
      for (longint unsigned seq = lo; seq < hi; seq++) begin
        tb_message message = model.messages[model.message_name(channel, model.sessions[channel][0],
                                                               seq)];
        int applied = message.replay_records;
        int expected = channel != 2 ? 1 : (message.replay_cycle >= 0 ? 1 : 0);
        if (message.effect && applied != expected)
          error($sformatf("channel %0d sequence %0d replayed %0d times, expected %0d", channel,
                          seq, applied, expected));
      end
    end
  end
  expect_events(EVENT_LATE_ABORT, 0, "late abort");
  figure = $sformatf("%0d replay packets, %0d replay records", replay.packets.size(),
                     count_reason(REASON_REPLAY));
endtask

// SESSION RESET DURING A SWEEP
// Each channel's first gap starts a pass, and its session changes while the pass runs and the
// record sink is held. Channel 1 also has an open hole at the change, and channel 3's record is
// recovered before it.

task automatic test_session_sweep();
  longint unsigned conflated;
  int session_frames[4];
  watchdog_limit = 600_000;
  bring_up(case_directory, "session_sweep");
  for (int channel = 0; channel < 4; channel++) begin
    session_frames[channel] = marked_frame(line_port(channel), "new_session", channel);
    if (channel != 3) answer_policy[channel] = ANSWER_NONE;
  end
  answer_delay[3] = 100;
  start_recovery_traffic();

  // Hold the record sink from the last old-session packet until after every new session began
  begin
    bit started = 0;
    while (!started) begin
      wait_cycles(4);
      for (int channel = 0; channel < 4; channel++)
      if (port_frames[line_port(channel)][session_frames[channel]-1].started) started = 1;
    end
    record_sink.set_ready(0);
    note("record sink held");
    for (int channel = 0; channel < 4; channel++)
    while (!port_frames[line_port(channel)][session_frames[channel]].finished) wait_cycles(20);
    wait_cycles(3000);
    record_sink.set_ready(70);
    note("record sink released");
  end

  // An answer to channel 2's old record, after the session closed it
  while (count_channel_events(2, EVENT_SESSION) < 2 && core_cycle < 400_000) wait_cycles(50);
  begin
    int requests[$];
    channel_events(2, EVENT_REQUEST, 0, requests);
    if (requests.size() > 0)
      send_replay(2, 0, event_at(requests[0]).lo, event_at(requests[0]).hi);
  end
  finish_recovery(300_000);

  for (int channel = 0; channel < 4; channel++) begin
    int found[$];
    int sessions[$];
    int kinds[$];
    if (channel == 3)
      kinds = '{EVENT_SESSION, EVENT_DECLARED, EVENT_REQUEST, EVENT_RECOVERED, EVENT_SESSION};
    else if (channel == 1)
      kinds = '{
          EVENT_SESSION,
          EVENT_DECLARED,
          EVENT_REQUEST,
          EVENT_ABANDONED,
          EVENT_ABANDONED,
          EVENT_SESSION
      };
    else kinds = '{EVENT_SESSION, EVENT_DECLARED, EVENT_REQUEST, EVENT_ABANDONED, EVENT_SESSION};
    expect_sequence(channel, kinds);
    channel_events(channel, -1, 0, found);
    channel_events(channel, EVENT_SESSION, 0, sessions);
    expect_counter(channel, STAT_CHAN_SESSIONS, 2, "STAT_CHAN_SESSIONS");
    if (found.size() != kinds.size() || sessions.size() != 2) continue;

    // The new session's event names it and its first sequence
    begin
      event_t beat = event_at(sessions[1]);
      if (beat.session != model.sessions[channel][1] || beat.lo != 1 || beat.hi != 1)
        error($sformatf("channel %0d session event names %016h at %0d to %0d, expected %016h at 1",
                        channel, beat.session, beat.lo, beat.hi, model.sessions[channel][1]));
      if (outcome_of(beat) != int'(OUTCOME_MERGE))
        error({"session change during a pass did not merge: ", event_line(sessions[1])});
    end

    // Record closures, then the old session's range, then the session event
    if (channel != 3) begin
      event_t closing = event_at(found[3]);
      event_t gap = event_at(found[1]);
      if (closing.kind != EVENT_ABANDONED || closing.lo != gap.lo || closing.hi != gap.hi ||
          !(cause_of(closing) inside {CAUSE_SESSION_RESET, CAUSE_MERGED}))
        error({"open record not closed by the session token: ", event_line(found[3])});
    end
    if (channel == 1) begin
      event_t old_range = event_at(found[4]);
      if (cause_of(old_range) != CAUSE_OLD_SESSION || old_range.session != model.sessions[1][0])
        error({"old session's open range not reported second: ", event_line(found[4])});
    end
  end
  expect_counter(2, STAT_CHAN_REPLAY_DROP, 1, "STAT_CHAN_REPLAY_DROP");
  read_counter(STAT_CONFLATED, conflated);
  if (conflated == 0) error("the held record sink caused no conflation");
  figure = $sformatf("%0d conflations while four sessions changed in mid-pass", conflated);
endtask

// SECOND GAP DURING A PASS
// Channels 0 to 2 merge their second gap into the first one's pass. Channel 1's first record is
// recovered before the merge. Channel 2 has a third gap after the follow-up flip, which set fresh,
// so it reuses the epoch and opens a record again. Channel 3's first hole is opened by a
// heartbeat and its first answer waits, so fresh is still set at the second gap, whose range
// extends the open record. That record then recovers once over both ranges.

task automatic test_gap_merge();
  watchdog_limit = 700_000;
  bring_up(case_directory, "gap_merge");
  answer_delay[0] = 6000;
  answer_delay[1] = 100;
  answer_delay[2] = 6000;
  answer_delay[3] = 6000;
  start_recovery_traffic();
  finish_recovery(400_000);

  for (int channel = 0; channel < 4; channel++) begin
    int found[$];
    int kinds[$];
    case (channel)
      0:
      kinds = '{
          EVENT_SESSION,
          EVENT_DECLARED,
          EVENT_REQUEST,
          EVENT_ABANDONED,
          EVENT_DECLARED,
          EVENT_ABANDONED
      };
      1:
      kinds = '{
          EVENT_SESSION,
          EVENT_DECLARED,
          EVENT_REQUEST,
          EVENT_RECOVERED,
          EVENT_DECLARED,
          EVENT_ABANDONED
      };
      2:
      kinds = '{
          EVENT_SESSION,
          EVENT_DECLARED,
          EVENT_REQUEST,
          EVENT_ABANDONED,
          EVENT_DECLARED,
          EVENT_ABANDONED,
          EVENT_DECLARED,
          EVENT_REQUEST,
          EVENT_RECOVERED
      };
      default:
      kinds = '{
          EVENT_SESSION,
          EVENT_DECLARED,
          EVENT_REQUEST,
          EVENT_DECLARED,
          EVENT_REQUEST,
          EVENT_RECOVERED
      };
    endcase
    if (channel == 3) begin
      expect_sequence(channel, kinds);
      channel_events(channel, -1, 0, found);
      if (found.size() != kinds.size()) continue;
      begin
        event_t first = event_at(found[1]);
        event_t second = event_at(found[3]);
        event_t request = event_at(found[4]);
        event_t closing = event_at(found[5]);
        if (outcome_of(second) != int'(OUTCOME_REUSE) || second.lo != first.hi)
          error({"second gap with fresh set did not reuse the epoch: ", event_line(found[3])});
        if (request.lo != second.lo || request.hi != second.hi || request.epoch != first.epoch)
          error({"extension not requested alone in the record's epoch: ", event_line(found[4])});
        if (closing.lo != first.lo || closing.hi != second.hi)
          error({"extended record not recovered whole: ", event_line(found[5])});
      end
      continue;
    end
    expect_sequence(channel, kinds);
    channel_events(channel, -1, 0, found);
    if (found.size() != kinds.size()) continue;
    if (outcome_of(event_at(found[4])) != int'(OUTCOME_MERGE))
      error({"second gap during the pass did not merge: ", event_line(found[4])});
    if (channel != 1) begin
      event_t first = event_at(found[1]);
      event_t closing = event_at(found[3]);
      if (cause_of(closing) != CAUSE_MERGED || closing.lo != first.lo || closing.hi != first.hi)
        error({"first record not closed as merged: ", event_line(found[3])});
    end
    begin
      event_t second = event_at(found[4]);
      event_t closing = event_at(found[5]);
      if (cause_of(closing) != CAUSE_MERGED || closing.lo != second.lo || closing.hi != second.hi)
        error({"merged range not abandoned as merged: ", event_line(found[5])});
    end
    if (channel == 2 && outcome_of(event_at(found[6])) != int'(OUTCOME_REUSE))
      error({"gap after the follow-up flip did not reuse the epoch: ", event_line(found[6])});
  end
  expect_counter(0, STAT_CHAN_REPLAY_DROP, 1, "STAT_CHAN_REPLAY_DROP");
  expect_counter(2, STAT_CHAN_REPLAY_DROP, 1, "STAT_CHAN_REPLAY_DROP");
  if (model.open_ranges() != 0) error($sformatf("%0d ranges never closed", model.open_ranges()));
  figure = $sformatf("%0d sweep records over merged passes", count_reason(REASON_SWEEP));
endtask

// LATE ABORT WITH REPLAY ON
// Channel 0 and 1 run A only, so the undelivered rest of the aborted packet becomes a hole that
// is declared at its window. On channels 2 and 3 line B has already admitted the next packet,
// so the rest is declared at once.

task automatic test_abort_replay();
  int long_frames[4];
  watchdog_limit = 500_000;
  bring_up(case_directory, "abort_replay");
  for (int channel = 0; channel < 4; channel++) begin
    tb_frame frame;
    long_frames[channel] = marked_frame(line_port(channel), "long", channel);
    frame = port_frames[line_port(channel)][long_frames[channel]];
    frame.cut_beat = (2 * frame.beats()) / 3;
  end
  start_recovery_traffic();
  finish_recovery(300_000);

  for (int channel = 0; channel < 4; channel++) begin
    tb_frame frame = port_frames[line_port(channel)][long_frames[channel]];
    int aborts[$], declared[$], requests[$], recovered[$];
    channel_events(channel, EVENT_LATE_ABORT, 0, aborts);
    channel_events(channel, EVENT_DECLARED, 0, declared);
    channel_events(channel, EVENT_REQUEST, 0, requests);
    channel_events(channel, EVENT_RECOVERED, 0, recovered);
    expect_counter(channel, STAT_CHAN_ABORTS, 1, "STAT_CHAN_ABORTS");
    if (aborts.size() != 1 || declared.size() != 1 || requests.size() != 1 ||
        recovered.size() != 1) begin
      error($sformatf("channel %0d: %0d late aborts, %0d declared, %0d requests, %0d recovered",
                      channel, aborts.size(), declared.size(), requests.size(), recovered.size()));
      continue;
    end
    begin
      event_t abort_beat = event_at(aborts[0]);
      event_t gap = event_at(declared[0]);
      if (abort_beat.lo <= frame.seq || abort_beat.hi != frame.seq + frame.count)
        error({"late abort does not follow delivered messages: ", event_line(aborts[0])});
      if (gap.lo != abort_beat.lo || gap.hi != abort_beat.hi)
        error({"declared range differs from the aborted rest: ", event_line(declared[0])});
      if (channel >= 2 && !gap.flags[1])
        note({"rest declared at its window, not at once: ", event_line(declared[0])});
    end
  end
  if (model.open_ranges() != 0) error($sformatf("%0d ranges never closed", model.open_ranges()));
  figure = $sformatf("%0d late aborts recovered by replay", model.event_count(EVENT_LATE_ABORT));
endtask

// HOST INTERFACE AT THE TOP
// Templates and type tables read back, the interrupt raised and cleared, CHAN_NEXT and CHAN_STATE
// read while the channels run, and the statistics compared with the ledger at the end.

task automatic expect_irq(bit level, string when);
  repeat (8) @(posedge clk);
  if (irq !== level) error($sformatf("irq is %b %s", irq, when));
endtask

task automatic check_templates();
  host_status_e result;
  logic [31:0] word;
  logic [1:0] response;
  foreach (model.layouts[t]) begin
    logic [191:0] words;
    if (!model.layouts[t].used) continue;
    words = 192'(template_of(model.layouts[t]));
    for (int w = 0; w < 6; w++) begin
      reg_read(TMPL_BASE + 20'(TMPL_STRIDE * t + 4 * w), word);
      if (word != words[32*w+:32])
        error($sformatf("template %0d word %0d reads %08h, written %08h", t, w, word,
                        words[32*w+:32]));
    end
  end

  // Template 5 is unused: reserved bits of word 5 read zero and word 6 is unmapped
  for (int w = 0; w < 6; w++) reg_write(TMPL_BASE + 20'(TMPL_STRIDE * 5 + 4 * w), 32'hFFFF_FFFF);
  for (int w = 0; w < 6; w++) begin
    reg_read(TMPL_BASE + 20'(TMPL_STRIDE * 5 + 4 * w), word);
    if (word != (w == 5 ? 32'h0000_0FFF : 32'hFFFF_FFFF))
      error($sformatf("unused template word %0d reads %08h after all ones", w, word));
  end
  axil.read32(TMPL_BASE + 20'(TMPL_STRIDE * 5 + 24), word, response);
  if (response != 2'b10 || word != 0)
    error($sformatf("template word 6 read answered %0d with %08h", response, word));
  axil.write32(TMPL_BASE + 20'(TMPL_STRIDE * 5 + 24), 32'h1234_5678, response);
  if (response != 2'b10) error($sformatf("template word 6 write answered %0d", response));
  for (int w = 0; w < 6; w++) reg_write(TMPL_BASE + 20'(TMPL_STRIDE * 5 + 4 * w), 0);

  // Type table: every loaded entry, an entry never written and an action out of range
  foreach (model.type_template[i]) begin
    int template_id = model.type_template[i];
    int code = model.type_code[i];
    table_command(HOST_TYPE_READ, 24'({template_id[2:0], code[7:0]}), 0, 0, 0, result);
    reg_read(REG_TABLE_DATA0, word);
    if (result != HOST_OK || int'(word[2:0]) != model.type_action[template_id][code])
      error($sformatf("type %0d/%0d reads %0d (%s), loaded %0d", template_id, code, word[2:0],
                      result.name(), model.type_action[template_id][code]));
  end
  table_command(HOST_TYPE_READ, 24'({3'd5, 8'h41}), 0, 0, 0, result);
  reg_read(REG_TABLE_DATA0, word);
  if (result != HOST_OK || word[2:0] != 3'(ACT_IGNORE))
    error($sformatf("unwritten type entry reads %0d (%s)", word[2:0], result.name()));
  table_command(HOST_TYPE_WRITE, 24'({3'd5, 8'h41}), 5, 0, 0, result);
  if (result != HOST_ERROR) error($sformatf("type write of action 5 answered %s", result.name()));
endtask

task automatic check_table_interrupt();
  logic [31:0] status;
  host_status_e result;
  reg_read(REG_IRQ_STATUS, status);
  if (!status[IRQ_INIT_DONE] || !status[IRQ_TABLE_DONE])
    error($sformatf("IRQ_STATUS %08h after initialization and table loading", status));
  expect_irq(0, "with every cause disabled");
  reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_TABLE_DONE));
  expect_irq(1, "with IRQ_TABLE_DONE enabled and set");
  reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_TABLE_DONE));
  reg_read(REG_IRQ_STATUS, status);
  if (status[IRQ_TABLE_DONE]) error("IRQ_TABLE_DONE not cleared by writing 1");
  expect_irq(0, "after IRQ_TABLE_DONE was cleared");
  table_command(HOST_TYPE_READ, 24'({3'd0, 8'h51}), 0, 0, 0, result);
  expect_irq(1, "after a table command with IRQ_TABLE_DONE enabled");
  reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_TABLE_DONE));
  expect_irq(0, "after the second clear");
  reg_write(REG_IRQ_ENABLE, 0);
endtask

// CHAN_NEXT never decreases within a session and never passes what has reached the port
task automatic sample_chan_next(int channel, inout longint unsigned last);
  longint unsigned value;
  longint unsigned arrived = 0;
  read_chan_next(channel, value);
  for (int port = 0; port < PORTS; port++) begin
    foreach (port_frames[port][index]) begin
      tb_frame frame = port_frames[port][index];
      if (frame.channel == channel && frame.started && frame.seq + frame.count > arrived)
        arrived = frame.seq + frame.count;
    end
  end
  if (value < last)
    error($sformatf("channel %0d CHAN_NEXT went back from %0d to %0d", channel, last, value));
  if (value > arrived)
    error($sformatf("channel %0d CHAN_NEXT %0d beyond the %0d that has arrived", channel, value,
                    arrived));
  last = value;
endtask

task automatic test_host_regs();
  int held;
  tb_frame frame;
  logic [31:0] state;
  logic [31:0] status;
  longint unsigned next_value[4];
  longint unsigned value;
  watchdog_limit = 700_000;
  bring_up(case_directory, "host_regs");
  check_templates();
  check_table_interrupt();

  // Events wait on a held sink, so IRQ_EVENT stays set through a clear. Channel 3's answer comes
  // late enough that its record is still open when CHAN_STATE is read after the channel 1 phase.
  answer_delay[3] = 12000;
  start_recovery_traffic(80, 0);
  reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_EVENT));
  while (!evt_tvalid && core_cycle < era_start + 40_000) wait_cycles(10);
  expect_irq(1, "with an event waiting and IRQ_EVENT enabled");
  reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_EVENT));
  reg_read(REG_IRQ_STATUS, status);
  if (!status[IRQ_EVENT]) error("IRQ_EVENT cleared while an event still waits");
  expect_irq(1, "after a clear with the event still waiting");
  event_sink.set_ready(80);

  // Registers of running channels
  foreach (next_value[channel]) next_value[channel] = 0;
  held = marked_frame(1, "held", 1);
  frame = port_frames[1][held];
  while (!port_frames[1][held-1].finished && core_cycle < era_start + 200_000) wait_cycles(20);
  for (int round = 0; round < 12; round++) begin
    for (int channel = 0; channel < 4; channel++) sample_chan_next(channel, next_value[channel]);
    wait_cycles(300);
  end
  read_chan_state(1, state);
  if (!state[4] || !state[5] || state[15:8] == 0 || state[23:16] < state[15:8])
    error($sformatf("channel 1 CHAN_STATE %08h with its hole open, expected STARTED, HOLE and pages",
                    state));
  read_chan_next(1, value);
  if (value != frame.seq)
    error($sformatf("channel 1 CHAN_NEXT %0d with its hole open, expected %0d", value, frame.seq));
  read_chan_state(10, state);
  if (state != 0) error($sformatf("CHAN_STATE of an unused channel reads %08h", state));
  g_mac[1].mac.release_frame(held);
  while (!frame.finished && core_cycle < era_start + 300_000) wait_cycles(20);
  wait_cycles(2000);
  read_chan_state(1, state);
  if (state[5] || state[15:8] != 0)
    error($sformatf("channel 1 CHAN_STATE %08h after its hole filled", state));
  begin
    int requests[$];
    while (count_channel_events(3, EVENT_REQUEST) == 0 && core_cycle < era_start + 300_000)
      wait_cycles(50);
    read_chan_state(3, state);
    if (!state[6]) error($sformatf("channel 3 CHAN_STATE %08h while its record waits for replay",
                                   state));
  end
  while (!macs_done() && core_cycle < era_start + 400_000) begin
    for (int channel = 0; channel < 4; channel++) sample_chan_next(channel, next_value[channel]);
    wait_cycles(500);
  end
  finish_recovery(300_000);

  // Final sequence state, and the high-half latch shared by every channel
  for (int channel = 0; channel < 4; channel++) begin
    longint unsigned end_seq = 0;
    foreach (port_frames[line_port(channel)][i]) begin
      tb_frame sent = port_frames[line_port(channel)][i];
      if (sent.channel == channel && sent.seq + sent.count > end_seq)
        end_seq = sent.seq + sent.count;
    end
    read_chan_next(channel, value);
    if (value != end_seq)
      error($sformatf("channel %0d CHAN_NEXT %0d at the end, expected %0d", channel, value, end_seq));
    read_chan_state(channel, state);
    if (!state[4] || state[5] || state[6] || state[7] || state[15:8] != 0 || state[23:16] != 0)
      error($sformatf("channel %0d CHAN_STATE %08h when idle", channel, state));
  end
  begin
    logic [31:0] low, high;
    reg_read(channel_register(2, CHAN_NEXT_LO), low);
    reg_read(channel_register(0, CHAN_NEXT_LO), low);
    reg_read(channel_register(2, CHAN_NEXT_HI), high);
    if (high != 0) error($sformatf("CHAN_NEXT_HI reads %08h, not the half of the last low read",
                                   high));
    reg_read(channel_register(2, CHAN_NEXT_LO), low);
    reg_read(channel_register(0, CHAN_NEXT_HI), high);
    if (high != 1) error($sformatf("CHAN_NEXT_HI reads %08h after channel 2's low word", high));
  end

  // Interrupt: the event cause clears once nothing waits, and the drop cause is set
  reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_EVENT));
  expect_irq(0, "after the event stream drained and IRQ_EVENT was cleared");
  reg_read(REG_IRQ_STATUS, status);
  if (!status[IRQ_DROP]) error("IRQ_DROP not set after a match miss");
  reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_DROP));
  expect_irq(1, "with IRQ_DROP enabled and set");
  reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_DROP));
  expect_irq(0, "after IRQ_DROP was cleared");
  reg_write(REG_IRQ_ENABLE, 0);

  check_ledger_counters();
  figure = $sformatf("%0d records and %0d events counted", record_sink.beats.size(),
                     event_sink.beats.size());
endtask

// Counters that follow from the ledger, the sinks and the frames sent
task automatic check_ledger_counters();
  longint unsigned value;
  logic [31:0] status;
  wait_cycles(2100);
  read_counter(STAT_RECORDS, value);
  if (value != longint'(record_sink.beats.size()))
    error($sformatf("STAT_RECORDS %0d, the sink took %0d", value, record_sink.beats.size()));
  read_counter(STAT_EVENTS, value);
  if (value != longint'(event_sink.beats.size()))
    error($sformatf("STAT_EVENTS %0d, the sink took %0d", value, event_sink.beats.size()));
  for (int port = 0; port < PORTS; port++) begin
    int frames = 0;
    int cut = 0;
    foreach (port_frames[port][i]) begin
      if (port_frames[port][i].finished) frames++;
      if (port_frames[port][i].cut_beat >= 0) cut++;
    end
    port_counter(port, STAT_PORT_FRAMES, value);
    if (value != longint'(frames))
      error($sformatf("port %0d STAT_PORT_FRAMES %0d, %0d frames sent", port, value, frames));
    port_counter(port, STAT_PORT_FCS, value);
    if (value != longint'(cut))
      error($sformatf("port %0d STAT_PORT_FCS %0d, %0d errors sent", port, value, cut));
    port_counter(port, STAT_PORT_MISS, value);
    if (value != (port == 2 ? 1 : 0))
      error($sformatf("port %0d STAT_PORT_MISS %0d", port, value));
  end
  for (int channel = 0; channel < 4; channel++) begin
    int packets = 0;
    expect_counter(channel, STAT_CHAN_SESSIONS, 1, "STAT_CHAN_SESSIONS");
    expect_counter(channel, STAT_CHAN_SKIPPED, skipped_in_ledger(channel), "STAT_CHAN_SKIPPED");
    expect_counter(channel, STAT_CHAN_ABORTS, model.event_count(EVENT_LATE_ABORT, channel),
                   "STAT_CHAN_ABORTS");
    expect_counter(channel, STAT_CHAN_REPLAY_STALE, 0, "STAT_CHAN_REPLAY_STALE");
    foreach (port_frames[line_port(channel)][i])
    if (port_frames[line_port(channel)][i].channel == channel &&
        port_frames[line_port(channel)][i].count > 0)
      packets++;
    if (channel == 0) begin
      expect_counter(channel, STAT_CHAN_PACKETS, packets, "STAT_CHAN_PACKETS");
      expect_counter(channel, STAT_CHAN_DUPLICATE, packets, "STAT_CHAN_DUPLICATE");
      expect_counter(channel, STAT_CHAN_TRIMMED, 0, "STAT_CHAN_TRIMMED");
    end else if (channel == 1) begin
      // Line A misses the held packet, so it counts once on B and never as a duplicate
      expect_counter(channel, STAT_CHAN_PACKETS, packets + 1, "STAT_CHAN_PACKETS");
      expect_counter(channel, STAT_CHAN_DUPLICATE, packets, "STAT_CHAN_DUPLICATE");
      expect_counter(channel, STAT_CHAN_TRIMMED, 0, "STAT_CHAN_TRIMMED");
    end
  end
  reg_read(REG_STATUS, status);
  if (status[31:3] != 0) error($sformatf("REG_STATUS %08h has reserved bits set", status));
endtask

// Applied sequences that the book skipped, by the ledger
function automatic int skipped_in_ledger(int channel);
  int count = 0;
  foreach (model.message_list[m]) begin
    tb_message message = model.message_list[m];
    string name = $sformatf("%0d/%0d", channel, message.session_index);
    if (message.channel != channel || message.effect) continue;
    if (!model.session_base.exists(name)) continue;
    if (message.seq < model.session_base[name] || message.seq >= model.session_end[name]) continue;
    if (model.in_declared(channel, message.session_index, message.seq) &&
        message.replay_cycle < 0)
      continue;
    count++;
  end
  return count;
endfunction

// LONG RANDOM TEST
// Three fixed cases in turn, each after a core reset: random settings on eight channels, losses
// on one line or both, session changes, FCS errors, sink stalls and random answers to requests.

task automatic test_random_recovery();
  int totals[7];
  string names[3] = '{"mixed_1", "mixed_2", "mixed_3"};
  watchdog_limit = 3_000_000;
  foreach (names[n]) begin
    int cuts = 0;
    stop_macs();
    bring_up(case_directory, names[n]);
    g_mac[0].mac.next_frame = 0;
    g_mac[1].mac.next_frame = 0;
    g_mac[2].mac.next_frame = 0;
    g_mac[3].mac.next_frame = 0;
    answer_policy.delete();
    answer_delay.delete();
    answers_pending.delete();
    answer_kinds.delete();
    answer_lo.delete();
    answer_cut.delete();
    for (int channel = 0; channel < 8; channel++) answer_policy[channel] = ANSWER_RANDOM;
    for (int port = 0; port < PORTS; port++) begin
      foreach (port_frames[port][i]) begin
        tb_frame frame = port_frames[port][i];
        if (frame.channel < 0 || frame.count == 0 || $urandom_range(99) >= 4) continue;
        frame.cut_beat = $urandom_range(frame.beats() - 1, 1);
        cuts++;
      end
    end
    start_recovery_traffic(85, 75);
    record_sink.set_stretches(1500 + $urandom_range(1500), 2500, 85);
    finish_recovery(600_000);
    if (model.open_ranges() != 0)
      error($sformatf("%s: %0d ranges never closed", names[n], model.open_ranges()));
    for (int kind = 1; kind <= 6; kind++) totals[kind] += model.event_count(kind);
    note($sformatf("%s: %0d FCS errors, %0d replay packets so far", names[n], cuts,
                   replay.packets.size()));
  end
  figure = $sformatf(
      "%0d declared, %0d recovered, %0d abandoned, %0d late aborts, %0d sessions over three cases",
      totals[int'(EVENT_DECLARED)],
      totals[int'(EVENT_RECOVERED)],
      totals[int'(EVENT_ABANDONED)],
      totals[int'(EVENT_LATE_ABORT)],
      totals[int'(EVENT_SESSION)]
  );
endtask

// THREE BACK-TO-BACK REPLAY PACKETS, THE FIRST ONE MALFORMED
// The record [lo, lo + 30) is answered by [lo, lo + 10), [lo + 10, lo + 20) and [lo + 20, lo + 30)
// sent back to back, with a zero length in message lo + 5. The record must not be reported
// recovered before split has offered the last of them to hfh_fld. If the cut is reported while the frontier
// still equals lo + 10, the record asks for [lo + 5, lo + 30) again and the test sends it.
// Otherwise [lo + 5, lo + 10) is abandoned with cause REPLAY_CUT and the record is recovered
// without it.

localparam int CAUSE_REPLAY_CUT = 7;

function automatic int find_event(int kind, int channel, longint unsigned lo, longint unsigned hi,
                                  int cause = -1);
  foreach (event_sink.beats[e]) begin
    event_t beat = event_at(e);
    if (int'(beat.kind) == kind && int'(beat.channel) == channel && beat.lo == lo &&
        (hi == 0 || beat.hi == hi) && (cause < 0 || cause_of(beat) == cause))
      return e;
  end
  return -1;
endfunction

task automatic test_replay_cut_record_28();
  longint unsigned lo = 0;
  longint unsigned hi = 0;
  int request = -1;
  int again = -1;
  int cut = -1;
  int recovered = -1;
  longint framed = -1;
  longint start;
  longint unsigned malformed;
  layout_t layout;
  watchdog_limit = 700_000;
  trace_clear();
  trace_on = 1;
  bring_up(case_directory, "replay_cut_record");
  layout = model.layouts[model.channels[0].template_id];
  start_macs();

  // The record's request
  start = core_cycle;
  while (request < 0 && core_cycle - start < 200_000) begin
    wait_cycles(20);
    foreach (event_sink.beats[e])
    if (request < 0 && event_at(e).kind == EVENT_REQUEST && event_at(e).channel == 0) request = e;
  end
  if (request < 0) begin
    error("no request for the lost packet");
    return;
  end
  lo = event_at(request).lo;
  hi = event_at(request).hi;
  if (hi - lo != 30) error($sformatf("the record is [%0d, %0d), expected 30 sequences", lo, hi));

  // Three answers back to back, the first with a zero length at lo + 5
  for (int part = 0; part < 3; part++) begin
    byte unsigned payload[$];
    byte unsigned packet[];
    model.replay_payload(0, 0, lo + 10 * part, lo + 10 * part + 10, payload);
    packet = payload;
    if (part == 0) begin
      int offsets[$];
      int lengths[$];
      int position;
      longint unsigned value = (64'h1_0000 - longint'(layout.length_adjust)) & 64'hFFFF;
      payload_messages(0, packet, offsets, lengths);
      position = offsets[5] + layout.length_offset;
      for (int i = 0; i < layout.length_bytes; i++) begin
        int shift = layout.little ? 8 * i : 8 * (layout.length_bytes - 1 - i);
        packet[position+i] = 8'(value >> shift);
      end
    end
    replay.enqueue(0, packet);
  end

  // The cut is asked for again, or abandoned, or the record is wrongly recovered
  start = core_cycle;
  while (again < 0 && cut < 0 && recovered < 0 && core_cycle - start < 30_000) begin
    wait_cycles(20);
    again = find_event(EVENT_REQUEST, 0, lo + 5, hi);
    cut = find_event(EVENT_ABANDONED, 0, lo + 5, lo + 10, CAUSE_REPLAY_CUT);
    recovered = find_event(EVENT_RECOVERED, 0, lo, hi);
  end
  if (again >= 0) begin
    note($sformatf("[%0d, %0d) asked for again", lo + 5, hi));
    if (recovered >= 0)
      error("recovered although [lo + 5, lo + 10) was cut before the request for the rest");
    send_replay(0, 0, lo + 5, hi);
  end else if (cut >= 0) begin
    note($sformatf("[%0d, %0d) abandoned as cut", lo + 5, lo + 10));
    if (recovered >= 0 && recovered < cut)
      error("recovered before the cut part [lo + 5, lo + 10) was abandoned");
  end else if (recovered >= 0) begin
    error($sformatf("[%0d, %0d) recovered although [%0d, %0d) was never applied, asked for again or abandoned",
                    lo, hi, lo + 5, lo + 10));
  end else begin
    error("the cut was neither asked for again nor abandoned");
  end

  // Recovery, only after split has offered the record's last message to hfh_fld
  start = core_cycle;
  while (recovered < 0 && core_cycle - start < 30_000) begin
    wait_cycles(20);
    recovered = find_event(EVENT_RECOVERED, 0, lo, hi);
  end
  if (trace_replay.exists(trace_key(0, longint'(hi - 1))))
    framed = trace_replay[trace_key(0, longint'(hi - 1))];
  if (recovered < 0) error($sformatf("[%0d, %0d) not recovered", lo, hi));
  else if (framed < 0 || event_sink.beats[recovered].valid_cycle <= framed)
    error($sformatf("recovered at cycle %0d before split offered sequence %0d (cycle %0d)",
                    event_sink.beats[recovered].valid_cycle, hi - 1, framed));

  wait_traffic_done(400_000);
  wait_passes_done();
  wait_quiet(3000);
  check_model(era_start, core_cycle + 1);

  // Each sequence of the record replayed once, the cut part only when it was asked for again
  for (longint unsigned seq = lo; seq < hi; seq++) begin
    tb_message message = model.messages[model.message_name(0, model.sessions[0][0], seq)];
    int expected = (seq >= lo + 5 && seq < lo + 10 && again < 0) ? 0 : 1;
    if (message.effect && message.replay_records != expected)
      error($sformatf("sequence %0d replayed %0d times, expected %0d", seq,
                      message.replay_records, expected));
  end
  channel_counter(0, STAT_CHAN_MALFORMED, malformed);
  if (malformed != 1) error($sformatf("STAT_CHAN_MALFORMED %0d, expected 1", malformed));
  begin
    string outcome = "neither asked again nor abandoned";
    if (again >= 0) outcome = "asked again";
    else if (cut >= 0) outcome = "abandoned as cut";
    figure = $sformatf("record [%0d, %0d) cut at %0d, %s, %0d requests, %0d recovered", lo, hi,
                       lo + 5, outcome, model.event_count(EVENT_REQUEST),
                       model.event_count(EVENT_RECOVERED));
  end
endtask

// HOLES EXPIRING TOGETHER
// 56 every-change channels each lose a packet on both lines and store the next one-message packet
// ahead, with windows that make the holes expire within two cycles of each other. Both sinks are
// always ready, so no record may be conflated or wait in hfh_out. The book's output is followed
// through its wiring, so that each token's events can be checked against every record the book
// computed before the token.

typedef struct {
  int     channel;
  token_e kind;
  int     records_before;
} marker_note_t;

marker_note_t book_markers      [$];
longint       book_record_cycles[$];  // cycle each record left the book, in stream order
longint       hole_open_cycle   [int];

always @(posedge clk) begin
  if (dut.core_rst_n && dut.rec_valid) begin
    if (dut.rec.marker)
      book_markers.push_back('{channel: int'(dut.rec.marker_channel), kind: dut.rec.token_kind,
                               records_before: book_record_cycles.size()});
    else book_record_cycles.push_back(core_cycle);
  end
  if (dut.core_rst_n && dut.hole_evt_valid && dut.hole_evt_ready && dut.hole_evt.kind == HOLE_OPEN)
    hole_open_cycle[int'(dut.hole_evt.channel)] = core_cycle;
end

task automatic test_hole_burst();
  localparam int CHANNELS = 56;
  longint unsigned conflated;
  longint earliest = 64'h7FFF_FFFF_FFFF_FFFF;
  longint latest = 0;
  int released = 0;
  int longest_wait = 0;
  int gap_markers[int];
  watchdog_limit = 400_000;
  bring_up(case_directory, "hole_burst");
  start_macs();
  wait_traffic_done(300_000);
  wait_passes_done();
  wait_quiet(3000);
  check_model(era_start, core_cycle + 1);
  expect_events(EVENT_DECLARED, CHANNELS, "declared");
  expect_events(EVENT_ABANDONED, CHANNELS, "abandoned");
  if (model.records_skipped != 0)
    error($sformatf("%0d records could not be checked by the model", model.records_skipped));

  // Expiries of the holes
  for (int channel = 0; channel < CHANNELS; channel++) begin
    longint deadline;
    if (!hole_open_cycle.exists(channel)) begin
      error($sformatf("channel %0d opened no hole", channel));
      continue;
    end
    deadline = hole_open_cycle[channel] + longint'(model.channels[channel].window);
    if (deadline < earliest) earliest = deadline;
    if (deadline > latest) latest = deadline;
  end
  if (latest - earliest > 2) begin
    error($sformatf("the holes expire over %0d cycles, not within two", latest - earliest));
    foreach (hole_open_cycle[channel])
    note($sformatf("channel %0d: hole opened at %0d, window %0d", channel,
                   hole_open_cycle[channel], model.channels[channel].window));
  end

  // Every message of an every-change channel has a record of its own
  read_counter(STAT_CONFLATED, conflated);
  if (conflated != 0) error($sformatf("STAT_CONFLATED counts %0d with the sink ready", conflated));
  if (count_reason(REASON_CONFLATED) != 0)
    error($sformatf("%0d conflated records with the sink ready", count_reason(REASON_CONFLATED)));
  for (int channel = 0; channel < CHANNELS; channel++) begin
    int found[$];
    event_t declared;
    tb_message message;
    string name;
    channel_events(channel, EVENT_DECLARED, era_start, found);
    if (found.size() != 1) continue;
    declared = event_at(found[0]);
    name = model.message_name(channel, declared.session, declared.hi);
    message = model.messages.exists(name) ? model.messages[name] : null;
    if (message == null || !message.effect) begin
      error($sformatf("channel %0d: no applied message follows the hole at %0d", channel,
                      declared.hi));
      continue;
    end
    if (message.live_records == 1 && message.live_record >= 0 &&
        model.record_fields[message.live_record].reason == REASON_UPDATE)
      released++;
    else
      error($sformatf("channel %0d sequence %0d released after the hole has %0d own records",
                      channel, declared.hi, message.live_records));
  end
  foreach (model.message_list[m]) begin
    tb_message message = model.message_list[m];
    if (message.channel >= CHANNELS || !message.offered || !message.effect || !message.every)
      continue;
    if (message.live_records != 1)
      error($sformatf("channel %0d sequence %0d has %0d own records", message.channel, message.seq,
                      message.live_records));
  end

  // Each token's events follow every record the book computed before it
  foreach (book_markers[k]) begin
    marker_note_t marker = book_markers[k];
    int found[$];
    longint last_record;
    if (marker.kind != TOKEN_GAP) continue;
    gap_markers[marker.channel]++;
    channel_events(marker.channel, EVENT_DECLARED, era_start, found);
    if (found.size() != 1 || marker.records_before == 0) continue;
    if (marker.records_before > record_sink.beats.size()) begin
      error($sformatf("channel %0d: %0d records sent before the token, %0d reached the sink",
                      marker.channel, marker.records_before, record_sink.beats.size()));
      continue;
    end
    last_record = record_sink.beats[marker.records_before-1].accept_cycle;
    if (event_sink.beats[found[0]].valid_cycle <= last_record)
      error($sformatf("channel %0d: %s offered at %0d, before record %0d was taken at %0d",
                      marker.channel, event_line(found[0]), event_sink.beats[found[0]].valid_cycle,
                      marker.records_before - 1, last_record));
  end
  for (int channel = 0; channel < CHANNELS; channel++)
  if (!gap_markers.exists(channel) || gap_markers[channel] != 1)
    error($sformatf("channel %0d: %0d gap markers left the book, expected 1", channel,
                    gap_markers.exists(channel) ? gap_markers[channel] : 0));

  // With the sink ready, a record leaves the cycle after the book sends it
  if (book_record_cycles.size() != record_sink.beats.size())
    error($sformatf("the book sent %0d records and the sink took %0d", book_record_cycles.size(),
                    record_sink.beats.size()));
  foreach (record_sink.beats[i]) begin
    int waited;
    if (i >= book_record_cycles.size()) break;
    waited = int'(record_sink.beats[i].accept_cycle - book_record_cycles[i]);
    if (waited > longest_wait) longest_wait = waited;
  end
  if (longest_wait > 1)
    error($sformatf("a record waited %0d cycles in hfh_out with the sink ready", longest_wait));
  figure = $sformatf("%0d released messages with records of their own, expiries within %0d cycles, %0d conflated, records out after %0d cycles at most",
                     released, latest - earliest, conflated, longest_wait);
endtask

// TEST SELECTION

function automatic bit recovery_test_exists(string name);
  return name inside {"top_replay_on", "top_replay_timeout", "top_replay_refresh",
                      "top_replay_truncated", "top_session_sweep", "top_replay_cut_record_28",
                      "top_hole_burst"};
endfunction

function automatic bit recovery_late_test_exists(string name);
  return name inside {"top_gap_merge", "top_abort_replay", "top_host_regs",
                      "top_random_recovery"};
endfunction

task automatic run_recovery_test(string name);
  case (name)
    "top_replay_on": test_replay_on();
    "top_replay_timeout": test_replay_timeout();
    "top_replay_refresh": test_replay_refresh();
    "top_replay_truncated": test_replay_truncated();
    "top_replay_cut_record_28": test_replay_cut_record_28();
    "top_hole_burst": test_hole_burst();
    default: test_session_sweep();
  endcase
endtask

task automatic run_recovery_late_test(string name);
  case (name)
    "top_gap_merge": test_gap_merge();
    "top_abort_replay": test_abort_replay();
    "top_host_regs": test_host_regs();
    default: test_random_recovery();
  endcase
endtask
