// PROTOCOL-MODEL COUNTEREXAMPLES

// REUSE EXTENDS THE OPEN RECORD
// The cut packet delivers nothing, so its hole flips the epoch and opens a record. Five
// heartbeats then open one-message holes before any message is applied, and each reuses the
// epoch. Every one of them must extend the record, because a record apiece would run out of the
// four records a channel has.

task automatic test_ce_reuse_extends_record();
  localparam int EXTENSIONS = 5;
  int cut;
  int found[$];
  int kinds[$];
  tb_frame frame;
  watchdog_limit = 400_000;
  bring_up(case_directory, "ce_reuse_extends_record");
  cut = marked_frame(0, "abort", 0);
  frame = port_frames[0][cut];

  // Beat 8 holds bytes 64 to 71, inside the first message, which starts at byte 62
  frame.cut_beat = 8;

  // The first answer waits until every heartbeat hole has been declared, so fresh stays set
  answer_delay[0] = 15_000;
  start_recovery_traffic();
  finish_recovery(300_000);
  note($sformatf("packet [%0d, %0d) cut at cycle %0d", frame.seq, frame.seq + frame.count,
                 frame.beat_cycle[frame.last_beat()]));

  kinds = '{EVENT_SESSION, EVENT_DECLARED, EVENT_REQUEST};
  repeat (EXTENSIONS) begin
    kinds.push_back(EVENT_DECLARED);
    kinds.push_back(EVENT_REQUEST);
  end
  kinds.push_back(EVENT_RECOVERED);
  expect_sequence(0, kinds);
  channel_events(0, -1, 0, found);
  if (found.size() == kinds.size()) begin
    event_t first = event_at(found[1]);
    event_t closing = event_at(found[kinds.size()-1]);
    if (outcome_of(first) != int'(OUTCOME_FLIP) || first.lo != frame.seq ||
        first.hi != frame.seq + frame.count)
      error({"cut packet not declared whole with a flip: ", event_line(found[1])});
    for (int k = 0; k < EXTENSIONS; k++) begin
      event_t declared = event_at(found[3+2*k]);
      event_t request = event_at(found[4+2*k]);
      if (outcome_of(declared) != int'(OUTCOME_REUSE) || declared.lo != first.hi + k ||
          declared.hi != declared.lo + 1)
        error({"heartbeat hole did not reuse the epoch: ", event_line(found[3+2*k])});
      if (request.lo != declared.lo || request.hi != declared.hi || request.epoch != first.epoch)
        error({"extension not requested alone in the record's epoch: ", event_line(found[4+2*k])});
    end
    if (closing.lo != first.lo || closing.hi != first.hi + EXTENSIONS || closing.epoch != first.epoch)
      error({"extended record not recovered whole: ", event_line(found[kinds.size()-1])});
  end
  expect_counter(0, STAT_CHAN_GAPS, 1 + EXTENSIONS, "STAT_CHAN_GAPS");
  expect_counter(0, STAT_CHAN_REPLAY_DROP, 0, "STAT_CHAN_REPLAY_DROP");
  if (model.open_ranges() != 0) error($sformatf("%0d ranges never closed", model.open_ranges()));
  figure = $sformatf("one record over %0d reused ranges", EXTENSIONS);
endtask

// REPLAY AGAINST A SECOND GAP
// Each channel's first request is answered only once the packet before its held one has
// arrived. The held packet, which opens the second gap, is released a set number of cycles after
// the replay's first beat, a different number on each channel, so that the second token reaches
// the book around the time the replayed messages do.

int race_offsets[4] = '{20, 35, 50, 70};

task automatic race_replays();
  for (int channel = 0; channel < 4; channel++) begin
    int held = marked_frame(channel, "held", channel);
    int packet = -1;
    longint deadline = core_cycle + 300_000;
    while (!port_frames[channel][held-1].finished && core_cycle < deadline) wait_cycles(20);

    // Release the first answer of the channel
    while (core_cycle < deadline) begin
      foreach (answers_pending[i]) if (answers_pending[i].channel == channel) packet = i;
      if (packet >= 0) break;
      wait_cycles(20);
    end
    if (packet < 0) begin
      error($sformatf("channel %0d: no request to answer before its held packet", channel));
      port_frames[channel][held].hold = 0;
      continue;
    end
    packet = replay.packets.size();
    foreach (answers_pending[i]) if (answers_pending[i].channel == channel) answers_pending[i].due = 0;
    answer_delay[channel] = 3000;
    while (core_cycle < deadline) begin
      while (packet < replay.packets.size() && replay.packets[packet].channel != channel) packet++;
      if (packet < replay.packets.size()) break;
      @(posedge clk);
    end
    if (packet >= replay.packets.size()) begin
      error($sformatf("channel %0d: its answer was never sent", channel));
      port_frames[channel][held].hold = 0;
      continue;
    end
    while (replay.packets[packet].first_cycle < 0 && core_cycle < deadline) @(posedge clk);
    while (core_cycle < replay.packets[packet].first_cycle + race_offsets[channel]) @(posedge clk);
    port_frames[channel][held].hold = 0;
    note($sformatf("channel %0d: held packet released %0d cycles after the replay's first beat",
                   channel, race_offsets[channel]));
  end
endtask

// Index of the channel's first declaration with the given outcome, or -1
function automatic int declared_with(int channel, int outcome);
  int declared[$];
  channel_events(channel, EVENT_DECLARED, 0, declared);
  foreach (declared[k]) if (outcome_of(event_at(declared[k])) == outcome) return declared[k];
  return -1;
endfunction

// Outcome of the first record: recovered before the given event, or abandoned with a cause
function automatic bit recovered_before(int channel, int index);
  int recovered[$];
  channel_events(channel, EVENT_RECOVERED, 0, recovered);
  return recovered.size() > 0 && recovered[0] < index;
endfunction

// A second gap during the first pass merges. The first record is recovered when the replay has
// reached hfh_split whole, and replayed messages that reach the book after the merge token are
// dropped by the epoch check.
task automatic test_ce_recovered_then_merge();
  int raced = 0;
  longint unsigned stale_total = 0;
  watchdog_limit = 600_000;
  bring_up(case_directory, "ce_recovered_then_merge");
  for (int channel = 0; channel < 4; channel++) answer_delay[channel] = 1_000_000;
  fork
    race_replays();
  join_none
  start_recovery_traffic(100, 100);
  finish_recovery(400_000);

  for (int channel = 0; channel < 4; channel++) begin
    int merge = declared_with(channel, int'(OUTCOME_MERGE));
    longint unsigned stale;
    channel_counter(channel, STAT_CHAN_REPLAY_STALE, stale);
    stale_total += stale;
    if (declared_with(channel, int'(OUTCOME_FLIP)) < 0 || merge < 0) begin
      error($sformatf("channel %0d: the second gap did not merge into the first one's pass",
                      channel));
      continue;
    end
    if (recovered_before(channel, merge)) raced++;
    if (count_channel_events(channel, EVENT_RECOVERED) + count_channel_events(channel,
                                                                              EVENT_ABANDONED) != 2)
      error($sformatf("channel %0d: %0d recovered and %0d abandoned, expected two closures",
                      channel, count_channel_events(channel, EVENT_RECOVERED),
                      count_channel_events(channel, EVENT_ABANDONED)));
  end
  if (raced == 0) error("no first record was recovered before its merge, so the race was not produced");
  if (model.open_ranges() != 0) error($sformatf("%0d ranges never closed", model.open_ranges()));
  figure = $sformatf("%0d of 4 records recovered before the merge, %0d replayed messages dropped",
                     raced, stale_total);
endtask

// The second gap comes after the first pass and flips the epoch while the first replay is on its
// way. The held packet then quotes the bid of instrument 12 live, and a third gap merges into the
// second pass, whose follow-up flip takes the epoch back to its value at the first replay. The
// replayed quote of 12 must never replace the live bid.
task automatic test_ce_replay_two_flips();
  longint unsigned stale_total = 0;
  watchdog_limit = 900_000;
  bring_up(case_directory, "ce_replay_two_flips");
  for (int channel = 0; channel < 4; channel++) answer_delay[channel] = 1_000_000;
  fork
    race_replays();
  join_none
  start_recovery_traffic(100, 100);
  finish_recovery(700_000);

  for (int channel = 0; channel < 4; channel++) begin
    int flips[$];
    int merge = declared_with(channel, int'(OUTCOME_MERGE));
    longint unsigned stale;
    book_read_rsp_t entry;
    int held = marked_frame(channel, "held", channel);
    tb_message live = message_for(channel, 12, port_frames[channel][held].seq,
                                  port_frames[channel][held].seq + 1);
    channel_counter(channel, STAT_CHAN_REPLAY_STALE, stale);
    stale_total += stale;
    channel_events(channel, EVENT_DECLARED, 0, flips);
    if (flips.size() != 3 || outcome_of(event_at(flips[0])) != int'(OUTCOME_FLIP) ||
        outcome_of(event_at(flips[1])) != int'(OUTCOME_FLIP) || merge != flips[2])
      error($sformatf("channel %0d: expected a flip, a flip and a merge over its three gaps",
                      channel));
    else if (event_at(flips[0]).epoch == event_at(flips[1]).epoch)
      error({"second flip left the epoch unchanged: ", event_line(flips[1])});

    // The live bid stays in the entry and is stale after the follow-up flip. The sweep of that
    // flip sets the replayed bit, so only the price tells the live write from the replayed one.
    book_read(12, channel, entry);
    if (live == null) error($sformatf("channel %0d: live quote of 12 not in the ledger", channel));
    else if (entry.entry.bid.price != price_t'(live.bid_price) || entry.live_bid)
      error($sformatf("channel %0d: bid of 12 holds %0d live %0d, expected the stale live %0d",
                      channel, entry.entry.bid.price, entry.live_bid, live.bid_price));
  end
  if (model.open_ranges() != 0) error($sformatf("%0d ranges never closed", model.open_ranges()));
  figure = $sformatf("%0d replayed messages dropped by the epoch check", stale_total);
endtask

// TEST SELECTION

function automatic bit ce_test_exists(string name);
  return name inside {"top_ce_reuse_extends_record", "top_ce_recovered_then_merge",
                      "top_ce_replay_two_flips"};
endfunction

task automatic run_ce_test(string name);
  case (name)
    "top_ce_reuse_extends_record": test_ce_reuse_extends_record();
    "top_ce_recovered_then_merge": test_ce_recovered_then_merge();
    default: test_ce_replay_two_flips();
  endcase
endtask
