// SESSION STARTS, SKEW, OFFSETS, RUN-TIME SETTINGS AND LATENCY UNDER RELEASE AND REPLAY

// Ingress drops over a run: overflows, buffer-full drops, MAC stalls in mid-frame, gaps and
// sequences never delivered
task automatic count_ingress_drops(int channels, output longint drops, output string text);
  longint unsigned overflow = 0;
  longint unsigned buffer_full = 0;
  for (int port = 0; port < PORTS; port++) begin
    longint unsigned value;
    port_counter(port, STAT_PORT_OVERFLOW, value);
    overflow += value;
  end
  for (int channel = 0; channel < channels; channel++) begin
    longint unsigned value;
    channel_counter(channel, STAT_CHAN_BUFFER_FULL, value);
    buffer_full += value;
  end
  drops = longint'(overflow + buffer_full) + mac_stalls() + model.events_declared +
      model.sequences_missing;
  text = $sformatf("%0d overflows, %0d buffer-full, %0d stalled cycles, %0d gaps, %0d missing",
                   overflow, buffer_full, mac_stalls(), model.events_declared,
                   model.sequences_missing);

  $display("%s: %s", test_name, text);

  // The first aborts and gaps tell where the drops began
  if (drops != 0) begin
    int shown = 0;
    foreach (event_sink.beats[i]) begin
      event_t beat = event_at(i);
      if (!(beat.kind inside {EVENT_LATE_ABORT, EVENT_DECLARED}) || shown == 8) continue;
      $display("%s: %s", test_name, event_line(i));
      shown++;
    end
  end
endtask

function automatic int percentile(int samples[$], int percent);
  int sorted[$] = samples;
  if (samples.size() == 0) return -1;
  sorted.sort();
  return sorted[(sorted.size() - 1) * percent / 100];
endfunction

// SESSION STARTS

// Every channel of the full build starts its first session on both lines at once
task automatic test_session_start_all();
  int latency[$];
  int first_latency[$];
  longint drops;
  string text;
  watchdog_limit = 3_000_000;
  bring_up(load_directory, "load_start_all");
  start_macs();
  count_mac_stalls(1);
  wait_traffic_done(2_000_000, 6000);
  wait_passes_done();
  wait_quiet(3000);
  check_model(era_start, core_cycle + 1);
  expect_events(EVENT_SESSION, 64, "session");
  count_ingress_drops(64, drops, text);
  if (drops != 0) error($sformatf("ingress drops: %s", text));
  model.start_latencies(latency, first_latency);
  print_distribution("first packets, all messages", latency);
  print_distribution("first packets, first message", first_latency);
  if (latency.size() == 0) error("no message of a first packet was measured");
  figure = $sformatf(
      "%0d ingress drops (target 0), first packets' messages min %0d median %0d max %0d cycles",
      drops, percentile(latency, 0), percentile(latency, 50), largest(latency));
endtask

// FIRST PACKET ABORTED
// Each channel's first packet is cut by an FCS error, on A for channels 0 and 1 and on B for
// channels 2 and 3. The other line's packet [10, 40) overlaps it and arrives after it ended, and a
// second session follows. Cut before its first message ends, the packet changes nothing. Cut in
// its last beat, it delivers [1, k) when first sessions start cut-through, and the session then
// stays, starting at 1, with [k, 25) reported by a late abort and filled by the other line.

task automatic test_first_abort(bit after);
  localparam int CHANNELS = 4;
  localparam longint unsigned OVERLAP_LO = 10;
  localparam longint unsigned FIRST_END = 25;
  localparam longint unsigned SESSION_END = 61;
  localparam longint unsigned SECOND_END = 31;
  tb_frame cut_frame[CHANNELS];
  longint unsigned cut_k[CHANNELS];
  bit delivers = after && model.first_start_cut_through;
  int fcs_expected[PORTS] = '{0, 0, 0, 0};
  watchdog_limit = 600_000;
  bring_up(case_directory, "first_abort");
  for (int channel = 0; channel < CHANNELS; channel++) begin
    tb_frame frame = null;
    int first_word;
    for (int port = 0; port < PORTS; port++) begin
      int index = marked_frame(port, "first", channel);
      if (index >= 0) frame = port_frames[port][index];
    end
    first_word = (frame.message_offset[0] + frame.message_bytes[0] - 1) / 8;
    if (after) begin
      frame.cut_beat = frame.beats() - 1;
    end else begin
      layout_t layout = model.layouts[0];
      frame.cut_beat = (frame.payload_offset + layout.count_offset + layout.count_bytes - 1) / 8 + 1;
      if (frame.cut_beat >= first_word) error("the early cut does not precede the first message");
    end
    cut_k[channel] = frame.seq + longint'(frame.count);
    foreach (frame.message_offset[k]) begin
      if ((frame.message_offset[k] + frame.message_bytes[k] - 1) / 8 >= frame.cut_beat &&
          cut_k[channel] == frame.seq + longint'(frame.count))
        cut_k[channel] = frame.seq + longint'(k);
    end
    if (after && cut_k[channel] <= OVERLAP_LO)
      error("the late cut leaves nothing of the first packet beyond the overlap");
    cut_frame[channel] = frame;
    fcs_expected[frame.port]++;
    note($sformatf("channel %0d: first packet on port %0d cut at beat %0d of %0d, k = %0d", channel,
                   frame.port, frame.cut_beat, frame.beats(), cut_k[channel]));
  end
  record_sink.set_ready(85);
  event_sink.set_ready(85);
  start_macs();
  wait_traffic_done(300_000);
  record_sink.set_ready(100);
  event_sink.set_ready(100);
  wait_passes_done();
  wait_quiet(3000);
  check_model(era_start, core_cycle + 1);
  expect_events(EVENT_DECLARED, 0, "declared");
  expect_events(EVENT_LATE_ABORT, delivers ? CHANNELS : 0, "late abort");

  for (int channel = 0; channel < CHANNELS; channel++) begin
    tb_frame frame = cut_frame[channel];
    int from_cut = 0;
    int sessions[$];
    int aborts[$];
    longint unsigned next;
    logic [31:0] state;
    if (delivers)
      expect_sequence(channel, '{EVENT_SESSION, EVENT_LATE_ABORT, EVENT_SESSION});
    else expect_sequence(channel, '{EVENT_SESSION, EVENT_SESSION});

    // The first session starts at the first packet that took effect
    channel_events(channel, EVENT_SESSION, 0, sessions);
    if (sessions.size() > 0 && event_at(sessions[0]).lo != (delivers ? frame.seq : OVERLAP_LO))
      error($sformatf("channel %0d: first session starts at %0d, expected %0d", channel,
                      event_at(sessions[0]).lo, delivers ? frame.seq : OVERLAP_LO));
    channel_events(channel, EVENT_LATE_ABORT, 0, aborts);
    if (aborts.size() > 0 &&
        (event_at(aborts[0]).lo != cut_k[channel] || event_at(aborts[0]).hi != FIRST_END))
      error($sformatf("channel %0d: late abort [%0d, %0d), expected [%0d, %0d)", channel,
                      event_at(aborts[0]).lo, event_at(aborts[0]).hi, cut_k[channel], FIRST_END));

    // The second session ends the first at its highest end
    channel_events(channel, EVENT_SESSION_END, 0, sessions);
    if (sessions.size() != 1 || event_at(sessions[0]).lo != SESSION_END)
      error($sformatf("channel %0d: %0d session ends, the first at %0d, expected one at %0d",
                      channel, sessions.size(), sessions.size() > 0 ? event_at(sessions[0]).lo : 0,
                      SESSION_END));

    // Records taken from the cut packet carry its stamp
    foreach (record_sink.beats[i]) begin
      record_t record = record_t'(record_sink.beats[i].data);
      if (record.reason != REASON_UPDATE || int'(record.channel) != channel) continue;
      if (record.stamp >= ptp_at(frame.beat_cycle[0]) &&
          record.stamp <= ptp_at(frame.beat_cycle[0] + STAMP_LAST_CYCLE))
        from_cut++;
    end
    if (!delivers && from_cut != 0)
      error($sformatf("channel %0d: %0d records from the aborted first packet", channel, from_cut));
    if (delivers && from_cut == 0)
      error($sformatf("channel %0d: no record from the delivered part of the first packet",
                      channel));

    expect_channel_counter(channel, STAT_CHAN_SESSIONS, 2, "STAT_CHAN_SESSIONS");
    expect_channel_counter(channel, STAT_CHAN_ABORTS, delivers ? 1 : 0, "STAT_CHAN_ABORTS");
    read_chan_next(channel, next);
    if (next != SECOND_END)
      error($sformatf("channel %0d: CHAN_NEXT %0d, expected %0d", channel, next, SECOND_END));
  end
  for (int port = 0; port < PORTS; port++)
  expect_port_counter(port, STAT_PORT_FCS, fcs_expected[port], "STAT_PORT_FCS");
  figure = $sformatf("%s first start, %0d late aborts, %0d records",
                     model.first_start_cut_through ? "cut-through" : "provisional",
                     model.event_count(EVENT_LATE_ABORT), record_sink.beats.size());
endtask

// SKEWED LINES PACKETIZED DIFFERENTLY
// A packet whose header reaches arbitration after the other line's packet claimed part of its
// range is decided later and waits for that packet. Its first kept message shows the wait.

function automatic int header_beat(tb_frame frame);
  layout_t layout = model.layouts[model.channels[frame.channel].template_id];
  return (frame.payload_offset + layout.count_offset + layout.count_bytes - 1) / 8;
endfunction

task automatic later_decided_waits(output int waits[$], output int lagging[$]);
  waits.delete();
  lagging.delete();
  for (int channel = 0; channel < MAX_CASE_CHANNELS; channel++) begin
    tb_frame frames[$];
    longint unsigned claimed = 0;
    if (!model.channels[channel].used) continue;
    for (int port = 0; port < PORTS; port++)
    foreach (port_frames[port][index]) begin
      tb_frame frame = port_frames[port][index];
      if (frame.channel == channel && frame.finished && frame.count > 0 && frame.cut_beat < 0)
        frames.push_back(frame);
    end
    // Decision order is header order
    for (int f = 1; f < frames.size(); f++) begin
      tb_frame frame = frames[f];
      longint at = frame.beat_cycle[header_beat(frame)];
      int place = f;
      while (place > 0 && frames[place-1].beat_cycle[header_beat(frames[place-1])] > at) begin
        frames[place] = frames[place-1];
        place--;
      end
      frames[place] = frame;
    end
    foreach (frames[f]) begin
      tb_frame frame = frames[f];
      longint unsigned first = frame.seq;
      longint unsigned last = frame.seq + longint'(frame.count);
      if (claimed > first && claimed < last) begin
        int k = int'(claimed - first);
        tb_message message = model.messages[model.message_name(channel, frame.session, claimed)];
        int beat = (frame.message_offset[k] + frame.message_bytes[k] - 1) / 8;
        int record = message.live_record;
        if (record >= 0) begin
          int wait_cycles = int'(model.records[record].valid_cycle - frame.beat_cycle[beat] + 1);
          waits.push_back(wait_cycles);
          if (frame.line == 0) lagging.push_back(wait_cycles);
        end
      end
      if (last > claimed) claimed = last;
    end
  end
endtask

task automatic test_skew_packetized();
  int latency[$];
  int first_latency[$];
  int waits[$];
  int a_waits[$];
  longint unsigned trimmed = 0;
  watchdog_limit = 700_000;
  bring_up(case_directory, "skew_packetized");
  record_sink.set_ready(90);
  event_sink.set_ready(90);
  start_macs();
  wait_traffic_done(400_000);
  record_sink.set_ready(100);
  event_sink.set_ready(100);
  wait_passes_done();
  wait_quiet(3000);
  check_model(era_start, core_cycle + 1);
  expect_events(EVENT_DECLARED, 0, "declared");
  for (int channel = 0; channel < 8; channel++) begin
    longint unsigned value;
    channel_counter(channel, STAT_CHAN_TRIMMED, value);
    trimmed += value;
  end
  if (trimmed == 0) error("no packet was trimmed, so the lines never overlapped");
  later_decided_waits(waits, a_waits);
  model.latencies(latency, first_latency);
  print_distribution("all messages", latency);
  print_distribution("first kept message of a later-decided packet", waits);
  print_distribution("later-decided packets on A (B leads)", a_waits);
  if (waits.size() == 0) error("no later-decided packet was measured");
  figure = $sformatf("%0d packets trimmed, wait of %0d later-decided packets median %0d max %0d",
                     trimmed, waits.size(), percentile(waits, 50), largest(waits));
endtask

// THROUGHPUT WITH MESSAGES AT PAYLOAD OFFSETS 4 AND 12

task automatic test_throughput_offsets();
  longint drops;
  string text;
  int messages;
  int minimum;
  watchdog_limit = 4_000_000;
  bring_up(load_directory, "load_offsets");
  messages = model_messages();
  if ($value$plusargs("messages=%d", minimum) && messages < minimum)
    error($sformatf("the feed carries %0d messages, fewer than the %0d asked for", messages,
                    minimum));
  start_macs();
  count_mac_stalls(1);
  wait_traffic_done(3_000_000, 6000);
  wait_passes_done();
  wait_quiet(3000);
  check_model(era_start, core_cycle + 1);
  count_ingress_drops(16, drops, text);
  if (drops != 0) error($sformatf("ingress drops: %s", text));
  figure = $sformatf("%0d ingress drops over %0d messages (target 0)", drops, messages);
endtask

// SETTINGS CHANGED WHILE THE CHANNEL RUNS
// Each changed channel is written in the quiet stretch between two phases of its traffic, at
// least QUIET cycles after its last packet and before its next, while channels 5 to 12 keep every
// port loaded. Channel 0 changes its arbitration mode, 1 its template and key kind, 2 its wait
// window, and 3 and 4 replay and the output mode.

localparam int CHANGED_CHANNELS = 5;
localparam longint CHANGE_QUIET = 2000;

// Last frame of a channel that starts before a pcap time
function automatic bit channel_done_before(int channel, longint time_ns);
  for (int port = 0; port < PORTS; port++)
  foreach (port_frames[port][index]) begin
    tb_frame frame = port_frames[port][index];
    if (frame.channel == channel && frame.time_ns < time_ns && !frame.finished) return 0;
  end
  return 1;
endfunction

function automatic longint last_frame_end(int channel, longint time_ns);
  longint last = -1;
  for (int port = 0; port < PORTS; port++)
  foreach (port_frames[port][index]) begin
    tb_frame frame = port_frames[port][index];
    if (frame.channel == channel && frame.time_ns < time_ns && frame.finished &&
        frame.beat_cycle[frame.beats_sent-1] > last)
      last = frame.beat_cycle[frame.beats_sent-1];
  end
  return last;
endfunction

function automatic longint first_frame_start(int channel, longint time_ns);
  longint first = -1;
  for (int port = 0; port < PORTS; port++)
  foreach (port_frames[port][index]) begin
    tb_frame frame = port_frames[port][index];
    if (frame.channel == channel && frame.time_ns >= time_ns && frame.started &&
        (first < 0 || frame.beat_cycle[0] < first))
      first = frame.beat_cycle[0];
  end
  return first;
endfunction

longint change_cycle[CHANGED_CHANNELS][2];

task automatic change_settings(int channel, int phase);
  channel_info_t info = model.phase_info[channel][phase];
  channel_info_t previous = phase == 0 ? model.channels[channel] : model.phase_info[channel][phase-1];
  logic [31:0] readback;
  longint from_ns = model.phase_ns[channel][phase];
  while (!channel_done_before(channel, from_ns)) wait_cycles(20);
  while (core_cycle < last_frame_end(channel, from_ns) + CHANGE_QUIET) wait_cycles(1);
  if (info.window != previous.window || info.cap != previous.cap)
    reg_write(channel_register(channel, CHAN_WINDOW), {16'(info.cap), 16'(info.window)});
  reg_write(channel_register(channel, CHAN_CFG), channel_config_word(info));
  change_cycle[channel][phase] = core_cycle;
  model.phase_cycle[channel][phase] = core_cycle;
  if (info.mode != previous.mode) model.set_mode(channel, core_cycle, 1, info.mode);
  reg_read(channel_register(channel, CHAN_CFG), readback);
  if (readback != channel_config_word(info))
    error($sformatf("channel %0d CHAN_CFG reads %08h after writing %08h", channel, readback,
                    channel_config_word(info)));
  note($sformatf("channel %0d: settings of phase %0d written", channel, phase + 1));
endtask

// Live messages a phase carries that reach the book, and the update records sent for them
task automatic phase_records(int channel, int phase, output int effects, output int updates);
  longint unsigned lo = 0;
  longint unsigned hi = 0;
  longint from_ns = phase == 0 ? 0 : model.phase_ns[channel][phase-1];
  longint to_ns = phase < model.phase_ns[channel].size() ? model.phase_ns[channel][phase] :
      64'h7FFF_FFFF_FFFF_FFFF;
  bit seen = 0;
  effects = 0;
  updates = 0;
  for (int port = 0; port < PORTS; port++)
  foreach (port_frames[port][index]) begin
    tb_frame frame = port_frames[port][index];
    if (frame.channel != channel || frame.count == 0) continue;
    if (frame.time_ns < from_ns || frame.time_ns >= to_ns) continue;
    if (!seen || frame.seq < lo) lo = frame.seq;
    if (!seen || frame.seq + longint'(frame.count) > hi) hi = frame.seq + longint'(frame.count);
    seen = 1;
  end
  if (!seen) return;
  foreach (model.message_list[m]) begin
    tb_message message = model.message_list[m];
    if (message.channel == channel && message.seq >= lo && message.seq < hi && message.effect &&
        message.offered && !model.in_declared(channel, message.session_index, message.seq))
      effects++;
  end
  foreach (record_sink.beats[i]) begin
    record_t record = record_t'(record_sink.beats[i].data);
    if (record.reason == REASON_UPDATE && int'(record.channel) == channel && record.seq >= lo &&
        record.seq < hi)
      updates++;
  end
endtask

task automatic test_cfg_change();
  int declared[$];
  int kinds[$];
  watchdog_limit = 900_000;
  bring_up(case_directory, "cfg_change");
  answer_policy.delete();
  answer_delay.delete();
  answers_pending.delete();
  // Records are counted exactly, so only the event sink holds off
  start_recovery_traffic(100, 85);
  for (int phase = 0; phase < 2; phase++) begin
    for (int channel = 0; channel < CHANGED_CHANNELS; channel++) change_settings(channel, phase);
  end
  finish_recovery(500_000);

  // Each write fell in a quiet stretch of its channel
  for (int channel = 0; channel < CHANGED_CHANNELS; channel++) begin
    for (int phase = 0; phase < 2; phase++) begin
      longint next_start = first_frame_start(channel, model.phase_ns[channel][phase]);
      if (next_start >= 0 && next_start < change_cycle[channel][phase] + CHANGE_QUIET)
        error($sformatf("channel %0d: a packet started %0d cycles after the write of phase %0d",
                        channel, next_start - change_cycle[channel][phase], phase + 1));
    end
  end

  // Channel 0 loses a packet on the only admitted line in each of the later phases
  channel_events(0, EVENT_DECLARED, 0, declared);
  if (declared.size() != 2)
    error($sformatf("channel 0 declared %0d gaps, expected 2", declared.size()));
  foreach (declared[d]) begin
    if (event_sink.beats[declared[d]].valid_cycle < change_cycle[0][d])
      error($sformatf("channel 0: gap %0d declared before the mode that causes it", d + 1));
  end

  // Channel 2's B lags A by about 900 cycles, so only the 300-cycle window declares
  channel_events(2, EVENT_DECLARED, 0, declared);
  if (declared.size() != 1) begin
    error($sformatf("channel 2 declared %0d gaps, expected 1", declared.size()));
  end else if (event_sink.beats[declared[0]].valid_cycle < change_cycle[2][0] ||
               event_sink.beats[declared[0]].valid_cycle > change_cycle[2][1]) begin
    error("channel 2: the gap was not declared under the short window");
  end

  // Channel 3 turns replay on and channel 4 off before losing a packet on both lines
  expect_sequence(3, '{EVENT_SESSION, EVENT_DECLARED, EVENT_REQUEST, EVENT_RECOVERED});
  expect_sequence(4, '{EVENT_SESSION, EVENT_DECLARED, EVENT_ABANDONED});
  channel_events(4, EVENT_ABANDONED, 0, kinds);
  if (kinds.size() == 1 && cause_of(event_at(kinds[0])) != CAUSE_REPLAY_OFF)
    error($sformatf("channel 4: abandoned with cause %0d, expected replay off",
                    cause_of(event_at(kinds[0]))));

  // Every change sends a record per message, consolidated changes fewer
  for (int channel = 3; channel < CHANGED_CHANNELS; channel++) begin
    for (int phase = 0; phase < 3; phase++) begin
      int effects, updates;
      bit every = phase == 0 ? model.channels[channel].every :
          model.phase_info[channel][phase-1].every;
      phase_records(channel, phase, effects, updates);
      if (every ? updates != effects : updates >= effects || effects == 0)
        error($sformatf("channel %0d phase %0d: %0d update records for %0d messages in %s mode",
                        channel, phase + 1, updates, effects,
                        every ? "every-change" : "consolidated"));
    end
  end
  figure = $sformatf("%0d settings changes, %0d records, %0d events", 2 * CHANGED_CHANNELS,
                     record_sink.beats.size(), event_sink.beats.size());
endtask

// LATENCY DURING BUFFER RELEASES AND REPLAY

task automatic latency_report(output int latency[$], output int first_latency[$]);
  model.latencies(latency, first_latency);
  print_distribution("all messages", latency);
  print_distribution("first of a packet", first_latency);
  print_distribution("packets decided while an earlier sequence was owed", model.waited_latency);
  if (latency.size() == 0) error("no latency sample");
  else if (largest(latency) > 40)
    error($sformatf("latency %0d cycles exceeds 40", largest(latency)));

  print_stage_trace(model.measured, model.measured_latency, 10);
endtask

task automatic test_latency_release();
  int latency[$];
  int first_latency[$];
  longint drops;
  string text;
  watchdog_limit = 2_000_000;
  trace_clear();
  trace_on = 1;
  bring_up(load_directory, "load_release");
  start_macs();
  wait_traffic_done(1_500_000, 2000);
  wait_passes_done();
  wait_quiet(3000);
  check_model(era_start, core_cycle + 1);
  count_ingress_drops(16, drops, text);
  if (drops != 0) error($sformatf("ingress drops: %s", text));
  latency_report(latency, first_latency);
  figure = $sformatf("max %0d cycles over %0d messages, %0d for first messages (target 40)",
                     largest(latency), latency.size(), largest(first_latency));
endtask

task automatic test_latency_replay();
  int latency[$];
  int first_latency[$];
  int replayed;
  longint drops;
  string text;
  watchdog_limit = 2_000_000;
  trace_clear();
  trace_on = 1;
  bring_up(load_directory, "load_replay");
  answer_policy.delete();
  answer_delay.delete();
  answers_pending.delete();
  start_recovery_traffic(100, 100);
  finish_recovery(1_500_000);
  count_ingress_drops(16, drops, text);

  // The four lost packets are the only gaps
  if (drops != 4) error($sformatf("ingress drops: %s, where the four lost packets make 4 gaps", text));
  expect_events(EVENT_DECLARED, 4, "declared");
  expect_events(EVENT_RECOVERED, 4, "recovered");
  replayed = count_reason(REASON_REPLAY);
  if (replayed == 0) error("no replayed message reached the book");
  latency_report(latency, first_latency);
  figure = $sformatf(
      "max %0d cycles over %0d messages, %0d for first messages, %0d replayed (target 40)",
      largest(latency), latency.size(), largest(first_latency), replayed);
endtask

// LINES PACKETIZED DIFFERENTLY AT RATE
// A and B in packets of 9 messages, B's shifted by 4, on all four ports at 19.25 Gb/s of UDP
// payload a port. Every packet overlaps the head of the other line's packet before it and
// extends past it, so every unique byte crosses the merge twice.

localparam real PACKETIZED_GBPS = 19.2;  // sustained UDP payload a port, from the specification

// Wire use and UDP payload rate of a port's data frames, from the beats the MAC model sent
function automatic void port_rate(int port, output real utilization, output real payload_gbps);
  longint first_cycle = -1;
  longint last_cycle = -1;
  longint wire_bytes = 0;
  longint payload = 0;
  foreach (port_frames[port][index]) begin
    tb_frame frame = port_frames[port][index];
    if (!frame.finished || frame.payload_bytes <= 20) continue;
    if (first_cycle < 0) first_cycle = frame.beat_cycle[0];
    last_cycle = frame.beat_cycle[frame.beat_cycle.size()-1];
    wire_bytes += frame.data.size() + 24;
    payload += frame.payload_bytes;
  end
  utilization = 0;
  payload_gbps = 0;
  if (last_cycle <= first_cycle) return;
  utilization = real'(wire_bytes) * 8.0 / 25.0 / (real'(last_cycle - first_cycle) * 1000.0 / 600.0);
  payload_gbps = real'(payload) * 8.0 / (real'(last_cycle - first_cycle) * 1000.0 / 600.0);
endfunction

// UDP payload rate of a port between its data frames at 5% and 95% of the run, so that the
// short packets at the ends of each channel do not count
function automatic real steady_rate(int port);
  tb_frame frames[$];
  longint payload = 0;
  int first, last;
  foreach (port_frames[port][index])
  if (port_frames[port][index].finished && port_frames[port][index].payload_bytes > 20)
    frames.push_back(port_frames[port][index]);
  first = frames.size() / 20;
  last = frames.size() - 1 - frames.size() / 20;
  if (last <= first) return 0;
  for (int f = first; f < last; f++) payload += frames[f].payload_bytes;
  return real'(payload) * 8.0 /
      (real'(frames[last].beat_cycle[0] - frames[first].beat_cycle[0]) * 1000.0 / 600.0);
endfunction

task automatic test_packetized_rate();
  longint drops;
  string text;
  string rates;
  string steady_text;
  int messages;
  longint unsigned trimmed = 0;
  watchdog_limit = 2_000_000;
  bring_up(load_directory, "load_packetized");
  messages = model_messages();
  start_macs();
  count_mac_stalls(1);
  wait_traffic_done(1_500_000, 4000);
  wait_passes_done();
  wait_quiet(3000);
  check_model(era_start, core_cycle + 1);
  count_ingress_drops(16, drops, text);
  if (drops != 0) error($sformatf("ingress drops: %s", text));
  for (int channel = 0; channel < 16; channel++) begin
    longint unsigned value;
    channel_counter(channel, STAT_CHAN_TRIMMED, value);
    trimmed += value;
  end
  if (trimmed == 0) error("no packet was trimmed, so the lines never overlapped");
  for (int port = 0; port < PORTS; port++) begin
    real utilization, payload_gbps;
    port_rate(port, utilization, payload_gbps);
    if (port > 0) rates = {rates, ", "};
    rates = {rates, $sformatf("port %0d %.0f%% (%.1f Gb/s UDP payload)", port,
                              100.0 * utilization, payload_gbps)};
  end
  $display("%s: wire use %s", test_name, rates);
  for (int port = 0; port < PORTS; port++) begin
    real steady = steady_rate(port);
    steady_text = {steady_text, $sformatf(" %.2f", steady)};
    if (steady < PACKETIZED_GBPS)
      error($sformatf("port %0d carried %.2f Gb/s of UDP payload, below the stated %.1f", port,
                      steady, PACKETIZED_GBPS));
  end
  $display("%s: steady UDP payload per port%s Gb/s", test_name, steady_text);
  figure = $sformatf("%0d ingress drops over %0d messages, %0d packets trimmed, %s, steady%s Gb/s",
                     drops, messages, trimmed, rates, steady_text);
endtask

// DIFFERENTLY PACKETIZED LINES WITH RECEIVE OVERFLOW ON THE REDUCED BUILD
// Every sub-run brings the block up again with quotes of its own seed. Frames that a full receive
// FIFO cuts end with an abort mark, and the block must go on framing and recording.

localparam int PACKETIZED_ABORT_RUNS = 8;
localparam int PACKETIZED_ABORT_CHANNELS[2] = '{10, 11};

// Core cycle modulo 1,280 at which each sub-run's traffic starts. The core and receive clocks
// meet in the same way every 1,280 core cycles, and the outcome depends on that alignment far
// more than on the quotes, so each sub-run fixes it whatever ran before.
localparam int PACKETIZED_ABORT_PHASE[PACKETIZED_ABORT_RUNS] = '{
    800, 0, 1120, 480, 1240, 140, 80, 1180
};

localparam longint RECORD_GAP_LIMIT = 6000;  // two wait windows

// A CHAN_STATE read waits at most 15 cycles behind headers and a counter read about 180 cycles
// at full load. The limits add the register path.
localparam int CHAN_STATE_READ_LIMIT = 100;
localparam int COUNTER_READ_LIMIT = 250;

bit          bounded_read_done;
logic [31:0] bounded_read_data;
logic [ 1:0] bounded_read_response;

// A read left unanswered stays with the AXI4-Lite master until the next core reset drops it, so
// the caller must not read again before that reset
task automatic bounded_read(logic [19:0] address, int limit, output logic [31:0] data,
                            output int cycles);
  longint start = core_cycle;
  bounded_read_done = 0;
  fork
    begin
      logic [31:0] value;
      logic [ 1:0] response;
      axil.read32(address, value, response);
      bounded_read_data = value;
      bounded_read_response = response;
      bounded_read_done = 1;
    end
  join_none
  while (!bounded_read_done && core_cycle - start < limit) @(posedge clk);
  cycles = bounded_read_done ? int'(core_cycle - start) : -1;
  data = bounded_read_data;
  if (bounded_read_done && bounded_read_response != 2'b00)
    error($sformatf("read of %05h answered %0d", address, bounded_read_response));
endtask

task automatic test_reduced_packetized_abort();
  int hung_runs[$];
  string hung_text = "";
  longint unsigned total_overflow = 0;
  watchdog_limit = 600_000;
  if (!reduced_build()) begin
    $display("FAIL %s: the test needs the reduced build (+define+HFH_REDUCED)", test_name);
    $fatal(1, "build");
  end
  for (int run = 0; run < PACKETIZED_ABORT_RUNS; run++) begin
    string name = $sformatf("load_packetized_abort_%0d", run);
    int errors_before = test_errors;
    longint traffic_start;
    longint last_record;
    longint widest_gap = 0;
    longint unsigned overflow = 0;
    int records = 0;
    int slowest_read = 0;
    bit answered = 1;
    string unanswered;
    stop_macs();
    bring_up(load_directory, name);
    g_mac[0].mac.next_frame = 0;
    g_mac[1].mac.next_frame = 0;
    g_mac[2].mac.next_frame = 0;
    g_mac[3].mac.next_frame = 0;
    while (core_cycle % 1280 != PACKETIZED_ABORT_PHASE[run]) @(posedge clk);
    start_macs();
    traffic_start = core_cycle;

    // Records while frames arrive
    while (!macs_done() && core_cycle - traffic_start < 100_000) begin
      longint last;
      wait_cycles(100);
      last = record_sink.last_accept() > traffic_start ? record_sink.last_accept() : traffic_start;
      if (core_cycle - last > widest_gap) widest_gap = core_cycle - last;
    end
    if (!macs_done()) error($sformatf("%s: traffic did not finish in time", name));
    wait_quiet(3000, 100_000);
    last_record = record_sink.last_accept();
    foreach (record_sink.beats[i]) if (record_sink.beats[i].accept_cycle >= era_start) records++;
    if (widest_gap > RECORD_GAP_LIMIT)
      error($sformatf("%s: no record for %0d cycles while frames arrived, the last at cycle %0d",
                      name, widest_gap, last_record));

    // Register reads after the traffic
    foreach (PACKETIZED_ABORT_CHANNELS[i]) begin
      logic [31:0] state;
      int cycles;
      int channel = PACKETIZED_ABORT_CHANNELS[i];
      bounded_read(channel_register(channel, CHAN_STATE), CHAN_STATE_READ_LIMIT, state, cycles);
      if (cycles < 0) begin
        error($sformatf("%s: CHAN_STATE of channel %0d not answered within %0d cycles", name,
                        channel, CHAN_STATE_READ_LIMIT));
        answered = 0;
        unanswered = $sformatf("CHAN_STATE of channel %0d", channel);
        break;
      end
      if (cycles > slowest_read) slowest_read = cycles;
    end
    if (answered) begin
      logic [31:0] low, high;
      int cycles;
      bounded_read(STAT_BASE + 20'(8 * STAT_RECORDS), COUNTER_READ_LIMIT, low, cycles);
      if (cycles < 0) begin
        error($sformatf("%s: STAT_RECORDS not answered within %0d cycles", name,
                        COUNTER_READ_LIMIT));
        answered = 0;
        unanswered = "STAT_RECORDS";
      end else begin
        if (cycles > slowest_read) slowest_read = cycles;
        reg_read(STAT_BASE + 20'(8 * STAT_RECORDS + 4), high);
        if ({high, low} != 64'(records))
          error($sformatf("%s: STAT_RECORDS %0d, %0d records taken", name, {high, low},
                          records));
      end
    end

    // Ledger of both channels, without the record views, which take far longer to check. A
    // block that does not answer is not read again before the next core reset.
    if (answered) begin
      wait_passes_done();
      wait_quiet(3000);
      check_model(era_start, core_cycle + 1, 0, 1, 1, 0);
      for (int port = 0; port < PORTS; port++) begin
        longint unsigned value;
        port_counter(port, STAT_PORT_OVERFLOW, value);
        overflow += value;
      end
      total_overflow += overflow;
    end else begin
      hung_runs.push_back(run);
      check_model(era_start, core_cycle + 1, 0, 0, 1, 0);
    end
    if (answered)
      note($sformatf(
           "%s: running, %0d records, the last %0d cycles after the traffic began, longest wait %0d cycles while frames arrived, reads answered within %0d cycles, %0d overflows, %0d errors",
           name, records, last_record - traffic_start, widest_gap, slowest_read, overflow,
           test_errors - errors_before));
    else
      note($sformatf(
           "%s: hung, %s not answered, %0d records, the last at cycle %0d, %0d cycles after the traffic began, longest wait %0d cycles while frames arrived, %0d errors",
           name, unanswered, records, last_record, last_record - traffic_start, widest_gap,
           test_errors - errors_before));
  end
  foreach (hung_runs[k])
  hung_text = {hung_text, k == 0 ? " (" : ", ", $sformatf("%0d", hung_runs[k])};
  if (hung_runs.size() > 0) hung_text = {hung_text, ")"};
  figure = $sformatf("%0d of %0d sub-runs hung%s, %0d receive FIFO overflows in the others",
                     hung_runs.size(), PACKETIZED_ABORT_RUNS, hung_text, total_overflow);
endtask

// TEST SELECTION

function automatic bit load_test_exists(string name);
  return name inside {"top_session_start_all", "top_first_abort_before", "top_first_abort_after",
                      "top_skew_packetized", "top_throughput_offsets", "top_cfg_change",
                      "top_latency_release", "top_latency_replay", "top_packetized_rate",
                      "top_reduced_packetized_abort"};
endfunction

task automatic run_load_test(string name);
  case (name)
    "top_session_start_all": test_session_start_all();
    "top_first_abort_before": test_first_abort(0);
    "top_first_abort_after": test_first_abort(1);
    "top_skew_packetized": test_skew_packetized();
    "top_throughput_offsets": test_throughput_offsets();
    "top_cfg_change": test_cfg_change();
    "top_latency_release": test_latency_release();
    "top_latency_replay": test_latency_replay();
    "top_packetized_rate": test_packetized_rate();
    "top_reduced_packetized_abort": test_reduced_packetized_abort();
    default: begin
      $display("FAIL %s: unknown test", name);
      $fatal(1, "unknown test");
    end
  endcase
endtask
