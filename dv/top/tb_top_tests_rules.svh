// OWNERSHIP, PROVISIONAL PACKETS, TABLE COMMANDS AND CUT HEADERS

// First record of a reason, channel and sequence, or -1 when none came within the limit
task automatic wait_record(reason_e reason, int channel, longint unsigned seq, longint limit,
                           output int found);
  longint start = core_cycle;
  int scan = 0;
  found = -1;
  while (found < 0 && core_cycle - start < limit) begin
    while (found < 0 && scan < record_sink.beats.size()) begin
      record_t record = record_t'(record_sink.beats[scan].data);
      if (record.reason == reason && int'(record.channel) == channel && record.seq == seq)
        found = scan;
      scan++;
    end
    if (found < 0) wait_cycles(10);
  end
endtask

// Receive reset of a port right after the frame's given number of beats was taken
task automatic reset_after_beats(int port, tb_frame frame, int beats);
  longint start = core_cycle;
  while (frame.beats_sent < beats && !frame.finished && core_cycle - start < 200_000) begin
    wait_rx_edge(port);
    #1;
  end
  if (frame.beats_sent != beats) begin
    error($sformatf("port %0d: the frame to cut had %0d beats taken, not %0d", port,
                    frame.beats_sent, beats));
    return;
  end
  #100;
  rx_reset(port, 1);
  repeat (12) wait_rx_edge(port);
  #(RX_HALF_PS / 2);
  rx_reset(port, 0);
endtask

task automatic expect_entry_side(string what, side_t side, tb_message message, bit ask);
  longint unsigned price = ask ? message.ask_price : message.bid_price;
  longint unsigned size = ask ? message.ask_size : message.bid_size;
  if (side.price != price_t'(price) || side.size != size_t'(size))
    error($sformatf("%s holds %0d x%0d, expected %0d x%0d from channel %0d sequence %0d", what,
                    side.price, side.size, price, size, message.channel, message.seq));
  if (side.state.stale || side.state.replayed)
    error($sformatf("%s has stale %0d replayed %0d, expected the live write of sequence %0d",
                    what, side.state.stale, side.state.replayed, message.seq));
endtask

// REPLAY AGAINST A MERGE-STALE OWNER
// Channel 15 is merge-stale during its first pass when it quotes instrument 300 live after the
// gap of channel 7. The replay of channel 7's lost quote must be refused whole, because the
// entry's channel wrote both sides live in its current epoch.

task automatic test_replay_merge_owner();
  localparam int OWNER = 7;
  localparam int WRITER = 15;
  localparam int VENUE = 1;
  localparam int INSTRUMENT = 300;
  tb_message lost;
  tb_message refresh;
  book_read_rsp_t entry;
  logic [31:0] state;
  int declared[$];
  int found;
  watchdog_limit = 600_000;
  bring_up(case_directory, "replay_merge_owner");
  lost = message_for(OWNER, INSTRUMENT, 2, 3);
  refresh = message_for(WRITER, INSTRUMENT, 6, 7);
  start_macs();

  // Live refresh by the merge-stale channel
  wait_record(REASON_UPDATE, WRITER, 6, 100_000, found);
  if (found < 0) error("channel 15 sequence 6 produced no record");
  read_chan_state(WRITER, state);
  note($sformatf("channel %0d CHAN_STATE %02h before the replay", WRITER, state[7:0]));
  if (state[7:0] != 8'h17)
    error($sformatf("channel %0d CHAN_STATE %02h, expected 17 (merge-stale in its pass)", WRITER,
                    state[7:0]));
  if (count_channel_events(OWNER, EVENT_REQUEST) != 1)
    error($sformatf("channel %0d sent %0d requests before the replay, expected 1", OWNER,
                    count_channel_events(OWNER, EVENT_REQUEST)));
  book_read(INSTRUMENT, VENUE, entry);
  if (int'(entry.entry.channel) != WRITER)
    error($sformatf("entry %0d/%0d has channel %0d before the replay, expected %0d", INSTRUMENT,
                    VENUE, entry.entry.channel, WRITER));

  // Replay of the lost quote
  send_replay(OWNER, 0, 2, 3);
  wait_record(REASON_REPLAY, OWNER, 2, 20_000, found);
  if (found < 0) error("the replayed message produced no REASON_REPLAY record");
  book_read(INSTRUMENT, VENUE, entry);
  note($sformatf("entry %0d/%0d after the replay: channel %0d, bid %0d x%0d replayed %0d, ask %0d x%0d replayed %0d",
                 INSTRUMENT, VENUE, entry.entry.channel, entry.entry.bid.price,
                 entry.entry.bid.size, entry.entry.bid.state.replayed, entry.entry.ask.price,
                 entry.entry.ask.size, entry.entry.ask.state.replayed));
  if (int'(entry.entry.channel) != WRITER)
    error($sformatf("entry %0d/%0d has channel %0d after the replay, expected %0d", INSTRUMENT,
                    VENUE, entry.entry.channel, WRITER));
  expect_entry_side("bid after the replay", entry.entry.bid, refresh, 0);
  expect_entry_side("ask after the replay", entry.entry.ask, refresh, 1);
  read_chan_state(WRITER, state);
  if (!state[1])
    error($sformatf("channel %0d left its merge before the replay was read back", WRITER));

  wait_traffic_done(200_000);
  wait_passes_done();
  wait_pass_bound();
  wait_quiet(3000);
  check_model(era_start, core_cycle + 1);
  expect_sequence(OWNER, '{EVENT_SESSION, EVENT_DECLARED, EVENT_REQUEST, EVENT_RECOVERED});
  channel_events(WRITER, EVENT_DECLARED, 0, declared);
  if (declared.size() != 2 || outcome_of(event_at(declared[0])) != int'(OUTCOME_FLIP) ||
      outcome_of(event_at(declared[1])) != int'(OUTCOME_MERGE))
    error($sformatf("channel %0d declared %0d gaps, expected a flip and then a merge", WRITER,
                    declared.size()));
  expect_counter(OWNER, STAT_CHAN_REPLAY_STALE, 0, "STAT_CHAN_REPLAY_STALE");
  if (lost == null || refresh == null) error("the case lacks the lost quote or the refresh");
  figure = $sformatf("entry %0d/%0d kept channel %0d's quote", INSTRUMENT, VENUE,
                     entry.entry.channel);
endtask

// PROVISIONAL PACKET WHOSE HOLE FILLED BEFORE ITS END
// A's [9, 11) lies beyond a second break at its header, but B's [3, 5), decided three cycles
// later, fills the hole and reaches the run, so at its last beat it opens the hole [7, 9).

task automatic test_provisional_filled();
  localparam int CHANNEL = 3;
  tb_frame ahead;
  tb_frame fill;
  logic [31:0] status;
  watchdog_limit = 400_000;
  bring_up(case_directory, "provisional_filled");
  ahead = port_frames[2][marked_frame(2, "race", 0)];
  fill = port_frames[3][marked_frame(3, "race", 1)];
  reg_write(REG_IRQ_STATUS, 32'hF);
  start_macs();
  wait_traffic_done(200_000);
  wait_passes_done();
  wait_quiet(3000);
  note($sformatf("A [%0d, %0d) header at %0d and end at %0d, B [%0d, %0d) header at %0d",
                 ahead.seq, ahead.seq + longint'(ahead.count), header_cycle(ahead),
                 ahead.beat_cycle[ahead.last_beat()], fill.seq, fill.seq + longint'(fill.count),
                 header_cycle(fill)));
  if (header_cycle(fill) <= header_cycle(ahead) ||
      header_cycle(fill) >= ahead.beat_cycle[ahead.last_beat()])
    error("B's header word did not arrive between the header and the end of A's packet");
  check_model(era_start, core_cycle + 1);
  expect_events(EVENT_DECLARED, 0, "declared");
  expect_counter(CHANNEL, STAT_CHAN_BUFFER_FULL, 0, "STAT_CHAN_BUFFER_FULL");
  reg_read(REG_IRQ_STATUS, status);
  if (status[IRQ_DROP]) error("IRQ_DROP is set");
  for (int k = 0; k < ahead.count; k++) begin
    tb_message message = frame_message(ahead, k);
    if (message != null && message.effect && message.live_records != 1)
      error($sformatf("sequence %0d has %0d live records, expected 1", ahead.seq + longint'(k),
                      message.live_records));
  end
  figure = $sformatf("%0d gaps declared, %0d records", model.event_count(EVENT_DECLARED),
                     record_sink.beats.size());
endtask

// FULL-BUFFER DROP OF A PROVISIONAL PACKET FILLED UNDER IT
// Channels 6 and 7 hold every page above the reserve, so A's [9, 49) of channel 5 gets none at
// its header. B's [5, 9) fills the hole below it before it ends, and at its end the packet is
// dropped for lack of pages and [9, 49) opens as a hole, which B's held copy then fills.

// Pages of a stored packet, counted in whole 32-byte rows from its first 16-byte beat with a
// message byte
function automatic int stored_pages(tb_frame frame);
  int first = (frame.message_offset[0] - frame.payload_offset) / 16 * 16;
  int last = frame.message_offset[$] + frame.message_bytes[$] - frame.payload_offset;
  int rows = (last - first + 31) / 32;
  return (32 * rows + 255) / 256;
endfunction

// A line's frame of a channel that starts at seq
function automatic tb_frame line_frame(int channel, int line, longint unsigned seq);
  for (int port = 0; port < PORTS; port++)
  foreach (port_frames[port][index]) begin
    tb_frame frame = port_frames[port][index];
    if (frame.channel == channel && frame.line == line && frame.seq == seq) return frame;
  end
  return null;
endfunction

task automatic test_reserve_fill_count();
  localparam int FILLED = 5;
  localparam int BUFFER_PAGES = 64;
  localparam int RESERVE = 8;
  localparam longint unsigned LOST_END = 9;
  int holders[2] = '{6, 7};
  int held[2] = '{48, 8};
  int pages[2] = '{0, 0};
  longint declared_at[2];
  tb_frame ahead;
  tb_frame fill;
  tb_frame copy;
  tb_frame first_stored;
  logic [31:0] status;
  logic [31:0] state;
  longint unsigned next;
  int free_pages = BUFFER_PAGES;
  int window;
  watchdog_limit = 600_000;
  bring_up(case_directory, "reserve_fill_count");
  ahead = marked("race", 0);
  fill = marked("race", 1);
  copy = marked("fill", FILLED);
  window = model.channels[FILLED].window;
  reg_read(REG_IRQ_STATUS, status);
  if (status[IRQ_DROP]) error("IRQ_DROP is set before any traffic");

  // Pages the A packets of channels 6 and 7 take
  for (int port = 0; port < PORTS; port++)
  foreach (port_frames[port][index]) begin
    tb_frame frame = port_frames[port][index];
    foreach (holders[i])
    if (frame.channel == holders[i] && frame.line == 0 && frame.seq >= LOST_END)
      pages[i] += stored_pages(frame);
  end
  foreach (holders[i])
  if (pages[i] != held[i])
    error($sformatf("channel %0d stores %0d pages on A, the case needs %0d", holders[i],
                    pages[i], held[i]));
  start_macs();

  // Only the reserve left
  foreach (holders[i]) begin
    tb_frame last = marked("stored", holders[i]);
    while (!last.finished) wait_cycles(10);
  end
  wait_cycles(300);
  read_chan_state(FILLED, state);
  note($sformatf("channel %0d CHAN_STATE %06h before the race", FILLED, state[23:0]));
  free_pages -= int'(state[23:16]);
  if (state[23:8] != 0 || state[5] || !state[4])
    error($sformatf("channel %0d CHAN_STATE %06h, expected STARTED with no hole or page", FILLED,
                    state[23:0]));
  foreach (holders[i]) begin
    read_chan_state(holders[i], state);
    note($sformatf("channel %0d CHAN_STATE %06h before the race", holders[i], state[23:0]));
    free_pages -= int'(state[23:16]);
    if (int'(state[15:8]) != pages[i] || int'(state[23:16]) != pages[i] || !state[5])
      error($sformatf("channel %0d CHAN_STATE %06h, expected HOLE and %0d ahead and buffer pages",
                      holders[i], state[23:0], pages[i]));
  end
  if (free_pages != RESERVE)
    error($sformatf("%0d pages free before the race, expected the reserve of %0d", free_pages,
                    RESERVE));
  if (ahead.started) error("A's [9, 49) started before the free pages were read");

  // B's [5, 9) fills while A's [9, 49) still arrives
  while (!fill.finished) wait_cycles(1);
  read_chan_next(FILLED, next);
  if (next != LOST_END)
    error($sformatf("channel %0d CHAN_NEXT %0d after B's [5, 9), expected %0d", FILLED, next,
                    LOST_END));
  if (ahead.finished) error("A's [9, 49) ended before CHAN_NEXT showed the fill");
  while (!ahead.finished) wait_cycles(10);
  note($sformatf("A [%0d, %0d) header at %0d and end at %0d, B [%0d, %0d) header at %0d",
                 ahead.seq, ahead.seq + longint'(ahead.count), header_cycle(ahead),
                 ahead.beat_cycle[ahead.last_beat()], fill.seq, fill.seq + longint'(fill.count),
                 header_cycle(fill)));
  if (header_cycle(fill) <= header_cycle(ahead) ||
      header_cycle(fill) >= ahead.beat_cycle[ahead.last_beat()])
    error("B's header word did not arrive between the header and the end of A's packet");

  // A's [9, 49) dropped at its end, its range a hole
  wait_cycles(300);
  reg_read(REG_IRQ_STATUS, status);
  note($sformatf("IRQ_STATUS %02h after A's packet ended", status[7:0]));
  if (!status[IRQ_DROP]) error("IRQ_DROP is not set after the full-buffer drop");
  expect_counter(FILLED, STAT_CHAN_BUFFER_FULL, 1, "STAT_CHAN_BUFFER_FULL");
  read_chan_next(FILLED, next);
  read_chan_state(FILLED, state);
  if (next != LOST_END || !state[5] || state[23:8] != 0)
    error($sformatf("channel %0d CHAN_NEXT %0d CHAN_STATE %06h, expected %0d, HOLE, no page",
                    FILLED, next, state[23:0], LOST_END));
  foreach (holders[i]) begin
    read_chan_state(holders[i], state);
    if (int'(state[15:8]) != pages[i])
      error($sformatf("channel %0d holds %0d ahead pages after the race, expected %0d",
                      holders[i], state[15:8], pages[i]));
  end

  // B's copy fills the hole, then channels 6 and 7 expire
  release_held(copy.port, copy.index);
  while (!copy.finished) wait_cycles(10);
  foreach (holders[i]) begin
    first_stored = line_frame(holders[i], 0, LOST_END);
    wait_event(EVENT_DECLARED, holders[i], 5, 2 * longint'(window), declared_at[i]);
    if (declared_at[i] < 0) begin
      error($sformatf("channel %0d never declared [5, %0d)", holders[i], LOST_END));
    end else begin
      note($sformatf("channel %0d declared [5, %0d) at %0d, %0d cycles after its hole opened",
                     holders[i], LOST_END, declared_at[i],
                     declared_at[i] - first_stored.beat_cycle[first_stored.last_beat()]));
      if (declared_at[i] < first_stored.beat_cycle[first_stored.last_beat()] + window)
        error($sformatf("channel %0d declared its hole before its window of %0d", holders[i],
                        window));
      if (declared_at[i] < copy.beat_cycle[copy.last_beat()])
        error($sformatf("channel %0d declared its hole before channel 5's hole was filled",
                        holders[i]));
    end
  end

  wait_traffic_done(200_000);
  wait_passes_done();
  wait_pass_bound();
  wait_quiet(3000);
  check_model(era_start, core_cycle + 1);
  expect_sequence(FILLED, '{EVENT_SESSION});
  expect_applied_once(FILLED, ahead.session, 1, ahead.seq + longint'(ahead.count));
  read_chan_next(FILLED, next);
  if (next != ahead.seq + longint'(ahead.count))
    error($sformatf("channel %0d CHAN_NEXT %0d at the end, expected %0d", FILLED, next,
                    ahead.seq + longint'(ahead.count)));
  expect_counter(FILLED, STAT_CHAN_PACKETS, 3, "STAT_CHAN_PACKETS");
  foreach (holders[i]) begin
    expect_sequence(holders[i], '{EVENT_SESSION, EVENT_DECLARED, EVENT_ABANDONED});
    expect_counter(holders[i], STAT_CHAN_CAP, 0, "STAT_CHAN_CAP");
  end

  // No other drop count
  for (int channel = 0; channel < int'(HFH_CFG.channels); channel++)
  expect_counter(channel, STAT_CHAN_BUFFER_FULL, channel == FILLED, "STAT_CHAN_BUFFER_FULL");
  for (int port = 0; port < PORTS; port++)
  for (int index = STAT_PORT_FCS; index <= STAT_PORT_DISABLED; index++)
  expect_port_counter(port, index, 0, $sformatf("port counter %0d", index));
  figure = $sformatf("%0d pages free at the race, %0d gaps declared, %0d records", free_pages,
                     model.event_count(EVENT_DECLARED), record_sink.beats.size());
endtask

// UNKNOWN TABLE OPERATIONS
// Every unknown code finishes with HOST_ERROR and sets IRQ_TABLE_DONE, and the case then runs as
// if nothing had been written.

task automatic test_table_unknown_op();
  int codes[$] = '{0, 11, 15};
  logic [31:0] status;
  host_status_e result;
  watchdog_limit = 500_000;
  bring_up(case_directory, "ab_overlap");
  reg_write(REG_IRQ_ENABLE, 0);
  reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_TABLE_DONE));
  reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_TABLE_DONE));
  expect_irq(0, "with IRQ_TABLE_DONE cleared");

  foreach (codes[i]) begin
    int polls = 0;
    reg_write(REG_TABLE_CMD, 32'(codes[i]));
    do begin
      reg_read(REG_TABLE_STATUS, status);
      polls++;
    end while (status[0] && polls < 1000);
    if (status[0]) error($sformatf("operation %0d never finished", codes[i]));
    if (status[2:1] != 2'(HOST_ERROR))
      error($sformatf("operation %0d answered %0d, expected HOST_ERROR", codes[i], status[2:1]));
    reg_read(REG_IRQ_STATUS, status);
    if (!status[IRQ_TABLE_DONE])
      error($sformatf("operation %0d finished without setting IRQ_TABLE_DONE", codes[i]));
    expect_irq(1, $sformatf("after operation %0d", codes[i]));
    reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_TABLE_DONE));
    expect_irq(0, $sformatf("after operation %0d was acknowledged", codes[i]));
  end

  // A known operation beside them
  table_command(HOST_TYPE_READ, 24'({3'd0, 8'h51}), 0, 0, 0, result);
  reg_read(REG_IRQ_STATUS, status);
  if (!status[IRQ_TABLE_DONE]) error("HOST_TYPE_READ finished without setting IRQ_TABLE_DONE");
  reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_TABLE_DONE));
  reg_write(REG_IRQ_ENABLE, 0);

  start_macs();
  wait_traffic_done(300_000);
  wait_quiet(3000);
  check_model(era_start, core_cycle + 1);
  expect_events(EVENT_DECLARED, 0, "declared");
  figure = $sformatf("%0d unknown operations answered, %0d records", codes.size(),
                     record_sink.beats.size());
endtask

// HEARTBEAT CUT ON ITS HEADER WORD
// The FCS error comes on the word that completes the header of a heartbeat five beyond next.
// The port counts it and nothing else changes.

task automatic test_heartbeat_fcs();
  tb_frame frame;
  longint unsigned next;
  watchdog_limit = 500_000;
  bring_up(case_directory, "header_cut");
  frame = port_frames[0][marked_frame(0, "heartbeat", 0)];
  frame.cut_beat = frame.beats() - 1;
  if (header_beat(frame) != frame.cut_beat)
    error($sformatf("the heartbeat's header ends at beat %0d, not on its cut beat %0d",
                    header_beat(frame), frame.cut_beat));
  start_macs();
  wait_traffic_done(300_000);
  wait_passes_done();
  wait_quiet(3000);
  check_model(era_start, core_cycle + 1);
  expect_events(EVENT_DECLARED, 0, "declared");
  expect_port_counter(0, STAT_PORT_FCS, 1, "STAT_PORT_FCS");
  expect_channel_counter(0, STAT_CHAN_MALFORMED, 0, "STAT_CHAN_MALFORMED");
  read_chan_next(0, next);
  if (next != 13) error($sformatf("channel 0 CHAN_NEXT %0d, expected 13", next));
  figure = $sformatf("heartbeat [%0d] cut, %0d records", frame.seq, record_sink.beats.size());
endtask

// RECEIVE RESETS AROUND THE HEADER WORD
// Two four-message packets on A are cut by a reset of port 2 before their first message ends.
// Channel 1's is cut after its eighth beat, so the abort mark comes on the word that completes its
// header and only the port counts it. Channel 2's is cut two beats later, after its header fields
// arrived, so it is decided and handled as a late abort that delivered nothing. B's copy trails by
// 5 ns and is dropped as a duplicate before the report, so the range is declared.

task automatic test_reset_cut_header();
  localparam int HEADER_BEAT = 7;
  localparam int REPORT_CYCLES = 16;
  localparam int MARGIN = 10;
  // Channel 1 is cut right after the header word, so its port may drop it. A receive reset
  // flushes words not yet read on the core side, so channel 2 is cut six beats after the header
  // word, once its header and first message have surely crossed, and before its last message.
  int cut_beats[2] = '{8, 14};
  tb_frame cut[2];
  tb_frame heartbeat;
  watchdog_limit = 600_000;
  bring_up(case_directory, "header_cut");
  heartbeat = port_frames[0][marked_frame(0, "heartbeat", 0)];
  heartbeat.cut_beat = heartbeat.beats() - 1;
  foreach (cut[i]) begin
    cut[i] = port_frames[2][marked_frame(2, "reset", i + 1)];
    if (header_beat(cut[i]) != HEADER_BEAT)
      error($sformatf("channel %0d: the header ends at beat %0d, not in beat %0d", i + 1,
                      header_beat(cut[i]), HEADER_BEAT));
  end
  if ((cut[0].message_offset[0] + cut[0].message_bytes[0] - 1) / 8 < cut_beats[0])
    error("channel 1: the first message ends before the cut");
  if ((cut[1].message_offset[0] + cut[1].message_bytes[0] - 1) / 8 + 2 >= cut_beats[1])
    error("channel 2: the first message does not end two beats before the cut");
  if ((cut[1].message_offset[3] + cut[1].message_bytes[3] - 1) / 8 < cut_beats[1])
    error("channel 2: the last message ends before the cut");
  record_sink.set_ready(100);
  event_sink.set_ready(100);
  start_macs();
  foreach (cut[i]) reset_after_beats(2, cut[i], cut_beats[i]);
  wait_traffic_done(400_000);
  wait_passes_done();
  wait_quiet(3000);
  check_model(era_start, core_cycle + 1);
  expect_port_counter(2, STAT_PORT_RESET_ABORT, 2, "STAT_PORT_RESET_ABORT");

  foreach (cut[i]) begin
    int channel = i + 1;
    longint packet_end = cut[i].seq + longint'(cut[i].count);
    tb_frame copy = copy_of(cut[i]);
    int declared[$];
    int aborts[$];
    longint lag, skew;
    expect_channel_counter(channel, STAT_CHAN_MALFORMED, 0, "STAT_CHAN_MALFORMED");
    if (copy == null || !copy.finished) begin
      error($sformatf("channel %0d: B's copy was not sent", channel));
      continue;
    end
    lag = copy.beat_cycle[0] - cut[i].beat_cycle[0];
    skew = cut[i].beat_cycle[cut_beats[i]-1] - cut[i].beat_cycle[0] + REPORT_CYCLES;
    note($sformatf("channel %0d: cut after beat %0d, B trails by %0d cycles against %0d",
                   channel, cut_beats[i], lag, skew));
    channel_events(channel, EVENT_DECLARED, 0, declared);
    channel_events(channel, EVENT_LATE_ABORT, 0, aborts);
    if (channel == 1) begin
      if (declared.size() != 0)
        error({"channel 1: a gap for a frame only its port may count: ", event_line(declared[0])});
      if (aborts.size() != 0)
        error({"channel 1: a late abort for a frame only its port may count: ",
               event_line(aborts[0])});
    end else begin
      // The packet is decided, delivers its first messages, and its report finds B's copy
      // already dropped as a duplicate, so the rest is declared after its fresh window
      if (lag > skew - MARGIN) error("channel 2: B's copy does not arrive before the report");
      if (aborts.size() != 1 || event_at(aborts[0]).lo <= cut[i].seq ||
          event_at(aborts[0]).lo >= packet_end || event_at(aborts[0]).hi != packet_end) begin
        error($sformatf("channel 2: %0d late aborts, expected one [k, %0d) with %0d < k",
                        aborts.size(), packet_end, cut[i].seq));
      end else if (declared.size() != 1 || event_at(declared[0]).lo != event_at(aborts[0]).lo ||
                   event_at(declared[0]).hi != packet_end) begin
        error($sformatf("channel 2: %0d gaps declared, expected [%0d, %0d) alone",
                        declared.size(), event_at(aborts[0]).lo, packet_end));
      end
    end
  end
  figure = $sformatf("%0d gaps declared, %0d late aborts, %0d records",
                     model.event_count(EVENT_DECLARED), model.event_count(EVENT_LATE_ABORT),
                     record_sink.beats.size());
endtask

// COMMANDS OUTSIDE THE REDUCED BUILD
// The reduced build has 4 venues, 1,024 instruments and 16 channels. A command that names a
// code above them answers HOST_ERROR and changes nothing.

function automatic bit reduced_build();
  return HFH_CFG.instruments == 1024 && HFH_CFG.venues == 4 && HFH_CFG.channels == 16;
endfunction

task automatic read_book_window(output logic [31:0] words[14]);
  foreach (words[w]) reg_read(BOOK_WINDOW_BASE + 20'(4 * w), words[w]);
endtask

task automatic test_reduced_book_read();
  localparam int INSTRUMENT = 3;
  int outside_venue[2] = '{5, 0};
  int outside_instrument[2] = '{INSTRUMENT, 1500};
  logic [31:0] loaded[14];
  logic [31:0] reread[14];
  host_status_e result;
  watchdog_limit = 400_000;
  if (!reduced_build()) begin
    $display("FAIL %s: the test needs the reduced build (+define+HFH_REDUCED)", test_name);
    $fatal(1, "build");
  end
  bring_up(case_directory, "reduced_tables");
  start_macs();
  wait_traffic_done(200_000);
  wait_quiet(3000);

  // A read inside the build loads the window that the refused reads must leave alone
  table_command(HOST_BOOK_READ, 24'({3'd0, 13'(INSTRUMENT)}), 0, 0, 0, result);
  if (result != HOST_OK) error($sformatf("book read of %0d/0 answered %s", INSTRUMENT,
                                         result.name()));
  read_book_window(loaded);
  foreach (outside_venue[i]) begin
    table_command(HOST_BOOK_READ, 24'({3'(outside_venue[i]), 13'(outside_instrument[i])}), 0, 0,
                  0, result);
    if (result != HOST_ERROR)
      error($sformatf("book read of %0d/%0d answered %s, expected HOST_ERROR",
                      outside_instrument[i], outside_venue[i], result.name()));
    read_book_window(reread);
    if (reread != loaded)
      error($sformatf("book read of %0d/%0d changed the window", outside_instrument[i],
                      outside_venue[i]));
  end
  check_model(era_start, core_cycle + 1);
  figure = $sformatf("%0d reads outside the build refused", $size(outside_venue));
endtask

task automatic test_reduced_match_insert();
  localparam int OUTSIDE_CHANNEL = 20;
  tb_frame frame;
  logic [47:0] key;
  host_status_e result;
  longint unsigned misses;
  watchdog_limit = 400_000;
  if (!reduced_build()) begin
    $display("FAIL %s: the test needs the reduced build (+define+HFH_REDUCED)", test_name);
    $fatal(1, "build");
  end
  bring_up(case_directory, "reduced_tables");
  frame = port_frames[0][marked_frame(0, "outside", OUTSIDE_CHANNEL)];
  key = {frame.address, 16'(frame.udp_port)};

  // Insert of a new key naming channel 20
  table_command(HOST_MATCH_INSERT, 0, {key[31:16], key[15:0]}, {9'd0, 1'b0, 6'(OUTSIDE_CHANNEL),
                key[47:32]}, 0, result);
  if (result != HOST_ERROR)
    error($sformatf("match insert naming channel %0d answered %s, expected HOST_ERROR",
                    OUTSIDE_CHANNEL, result.name()));

  // A frame to the key is a match miss, and the key is not there to delete
  start_macs();
  wait_traffic_done(200_000);
  wait_quiet(3000);
  check_model(era_start, core_cycle + 1);
  port_counter(0, STAT_PORT_MISS, misses);
  if (misses != 1) error($sformatf("port 0 counted %0d match misses, expected 1", misses));
  table_command(HOST_MATCH_DELETE, 0, {key[31:16], key[15:0]}, {9'd0, 1'b0, 6'(OUTSIDE_CHANNEL),
                key[47:32]}, 0, result);
  if (result != HOST_NOT_FOUND)
    error($sformatf("delete of the key naming channel %0d answered %s, expected HOST_NOT_FOUND",
                    OUTSIDE_CHANNEL, result.name()));
  figure = $sformatf("%0d match misses, %0d records", misses, record_sink.beats.size());
endtask

// SESSION STARTS

task automatic run_session_case(string name, longint limit);
  record_sink.set_ready(100);
  event_sink.set_ready(100);
  start_macs();
  wait_traffic_done(limit);
  wait_passes_done();
  wait_pass_bound();
  wait_quiet(3000);
  check_model(era_start, core_cycle + 1);
endtask

// Session events of a channel in stream order: the sessions named and their first sequences, and
// the old sessions that the second beats name with their ends
task automatic expect_sessions(int channel, longint unsigned named[$], longint unsigned first_seq[$],
                               longint unsigned ended[$], longint unsigned end_seq[$]);
  int starts[$];
  int ends[$];
  string seen = "";
  bit same;
  channel_events(channel, EVENT_SESSION, 0, starts);
  channel_events(channel, EVENT_SESSION_END, 0, ends);
  same = starts.size() == named.size() && ends.size() == ended.size();
  foreach (starts[k]) begin
    event_t beat = event_at(starts[k]);
    seen = {seen, $sformatf(" start %0h [%0d]", beat.session, beat.lo)};
    if (k < named.size() && (beat.session != named[k] || beat.lo != first_seq[k])) same = 0;
  end
  foreach (ends[k]) begin
    event_t beat = event_at(ends[k]);
    seen = {seen, $sformatf(" end %0h [%0d]", beat.session, beat.lo)};
    if (k < ended.size() && (beat.session != ended[k] || beat.lo != end_seq[k])) same = 0;
  end
  if (!same) begin
    string wanted = "";
    foreach (named[k]) wanted = {wanted, $sformatf(" start %0h [%0d]", named[k], first_seq[k])};
    foreach (ended[k]) wanted = {wanted, $sformatf(" end %0h [%0d]", ended[k], end_seq[k])};
    error($sformatf("channel %0d session events:%s, expected%s", channel, seen, wanted));
  end
endtask

// Live records of a channel's messages of one session in [lo, hi), each must be exactly one
task automatic expect_applied_once(int channel, longint unsigned session, longint unsigned lo,
                                   longint unsigned hi);
  int wrong = 0;
  string first_wrong;
  for (longint unsigned seq = lo; seq < hi; seq++) begin
    string name = model.message_name(channel, session, seq);
    tb_message message = model.messages.exists(name) ? model.messages[name] : null;
    if (message != null && !message.effect) continue;
    if ((message == null || message.live_records != 1) && wrong++ == 0)
      first_wrong = $sformatf("sequence %0d has %0d live records", seq,
                              message == null ? 0 : message.live_records);
  end
  if (wrong > 0)
    error($sformatf("channel %0d session %0h [%0d, %0d): %0d sequences not applied once, first %s",
                    channel, session, lo, hi, wrong, first_wrong));
endtask

function automatic tb_frame marked(string label, int value);
  for (int port = 0; port < PORTS; port++) begin
    int index = marked_frame(port, label, value);
    if (index >= 0) return port_frames[port][index];
  end
  $display("FAIL %s: no frame marked %s %0d", test_name, label, value);
  $fatal(1, "case");
  return null;
endfunction

// RESTART BELOW AN UNCONFIRMED FIRST START
// B's [1, 2) is cut and undone, and B's [2, 7) starts the session. A's [1, 2) and [2, 7) arrive
// while that start is unconfirmed and lie at or below it, so both are duplicates.

task automatic test_restart_below_first();
  localparam int CHANNEL = 25;
  tb_frame cut;
  tb_frame start;
  tb_frame below;
  longint unsigned next;
  longint unsigned none[$];
  watchdog_limit = 400_000;
  bring_up(case_directory, "restart_below_first");
  cut = marked("first", CHANNEL);
  start = marked("start", CHANNEL);
  below = marked("below", CHANNEL);
  cut.cut_beat = cut.beats() - 1;
  run_session_case("restart_below_first", 200_000);
  if (header_cycle(start) <= cut.beat_cycle[cut.last_beat()] + 16)
    error("B's [2, 7) was decided before the cut of [1, 2) could be reported");
  if (header_cycle(below) >= start.beat_cycle[start.last_beat()])
    error("A's [1, 2) was decided after B's [2, 7) ended");

  expect_sessions(CHANNEL, '{64'h25}, '{64'd2}, none, none);
  expect_sequence(CHANNEL, '{EVENT_SESSION});
  expect_applied_once(CHANNEL, 64'h25, 2, 13);
  if (frame_message(below, 0) != null && frame_message(below, 0).live_records != 0)
    error($sformatf("sequence 1 has %0d live records, expected none",
                    frame_message(below, 0).live_records));
  expect_channel_counter(CHANNEL, STAT_CHAN_SESSIONS, 1, "STAT_CHAN_SESSIONS");
  read_chan_next(CHANNEL, next);
  if (next != 13) error($sformatf("channel %0d CHAN_NEXT %0d, expected 13", CHANNEL, next));
  figure = $sformatf("%0d session events, %0d records", model.event_count(EVENT_SESSION),
                     record_sink.beats.size());
endtask

// LAGGING LINE'S OLDER SESSION AT START-UP
// A starts 0x51 with [1, 51), and B's [7000, 7002) of 0x50 replaces that start before it took
// hold. B's next packet is of 0x51 on the line that started 0x50, so it resumes 0x51 from 51.

task automatic test_lagging_session();
  localparam int CHANNEL = 32;
  tb_frame first_packet;
  tb_frame old;
  longint unsigned next;
  watchdog_limit = 400_000;
  bring_up(case_directory, "lagging_session");
  first_packet = marked("first", CHANNEL);
  old = marked("old", CHANNEL);
  run_session_case("lagging_session", 200_000);
  if (header_cycle(old) <= header_cycle(first_packet) ||
      header_cycle(old) >= first_packet.beat_cycle[first_packet.last_beat()])
    error("B's packet of 0x50 was not decided while A's first packet of 0x51 ran");

  expect_sessions(CHANNEL, '{64'h50, 64'h51}, '{64'd7000, 64'd51}, '{64'h51, 64'h50},
                  '{64'd51, 64'd7002});
  expect_sequence(CHANNEL, '{EVENT_SESSION, EVENT_SESSION});
  expect_applied_once(CHANNEL, 64'h51, 1, 69);
  expect_applied_once(CHANNEL, 64'h50, 7000, 7002);
  expect_channel_counter(CHANNEL, STAT_CHAN_SESSIONS, 2, "STAT_CHAN_SESSIONS");
  read_chan_next(CHANNEL, next);
  if (next != 69) error($sformatf("channel %0d CHAN_NEXT %0d, expected 69", CHANNEL, next));
  figure = $sformatf("%0d session events, %0d records", model.event_count(EVENT_SESSION),
                     record_sink.beats.size());
endtask

// MALFORMED FIRST PACKET WITH A GOOD FCS
// The first packet's first message has length zero. The start is undone without a trace, and the
// channel starts later from [5003, 5006).

task automatic test_malformed_first();
  localparam int CHANNEL = 40;
  localparam int WINDOW = 3000;
  tb_frame first_packet;
  logic [31:0] state;
  longint unsigned next;
  longint unsigned none[$];
  watchdog_limit = 400_000;
  bring_up(case_directory, "malformed_first");
  first_packet = marked("first", CHANNEL);
  record_sink.set_ready(100);
  event_sink.set_ready(100);
  start_macs();

  // Past the window of a hole the packet could have opened, before the next packet
  while (!first_packet.finished) wait_cycles(10);
  wait_cycles(WINDOW + 500);
  if (port_frames[0].size() > 1 && port_frames[0][1].started)
    error("the second packet started before the first one's window ended");
  read_chan_state(CHANNEL, state);
  note($sformatf("channel %0d CHAN_STATE %02h after the malformed first packet", CHANNEL,
                 state[7:0]));
  if (state[4] || state[5])
    error($sformatf("channel %0d CHAN_STATE %02h, expected neither STARTED nor HOLE", CHANNEL,
                    state[7:0]));
  expect_channel_counter(CHANNEL, STAT_CHAN_SESSIONS, 0, "STAT_CHAN_SESSIONS after the packet");
  if (count_channel_events(CHANNEL, -1) != 0)
    error($sformatf("channel %0d sent %0d events for the malformed first packet", CHANNEL,
                    count_channel_events(CHANNEL, -1)));

  wait_traffic_done(200_000);
  wait_passes_done();
  wait_pass_bound();
  wait_quiet(3000);
  check_model(era_start, core_cycle + 1);
  expect_sessions(CHANNEL, '{64'h9999}, '{64'd5003}, none, none);
  expect_sequence(CHANNEL, '{EVENT_SESSION});
  expect_applied_once(CHANNEL, 64'h9999, 5003, 5009);
  expect_channel_counter(CHANNEL, STAT_CHAN_MALFORMED, 1, "STAT_CHAN_MALFORMED");
  expect_channel_counter(CHANNEL, STAT_CHAN_SESSIONS, 1, "STAT_CHAN_SESSIONS");
  read_chan_next(CHANNEL, next);
  if (next != 5009) error($sformatf("channel %0d CHAN_NEXT %0d, expected 5009", CHANNEL, next));
  figure = $sformatf("%0d session events, %0d records", model.event_count(EVENT_SESSION),
                     record_sink.beats.size());
endtask

// FIRST START REPLACED BEFORE IT TOOK HOLD
// B's [10, 12) of 0x52 replaces A's unconfirmed start of 0x51 [900, 950) 46 core cycles after A's
// first beat. 0x51 never took hold, so it is named only as the old session.

task automatic test_replaced_start();
  localparam int CHANNEL = 41;
  tb_frame first_packet;
  tb_frame replacing;
  longint unsigned next;
  watchdog_limit = 400_000;
  bring_up(case_directory, "replaced_start");
  first_packet = marked("first", CHANNEL);
  replacing = marked("replacing", CHANNEL);
  run_session_case("replaced_start", 200_000);
  if (header_cycle(replacing) <= header_cycle(first_packet) ||
      header_cycle(replacing) >= first_packet.beat_cycle[first_packet.last_beat()])
    error("B's packet of 0x52 was not decided while A's first packet of 0x51 ran");

  expect_sessions(CHANNEL, '{64'h52}, '{64'd10}, '{64'h51}, '{64'd950});
  expect_sequence(CHANNEL, '{EVENT_SESSION});
  expect_applied_once(CHANNEL, 64'h51, 900, 950);
  expect_applied_once(CHANNEL, 64'h52, 10, 18);
  expect_channel_counter(CHANNEL, STAT_CHAN_SESSIONS, 1, "STAT_CHAN_SESSIONS");
  read_chan_next(CHANNEL, next);
  if (next != 18) error($sformatf("channel %0d CHAN_NEXT %0d, expected 18", CHANNEL, next));
  figure = $sformatf("%0d session events, %0d records", model.event_count(EVENT_SESSION),
                     record_sink.beats.size());
endtask

// HELD START REPLACED BY A LAGGING LINE'S OLDER SESSION
// A's [1, 4) and [4, 7) start 0x51 and it takes hold. B's [7000, 7002) of 0x50 then changes the
// session, and B's [1, 4) of 0x51 on the line that started 0x50 resumes 0x51 from 7 at its last
// beat. Both lines go on in 0x51 to 25.

task automatic test_held_session_resume();
  localparam int CHANNEL = 31;
  localparam longint SETTLE = 400;  // a decision at a last beat has taken effect
  tb_frame first_packet;
  tb_frame second;
  tb_frame old;
  tb_frame resume;
  tb_frame copy;
  tb_frame live;
  tb_frame steps[$];
  logic [31:0] state;
  longint unsigned sessions;
  longint unsigned next;
  int abandoned[$];
  watchdog_limit = 400_000;
  bring_up(case_directory, "held_session_resume");
  first_packet = marked("first", CHANNEL);
  second = marked("second", CHANNEL);
  old = marked("old", CHANNEL);
  resume = marked("resume", CHANNEL);
  copy = marked("copy", CHANNEL);
  live = marked("live", CHANNEL);
  record_sink.set_ready(100);
  event_sink.set_ready(100);
  start_macs();

  // Start taken hold before B's packet of 0x50
  while (!second.finished) wait_cycles(10);
  wait_cycles(SETTLE);
  read_chan_state(CHANNEL, state);
  channel_counter(CHANNEL, STAT_CHAN_SESSIONS, sessions);
  if (old.started) error("B's packet of 0x50 started before the start of 0x51 was checked");
  if (state[7:0] != 8'h10)
    error($sformatf("channel %0d CHAN_STATE %02h after A's [4, 7), expected 10", CHANNEL,
                    state[7:0]));
  if (sessions != 1)
    error($sformatf("channel %0d STAT_CHAN_SESSIONS is %0d after A's [4, 7), expected 1",
                    CHANNEL, sessions));

  wait_traffic_done(200_000);
  wait_passes_done();
  wait_pass_bound();
  wait_quiet(3000);
  check_model(era_start, core_cycle + 1);

  // Each step decided before the next one starts
  steps = '{second, old, resume, copy, live};
  for (int k = 1; k < steps.size(); k++)
  if (steps[k].beat_cycle[0] <= steps[k-1].beat_cycle[steps[k-1].last_beat()] + SETTLE)
    error($sformatf("frame [%0d, %0d) of %0h started %0d cycles after the end of the one before",
                    steps[k].seq, steps[k].seq + steps[k].count, steps[k].session,
                    steps[k].beat_cycle[0] - steps[k-1].beat_cycle[steps[k-1].last_beat()]));

  expect_sessions(CHANNEL, '{64'h51, 64'h50, 64'h51}, '{64'd1, 64'd7000, 64'd7},
                  '{64'h51, 64'h50}, '{64'd7, 64'd7002});
  expect_sequence(CHANNEL, '{EVENT_SESSION, EVENT_SESSION, EVENT_SESSION});
  channel_events(CHANNEL, EVENT_ABANDONED, 0, abandoned);
  foreach (abandoned[k])
  if (cause_of(event_at(abandoned[k])) == CAUSE_OLD_SESSION)
    error($sformatf("channel %0d abandoned [%0d, %0d) of %0h as an old session", CHANNEL,
                    event_at(abandoned[k]).lo, event_at(abandoned[k]).hi,
                    event_at(abandoned[k]).session));
  expect_applied_once(CHANNEL, 64'h51, 1, 25);
  expect_applied_once(CHANNEL, 64'h50, 7000, 7002);

  // A's copies of 1 to 6 applied before B's packet of 0x50
  for (int k = 0; k < 6; k++) begin
    tb_message message = frame_message(k < 3 ? first_packet : second, k % 3);
    if (message == null || message.live_record < 0) continue;
    if (model.records[message.live_record].valid_cycle >= old.beat_cycle[0])
      error($sformatf("sequence %0d of 0x51 was applied after B's packet of 0x50 began",
                      message.seq));
  end
  expect_channel_counter(CHANNEL, STAT_CHAN_SESSIONS, 3, "STAT_CHAN_SESSIONS");
  read_chan_next(CHANNEL, next);
  if (next != 25) error($sformatf("channel %0d CHAN_NEXT %0d, expected 25", CHANNEL, next));
  figure = $sformatf("%0d session events, %0d records", model.event_count(EVENT_SESSION),
                     record_sink.beats.size());
endtask

// TEST SELECTION

function automatic bit rules_test_exists(string name);
  return name inside {"top_replay_merge_owner", "top_provisional_filled",
                      "top_reserve_fill_count", "top_table_unknown_op",
                      "top_heartbeat_fcs", "top_reset_cut_header", "top_reduced_book_read",
                      "top_reduced_match_insert", "top_restart_below_first",
                      "top_lagging_session", "top_malformed_first", "top_replaced_start",
                      "top_held_session_resume"};
endfunction

task automatic run_rules_test(string name);
  case (name)
    "top_replay_merge_owner": test_replay_merge_owner();
    "top_provisional_filled": test_provisional_filled();
    "top_reserve_fill_count": test_reserve_fill_count();
    "top_table_unknown_op": test_table_unknown_op();
    "top_heartbeat_fcs": test_heartbeat_fcs();
    "top_reset_cut_header": test_reset_cut_header();
    "top_reduced_book_read": test_reduced_book_read();
    "top_reduced_match_insert": test_reduced_match_insert();
    "top_restart_below_first": test_restart_below_first();
    "top_lagging_session": test_lagging_session();
    "top_malformed_first": test_malformed_first();
    "top_replaced_start": test_replaced_start();
    "top_held_session_resume": test_held_session_resume();
    default: begin
      $display("FAIL %s: unknown test", name);
      $fatal(1, "unknown test");
    end
  endcase
endtask
