// DIRECTED TESTS

task automatic test_one_port();
  longint unsigned misses, header_drops, frames;
  watchdog_limit = 400_000;
  bring_up(case_directory, "one_port");
  record_sink.set_ready(70);
  event_sink.set_ready(80);
  start_macs();
  wait_traffic_done(200_000);
  record_sink.set_ready(100);
  event_sink.set_ready(100);
  wait_quiet(3000);
  check_model(era_start, core_cycle + 1);
  expect_events(EVENT_DECLARED, 0, "declared");
  expect_events(EVENT_SESSION, 4, "session");
  port_counter(0, STAT_PORT_MISS, misses);
  port_counter(0, STAT_PORT_HDR_DROP, header_drops);
  port_counter(0, STAT_PORT_FRAMES, frames);
  if (misses != 1) error($sformatf("%0d match misses counted, expected 1", misses));
  if (header_drops != 1) error($sformatf("%0d header drops counted, expected 1", header_drops));
  if (frames != longint'(port_frames[0].size()))
    error($sformatf("%0d frames counted, %0d sent", frames, port_frames[0].size()));
  figure = $sformatf("%0d records", record_sink.beats.size());
endtask

// CHAN_NEXT and CHAN_STATE read while the channels run and once they are quiet
task automatic read_channel_state(int channel, output longint unsigned next,
                                  output logic [31:0] state);
  logic [31:0] low, high;
  reg_read(channel_register(channel, CHAN_NEXT_LO), low);
  reg_read(channel_register(channel, CHAN_NEXT_HI), high);
  reg_read(channel_register(channel, CHAN_STATE), state);
  next = {high, low};
endtask

task automatic test_chan_state();
  longint unsigned seen[$];
  int reads = 0;
  watchdog_limit = 400_000;
  bring_up(case_directory, "one_port");
  start_macs();
  while (!macs_done()) begin
    longint unsigned next;
    logic [31:0] state;
    wait_cycles(300);
    read_channel_state(0, next, state);
    reads++;
    if (seen.size() != 0 && next < seen[$])
      error($sformatf("CHAN_NEXT went back from %0d to %0d", seen[$], next));
    if (state[31:24] != 0 || state[23:16] < state[15:8] || state[23:16] > 64)
      error($sformatf("CHAN_STATE %08h out of range", state));
    if (next != 0 && !state[4]) error($sformatf("CHAN_NEXT %0d without STARTED", next));
    if (seen.size() == 0 || next != seen[$]) seen.push_back(next);
  end
  wait_traffic_done(200_000);
  wait_passes_done();
  wait_quiet(3000);
  check_model(era_start, core_cycle + 1);
  if (seen.size() < 3)
    error($sformatf("CHAN_NEXT took %0d values while the channel ran", seen.size()));
  for (int channel = 0; channel < MAX_CASE_CHANNELS; channel++) begin
    longint unsigned next;
    logic [31:0] state;
    logic [31:0] expected;
    string name = $sformatf("%0d/0", channel);
    if (!model.channels[channel].used || !model.session_end.exists(name)) continue;
    read_channel_state(channel, next, state);
    // Quiet: started, no hole, record, token, pass or buffered page, and a message since the flip
    expected = 32'h10 | 32'(model.token_generation[channel] % 2);
    if (next != model.session_end[name])
      error($sformatf("channel %0d CHAN_NEXT %0d, expected %0d", channel, next,
                      model.session_end[name]));
    if (state != expected)
      error($sformatf("channel %0d CHAN_STATE %08h, expected %08h", channel, state, expected));
  end
  figure = $sformatf("%0d reads while running, %0d values of CHAN_NEXT", reads, seen.size());
endtask

task automatic test_four_ports_ab();
  watchdog_limit = 600_000;
  bring_up(case_directory, "four_ports_ab");
  record_sink.set_ready(85);
  event_sink.set_ready(85);
  start_macs();
  wait_traffic_done(300_000);
  record_sink.set_ready(100);
  event_sink.set_ready(100);
  wait_quiet(3000);
  check_model(era_start, core_cycle + 1);
  expect_events(EVENT_DECLARED, 0, "declared");
  expect_events(EVENT_SESSION, 64, "session");
  figure = $sformatf("%0d records over 64 channels", record_sink.beats.size());
endtask

task automatic test_ab_overlap();
  longint unsigned trimmed = 0;
  watchdog_limit = 500_000;
  bring_up(case_directory, "ab_overlap");
  record_sink.set_ready(90);
  event_sink.set_ready(90);
  start_macs();
  wait_traffic_done(300_000);
  record_sink.set_ready(100);
  wait_quiet(3000);
  check_model(era_start, core_cycle + 1);
  expect_events(EVENT_DECLARED, 0, "declared");
  for (int channel = 0; channel < 8; channel++) begin
    longint unsigned value;
    channel_counter(channel, STAT_CHAN_TRIMMED, value);
    trimmed += value;
  end
  if (trimmed == 0) error("no packet was trimmed, so the overlap case did not occur");
  figure = $sformatf("%0d packets trimmed", trimmed);
endtask

// A fill moves across the expiry of its hole one core cycle per trial
task automatic test_fill_before_expiry();
  localparam int TRIALS = 32;
  localparam int FIRST_OFFSET = -20;
  int offset[TRIALS];
  int channel_of[TRIALS];
  longint unsigned lo_of[TRIALS];
  bit declared[TRIALS];
  int last_silent = -1000;
  int first_declared = 1000;
  int changes = 0;
  watchdog_limit = 800_000;
  bring_up(case_directory, "fill_expiry");
  start_macs();
  for (int trial = 0; trial < TRIALS; trial++) begin
    int hole = marked_frame(0, "hole", trial);
    int fill = marked_frame(1, "fill", trial);
    tb_frame hole_frame = port_frames[0][hole];
    tb_frame fill_frame = port_frames[1][fill];
    int window = model.channels[fill_frame.channel].window;
    layout_t layout = model.layouts[model.channels[fill_frame.channel].template_id];
    int count_beat = (fill_frame.payload_offset + layout.count_offset + layout.count_bytes - 1) / 8;
    longint target;
    while (!hole_frame.finished) wait_cycles(1);
    target = hole_frame.beat_cycle[hole_frame.last_beat()] + window + FIRST_OFFSET + trial;
    release_aligned(1, fill, count_beat, target);
    while (!fill_frame.finished) wait_cycles(1);
    offset[trial] = int'(fill_frame.beat_cycle[count_beat] -
                         hole_frame.beat_cycle[hole_frame.last_beat()] - window);
    channel_of[trial] = fill_frame.channel;
    lo_of[trial] = fill_frame.seq;
    if (offset[trial] != FIRST_OFFSET + trial)
      note($sformatf("trial %0d landed at offset %0d", trial, offset[trial]));
  end
  wait_traffic_done(200_000);

  // The sweep passes of the declared gaps reissue the last views, so they must end first
  wait_passes_done();
  wait_quiet(3000);
  check_model(era_start, core_cycle + 1);

  // The outcome changes once, from a silent fill to a declared gap
  for (int trial = 0; trial < TRIALS; trial++) begin
    declared[trial] = 0;
    foreach (event_sink.beats[e]) begin
      event_t event_beat = event_t'(event_sink.beats[e].data);
      if (event_beat.kind == EVENT_DECLARED && int'(event_beat.channel) == channel_of[trial] &&
          event_beat.lo == lo_of[trial])
        declared[trial] = 1;
    end
    if (!declared[trial] && offset[trial] > last_silent) last_silent = offset[trial];
    if (declared[trial] && offset[trial] < first_declared) first_declared = offset[trial];
    if (trial > 0 && declared[trial] != declared[trial-1]) changes++;
  end
  for (int trial = 0; trial < TRIALS; trial++)
    $display(
        "%s: offset %0d %s", test_name, offset[trial], declared[trial] ? "declared" : "filled"
    );
  if (changes != 1 || last_silent >= first_declared)
    error($sformatf(
          "outcome changed %0d times; last silent fill at %0d, first declaration at %0d",
          changes,
          last_silent,
          first_declared
          ));
  if (first_declared - last_silent != 1)
    error($sformatf(
          "no trial placed the fill exactly one cycle before the expiry (%0d, %0d)",
          last_silent,
          first_declared
          ));
  figure = $sformatf("fill at offset %0d silent, at %0d declared", last_silent, first_declared);
endtask

// A fill around the expiry of the hole [5, 9) reaches the buffered run [9, 13), and the break
// [13, 17) behind it opens a new hole in that decision. Whatever the fill's outcome, the new hole
// must wait its own full window, so a declaration offered for the old hole never declares it.
task automatic test_fill_rehole();
  localparam int TRIALS = 16;
  localparam int FIRST_OFFSET = -4;
  int filled = 0;
  int declared_old = 0;
  longint fill_at[TRIALS];
  int channel_of[TRIALS];
  watchdog_limit = 600_000;
  bring_up(case_directory, "fill_rehole");
  start_macs();
  for (int trial = 0; trial < TRIALS; trial++) begin
    int hole = marked_frame(0, "hole", trial);
    int fill = marked_frame(1, "fill", trial);
    tb_frame hole_frame = port_frames[0][hole];
    tb_frame fill_frame = port_frames[1][fill];
    int window = model.channels[fill_frame.channel].window;
    layout_t layout = model.layouts[model.channels[fill_frame.channel].template_id];
    int count_beat = (fill_frame.payload_offset + layout.count_offset + layout.count_bytes - 1) / 8;
    while (!hole_frame.finished) wait_cycles(1);
    release_aligned(1, fill, count_beat,
                    hole_frame.beat_cycle[hole_frame.last_beat()] + window + FIRST_OFFSET + trial);
    while (!fill_frame.finished) wait_cycles(1);
    fill_at[trial] = fill_frame.beat_cycle[count_beat];
    channel_of[trial] = fill_frame.channel;
  end
  wait_traffic_done(300_000);
  check_model(era_start, core_cycle + 1);
  for (int trial = 0; trial < TRIALS; trial++) begin
    int window = model.channels[channel_of[trial]].window;
    longint declared_new = -1;
    bit old_declared = 0;
    foreach (event_sink.beats[e]) begin
      event_t event_beat = event_t'(event_sink.beats[e].data);
      if (event_beat.kind != EVENT_DECLARED || int'(event_beat.channel) != channel_of[trial])
        continue;
      if (event_beat.lo == 5) old_declared = 1;
      if (event_beat.lo == 13 && declared_new < 0) declared_new = event_sink.beats[e].valid_cycle;
    end
    if (old_declared) declared_old++;
    else filled++;
    if (declared_new < 0)
      error($sformatf("trial %0d: the new hole [13, 17) was never declared", trial));
    else if (declared_new < fill_at[trial] + window)
      error($sformatf("trial %0d: the new hole was declared %0d cycles after the fill, window %0d",
                      trial, declared_new - fill_at[trial], window));
  end
  if (filled == 0 || declared_old == 0)
    error($sformatf("fills did not straddle the expiry: %0d filled, %0d declared", filled,
                    declared_old));
  figure = $sformatf("%0d old holes filled and %0d declared, each new hole waited its window",
                     filled, declared_old);
endtask

// Releases a held frame so that the given beat is written in the receive edge just before core
// edge target. One stretched low phase moves the receive clock onto the needed edge.
task automatic release_aligned(int port, int index, int beat, longint target);
  longint write_ps = longint'(2 * CORE_HALF_PS) * target;
  longint start_ps = write_ps - longint'(RX_PERIOD_PS) * (beat + 1);
  longint last;
  if ($time > start_ps - 3 * RX_PERIOD_PS) begin
    error($sformatf("fill release for cycle %0d came too late", target));
  end else begin
    while ($time < start_ps - 4 * RX_PERIOD_PS) @(posedge clk);
    wait_rx_edge(port);
    last = $time;
    rx_stretch_ps[port] = int'((start_ps - last) % RX_PERIOD_PS);
    while ($time < start_ps - RX_HALF_PS) @(posedge clk);
  end
  case (port)
    0: g_mac[0].mac.release_frame(index);
    1: g_mac[1].mac.release_frame(index);
    2: g_mac[2].mac.release_frame(index);
    3: g_mac[3].mac.release_frame(index);
    default: ;
  endcase
endtask

task automatic test_gap_replay_off();
  watchdog_limit = 700_000;
  bring_up(case_directory, "gap_replay_off");
  record_sink.set_ready(85);
  event_sink.set_ready(85);
  start_macs();
  wait_traffic_done(400_000);
  record_sink.set_ready(100);
  event_sink.set_ready(100);
  wait_passes_done();
  wait_quiet(3000);
  check_model(era_start, core_cycle + 1);
  expect_events(EVENT_DECLARED, 5, "declared");
  expect_events(EVENT_ABANDONED, 5, "abandoned");
  expect_events(EVENT_REQUEST, 0, "request");
  if (model.open_ranges() != 0)
    error($sformatf("%0d declared ranges never closed", model.open_ranges()));
  figure = $sformatf("%0d sweep records", sweep_records(era_start));
endtask

function automatic int count_reason(reason_e reason);
  int count = 0;
  foreach (record_sink.beats[i]) begin
    record_t record = record_t'(record_sink.beats[i].data);
    if (record.reason == reason) count++;
  end
  return count;
endfunction

function automatic int sweep_records(longint from_cycle);
  int count = 0;
  foreach (record_sink.beats[i]) begin
    record_t record = record_t'(record_sink.beats[i].data);
    if (record.reason == REASON_SWEEP && record_sink.beats[i].accept_cycle >= from_cycle) count++;
  end
  return count;
endfunction

task automatic test_venue_clear();
  watchdog_limit = 400_000;
  bring_up(case_directory, "venue_clear");
  start_macs();
  wait_traffic_done(100_000);
  check_model(era_start, core_cycle + 1);
  expect_events(EVENT_DECLARED, 0, "declared");
  figure =
      $sformatf("%0d records, every one checked against the venue books", record_sink.beats.size());
endtask

// Record sink held off for long stretches under full load
task automatic test_sink_held();
  longint unsigned conflated;
  int reissues = 0;
  watchdog_limit = 1_500_000;
  bring_up(load_directory, "load_held");
  record_sink.set_stretches(4000, 1500);
  event_sink.set_ready(90);
  start_macs();
  wait_traffic_done(800_000, 200);
  record_sink.set_ready(100);
  wait_quiet(5000);
  check_model(era_start, core_cycle + 1);
  read_counter(STAT_CONFLATED, conflated);
  reissues = count_reason(REASON_CONFLATED);
  if (conflated == 0 || reissues == 0) error("the held sink never caused a conflation");
  figure = $sformatf("%0d conflations, %0d reissued records", conflated, reissues);
endtask

// A gap while the record sink is held: no reissue may show the gapped channel live
task automatic test_gap_sink_held();
  int reissues = 0;
  watchdog_limit = 1_500_000;
  bring_up(load_directory, "load_gap_held");
  record_sink.set_stretches(6000, 1200);
  event_sink.set_ready(100);
  start_macs();
  wait_traffic_done(900_000, 200);
  record_sink.set_ready(100);
  wait_passes_done();
  wait_quiet(5000);
  check_model(era_start, core_cycle + 1);
  expect_events(EVENT_DECLARED, 1, "declared");
  reissues = count_reason(REASON_CONFLATED);
  if (reissues == 0) error("no reissue happened while the sink was held");
  figure = $sformatf("%0d reissued records checked across the gap", reissues);
endtask

// FCS error on channel 0's third packet of line A: early, mid-frame or on its last beat
task automatic test_fcs(string where);
  int index = -1;
  int seen = 0;
  tb_frame frame;
  longint unsigned fcs_count;
  watchdog_limit = 600_000;
  bring_up(case_directory, "fcs");
  foreach (port_frames[0][i]) begin
    if (port_frames[0][i].channel == 0 && port_frames[0][i].count > 0) begin
      if (seen == 2) index = i;
      seen++;
    end
  end
  frame = port_frames[0][index];
  case (where)
    "early": begin
      layout_t layout = model.layouts[0];
      frame.cut_beat = (frame.payload_offset + layout.count_offset + layout.count_bytes - 1) / 8 + 1;
    end
    "mid":   frame.cut_beat = frame.beats() / 2;
    default: frame.cut_beat = frame.beats() - 1;
  endcase
  note($sformatf(
       "FCS error on frame %0d of port 0, beat %0d of %0d", index, frame.cut_beat, frame.beats()));
  record_sink.set_ready(90);
  start_macs();
  wait_traffic_done(300_000);
  record_sink.set_ready(100);
  wait_passes_done();
  wait_quiet(3000);
  check_model(era_start, core_cycle + 1);
  expect_events(EVENT_DECLARED, 0, "declared");
  expect_events(EVENT_LATE_ABORT, where == "early" ? 0 : 1, "late abort");
  port_counter(0, STAT_PORT_FCS, fcs_count);
  if (fcs_count != 1) error($sformatf("%0d FCS errors counted, expected 1", fcs_count));
  figure = $sformatf("%0d late aborts, %0d records", model.event_count(EVENT_LATE_ABORT),
                     record_sink.beats.size());
endtask

// Each receive reset alone in mid-frame, with a beat offered in the first cycle after it
task automatic test_rx_reset();
  longint unsigned aborts;
  watchdog_limit = 700_000;
  bring_up(case_directory, "resets");
  record_sink.set_ready(90);
  event_sink.set_ready(90);
  start_macs();
  for (int port = 0; port < PORTS; port++) begin
    int waited = 0;
    wait_cycles(2500);
    while (!mac_mid_frame(
        port
    ) && waited < 20000) begin
      wait_rx_edge(port);
      waited++;
    end
    #(3 * port + 101);
    rx_reset(port, 1);
    repeat (12) wait_rx_edge(port);
    #(RX_HALF_PS / 2);
    rx_reset(port, 0);
    check_ready_after_reset(port);
  end
  wait_traffic_done(400_000);
  record_sink.set_ready(100);
  event_sink.set_ready(100);
  wait_passes_done();
  wait_quiet(3000);
  check_model(era_start, core_cycle + 1);
  expect_events(EVENT_DECLARED, 0, "declared");
  if (mac_cuts() != PORTS)
    error($sformatf("the resets cut %0d frames, expected one a port", mac_cuts()));
  for (int port = 0; port < PORTS; port++) begin
    port_counter(port, STAT_PORT_RESET_ABORT, aborts);
    if (aborts != 1)
      error($sformatf("port %0d counted %0d reset aborts, expected 1", port, aborts));
  end
  figure =
      $sformatf("%0d late aborts over four receive resets", model.event_count(EVENT_LATE_ABORT));
endtask

function automatic int mac_cuts();
  return g_mac[0].mac.frames_cut + g_mac[1].mac.frames_cut + g_mac[2].mac.frames_cut +
      g_mac[3].mac.frames_cut;
endfunction

task automatic wait_rx_edge(int port);
  case (port)
    0: @(posedge rx_clk[0]);
    1: @(posedge rx_clk[1]);
    2: @(posedge rx_clk[2]);
    default: @(posedge rx_clk[3]);
  endcase
endtask

function automatic bit mac_mid_frame(int port);
  case (port)
    0: return g_mac[0].mac.frame != null && g_mac[0].mac.beat > 2;
    1: return g_mac[1].mac.frame != null && g_mac[1].mac.beat > 2;
    2: return g_mac[2].mac.frame != null && g_mac[2].mac.beat > 2;
    3: return g_mac[3].mac.frame != null && g_mac[3].mac.beat > 2;
    default: return 0;
  endcase
endfunction

// tready stays low in the first receive cycle after release and rises within 20 cycles
task automatic check_ready_after_reset(int port);
  int cycles = 0;
  wait_rx_edge(port);
  if (rx_tready[port]) error($sformatf("port %0d ready in the first cycle after its reset", port));
  while (!rx_tready[port] && cycles < 100) begin
    wait_rx_edge(port);
    cycles++;
  end
  if (cycles > 20) error($sformatf("port %0d ready %0d cycles after its reset", port, cycles));
endtask

// Core reset in mid-traffic; every port is offered a transfer in the first cycle after it
task automatic test_core_reset();
  longint reset_cycle;
  longint release_cycle;
  longint init_cycle;
  longint resume_cycle;
  logic [31:0] identity;
  watchdog_limit = 900_000;
  bring_up(case_directory, "resets");
  record_sink.set_ready(90);
  event_sink.set_ready(90);
  start_macs();
  wait_cycles(6000);
  #(417);
  reset_cycle = core_cycle;
  rst_n = 1'b0;
  wait_cycles(30);
  @(negedge clk);
  rst_n = 1'b1;
  release_cycle = core_cycle;
  fork
    begin
      // AXI4-Lite: ready low for two cycles, then the read completes
      logic [1:0] response;
      axil.read32(REG_ID, identity, response);
      if (identity != HFH_ID || response != 2'b00)
        error($sformatf("first read after reset returned %08h (%0d)", identity, response));
    end
    begin
      repeat (2) begin
        @(posedge clk);
        if (s_axil_arready || s_axil_awready || s_axil_wready)
          error("AXI4-Lite ready within two cycles of the reset");
      end
    end
    begin
      // Replay: offered at once, never taken before INIT_DONE
      byte unsigned payload[ $];
      byte unsigned packet [];
      model.replay_payload(0, 0, 1, 3, payload);
      packet = payload;
      replay.enqueue(0, packet);
    end
    begin
      @(posedge clk);
      if (rec_tvalid || evt_tvalid || irq) error("output valid in the first cycle after reset");
    end
  join
  wait_init_done();
  init_cycle = core_cycle;
  while (!replay.idle() && core_cycle - init_cycle < 2000) wait_cycles(10);
  if (replay.packets[$].first_cycle >= 0 && replay.packets[$].first_cycle <= init_low_cycle)
    error("replay beat taken before INIT_DONE");
  stop_macs();
  wait_cycles(400);
  program_case();
  resume_cycle = core_cycle;
  start_macs();
  wait_traffic_done(400_000);
  record_sink.set_ready(100);
  event_sink.set_ready(100);
  wait_passes_done();
  wait_quiet(3000);
  note("checking the traffic before the reset");
  check_model(era_start, reset_cycle, 0, 0, 0);
  note("checking the traffic after the reset");
  check_model(resume_cycle, core_cycle + 1);
  expect_events(EVENT_DECLARED, 0, "declared");
  figure = $sformatf("initialization after the reset took %0d cycles", init_cycle - release_cycle);
endtask

task automatic test_session_skew();
  watchdog_limit = 600_000;
  bring_up(case_directory, "session_skew");
  record_sink.set_ready(90);
  event_sink.set_ready(90);
  start_macs();
  wait_traffic_done(300_000);
  record_sink.set_ready(100);
  event_sink.set_ready(100);
  wait_passes_done();
  wait_quiet(3000);
  check_model(era_start, core_cycle + 1);
  expect_events(EVENT_DECLARED, 0, "declared");
  expect_events(EVENT_SESSION, 12, "session");
  expect_events(EVENT_SESSION_END, 8, "session end");
  for (int channel = 0; channel < 4; channel++) begin
    longint unsigned sessions;
    channel_counter(channel, STAT_CHAN_SESSIONS, sessions);
    if (sessions != 3)
      error($sformatf("channel %0d counted %0d sessions, expected 3", channel, sessions));
  end
  figure = $sformatf("%0d session events", model.event_count(EVENT_SESSION));
endtask

// A replay admitted for the first gap races the token of the second
task automatic test_replay_epoch();
  localparam int CHANNELS_USED = 12;
  longint unsigned stale = 0;
  longint unsigned dropped = 0;
  watchdog_limit = 900_000;
  bring_up(case_directory, "replay_epoch");
  start_macs();
  for (int channel = 0; channel < CHANNELS_USED; channel++) begin
    int hole = marked_frame(0, "second_hole", channel);
    tb_frame frame = port_frames[0][hole];
    longint send_at;
    byte unsigned payload[$];
    byte unsigned packet[];
    while (!frame.finished) wait_cycles(1);
    send_at = frame.beat_cycle[frame.last_beat()] + model.channels[channel].window - 32 +
        8 * channel;
    while (core_cycle < send_at) @(posedge clk);
    model.replay_payload(channel, 0, 40, 50, payload);
    packet = payload;
    replay.enqueue(channel, packet);
  end
  wait_traffic_done(400_000);
  wait_passes_done();
  wait_quiet(3000);
  check_model(era_start, core_cycle + 1);
  expect_events(EVENT_DECLARED, 2 * CHANNELS_USED, "declared");
  for (int channel = 0; channel < CHANNELS_USED; channel++) begin
    longint unsigned value;
    channel_counter(channel, STAT_CHAN_REPLAY_STALE, value);
    stale += value;
    channel_counter(channel, STAT_CHAN_REPLAY_DROP, value);
    dropped += value;
  end
  if (stale == 0) error("no replayed message met the epoch check, so the race was not produced");
  figure = $sformatf("%0d replayed messages dropped by the epoch check, %0d packets at admission",
                     stale, dropped);
endtask

// Replay packets cut short: channel 0's replay of [40, 50) ends inside its fifth message, and
// channel 1's has a length field of all ones, short of the field itself, in its third. Each must
// ask for the rest of its record again, and the record is recovered only once the rest arrives
// whole.
task automatic wait_event(int kind, int channel, longint unsigned lo, longint limit,
                          output longint at);
  longint start = core_cycle;
  at = -1;
  while (at < 0 && core_cycle - start < limit) begin
    wait_cycles(20);
    foreach (event_sink.beats[e]) begin
      event_t event_beat = event_t'(event_sink.beats[e].data);
      if (int'(event_beat.kind) == kind && int'(event_beat.channel) == channel &&
          event_beat.lo == lo && at < 0)
        at = event_sink.beats[e].valid_cycle;
    end
  end
endtask

task automatic test_replay_cut();
  longint at;
  watchdog_limit = 900_000;
  bring_up(case_directory, "replay_epoch");
  start_macs();
  for (int channel = 0; channel < 2; channel++) begin
    byte unsigned payload[$];
    byte unsigned packet[];
    layout_t layout = model.layouts[model.channels[channel].template_id];
    wait_event(EVENT_REQUEST, channel, 40, 200_000, at);
    if (at < 0) begin
      error($sformatf("channel %0d: no request for [40, 50)", channel));
      continue;
    end
    model.replay_payload(channel, 0, 40, 50, payload);
    packet = payload;
    if (channel == 0) begin
      int keep = layout.header;
      for (int k = 0; k < 4; k++) keep += message_length(packet, keep, layout);
      packet = new[keep + 5] (packet);
    end else begin
      int at_message = layout.header;
      for (int k = 0; k < 2; k++) at_message += message_length(packet, at_message, layout);
      for (int i = 0; i < layout.length_bytes; i++)
        packet[at_message+layout.length_offset+i] = 8'hFF;
    end
    replay.enqueue(channel, packet);
    wait_event(EVENT_REQUEST, channel, channel == 0 ? 44 : 42, 20_000, at);
    if (at < 0) error($sformatf("channel %0d: the rest of [40, 50) was not asked for", channel));
    wait_event(EVENT_RECOVERED, channel, 40, 2_000, at);
    if (at >= 0) error($sformatf("channel %0d: recovered although a packet was cut", channel));
    model.replay_payload(channel, 0, channel == 0 ? 44 : 42, 50, payload);
    packet = payload;
    replay.enqueue(channel, packet);
    wait_event(EVENT_RECOVERED, channel, 40, 20_000, at);
    if (at < 0) error($sformatf("channel %0d: not recovered after the rest arrived", channel));
  end
  wait_traffic_done(400_000);
  wait_passes_done();
  wait_quiet(3000);
  check_model(era_start, core_cycle + 1);
  for (int channel = 0; channel < 2; channel++) begin
    longint unsigned value;
    channel_counter(channel, STAT_CHAN_MALFORMED, value);
    if (value != 1) error($sformatf("channel %0d counted %0d malformed packets", channel, value));
  end
  figure = $sformatf("%0d requests, %0d recovered", model.event_count(EVENT_REQUEST),
                     model.event_count(EVENT_RECOVERED));
endtask

// MEASUREMENTS

task automatic test_throughput();
  longint unsigned overflow = 0;
  longint unsigned buffer_full = 0;
  longint drops;
  int messages;
  int minimum;
  logic [31:0] status;
  watchdog_limit = 4_000_000;
  bring_up(load_directory, "load_full");
  messages = model_messages();
  if ($value$plusargs("messages=%d", minimum) && messages < minimum)
    error($sformatf("the feed carries %0d messages, fewer than the %0d asked for", messages, minimum
          ));
  start_macs();
  count_mac_stalls(1);
  wait_traffic_done(3_000_000, 2000);
  check_model(era_start, core_cycle + 1);
  for (int port = 0; port < PORTS; port++) begin
    longint unsigned value;
    port_counter(port, STAT_PORT_OVERFLOW, value);
    overflow += value;
  end
  for (int channel = 0; channel < 16; channel++) begin
    longint unsigned value;
    channel_counter(channel, STAT_CHAN_BUFFER_FULL, value);
    buffer_full += value;
  end
  reg_read(REG_STATUS, status);
  if (status[31:3] != 0) error($sformatf("REG_STATUS %08h has reserved bits set", status));
  begin
    longint unsigned events_counted;
    wait_cycles(2100);
    read_counter(STAT_EVENTS, events_counted);
    if (events_counted != longint'(event_sink.beats.size()))
      error($sformatf("STAT_EVENTS %0d, the sink took %0d", events_counted,
                      event_sink.beats.size()));
  end
  drops = longint'(overflow + buffer_full) + mac_stalls() + model.events_declared +
      model.sequences_missing;
  if (drops != 0)
    error($sformatf(
          "ingress drops: %0d overflows, %0d buffer-full, %0d stalled cycles, %0d gaps",
          overflow,
          buffer_full,
          mac_stalls(),
          model.events_declared
          ));
  figure = $sformatf("%0d ingress drops over %0d messages (target 0)", drops, messages);
endtask

function automatic int model_messages();
  return model.message_list.size();
endfunction

task automatic test_latency();
  int latency[$];
  int first_latency[$];
  watchdog_limit = 2_000_000;
  trace_clear();
  trace_on = 1;
  bring_up(load_directory, "load_latency");
  start_macs();
  wait_traffic_done(1_500_000, 2000);
  check_model(era_start, core_cycle + 1);
  model.latencies(latency, first_latency);
  print_distribution("all messages", latency);
  print_distribution("first of a packet", first_latency);
  print_distribution("packets decided while an earlier sequence was owed", model.waited_latency);
  print_late_spread();
  print_stage_trace(model.measured, model.measured_latency, 10);
  if (latency.size() == 0) error("no latency sample");
  else if (largest(latency) > 40)
    error($sformatf("latency %0d cycles exceeds 40", largest(latency)));
  figure = $sformatf(
      "max %0d cycles over %0d messages, %0d for first messages (target 40)",
      largest(
          latency
      ),
      latency.size(),
      largest(
          first_latency
      )
  );
endtask

// Where in the run the messages over 40 cycles were written, by thousands of cycles of load
task automatic print_late_spread();
  int spread[longint];
  longint first_ingress = -1;
  foreach (model.message_list[m])
  if (model.message_list[m].ingress >= 0 &&
      (first_ingress < 0 || model.message_list[m].ingress < first_ingress))
    first_ingress = model.message_list[m].ingress;
  foreach (model.over_target[m]) spread[(model.over_target[m].ingress - first_ingress) / 1000]++;
  $display("%s: %0d messages over 40 cycles, by ingress after the first message:", test_name,
           model.over_target.size());
  foreach (spread[thousand])
  $display("  %0d to %0d cycles: %0d", thousand * 1000, thousand * 1000 + 999, spread[thousand]);
endtask

function automatic int largest(int samples[$]);
  int result = -1;
  foreach (samples[i]) if (samples[i] > result) result = samples[i];
  return result;
endfunction

task automatic print_distribution(string title, int samples[$]);
  int histogram[int];
  int sorted[$] = samples;
  if (samples.size() == 0) return;
  sorted.sort();
  foreach (samples[i]) histogram[samples[i]]++;
  $display("%s latency, %s: %0d samples, min %0d, median %0d, 99th %0d, max %0d (target 40)",
           test_name, title, sorted.size(), sorted[0], sorted[sorted.size()/2],
           sorted[(sorted.size()*99)/100], sorted[$]);
  foreach (histogram[value]) $display("  %3d cycles: %0d", value, histogram[value]);
endtask

task automatic test_recovery();
  longint declared_cycle = -1;
  longint last_sweep = -1;
  int sweeps = 0;
  bit sweeping_seen = 0;
  watchdog_limit = 2_000_000;
  bring_up(load_directory, "load_half");
  start_macs();
  fork
    begin
      // The pass of channel 0 must show in CHAN_STATE while it runs
      logic [31:0] state;
      while (declared_cycle < 0 && !macs_done()) begin
        wait_cycles(50);
        foreach (event_sink.beats[e]) begin
          event_t event_beat = event_t'(event_sink.beats[e].data);
          if (event_beat.kind == EVENT_DECLARED && declared_cycle < 0)
            declared_cycle = event_sink.beats[e].valid_cycle;
        end
      end
      repeat (100) begin
        reg_read(channel_register(0, CHAN_STATE), state);
        if (state[2]) sweeping_seen = 1;
        wait_cycles(200);
      end
    end
  join_none
  wait_traffic_done(1_500_000, 2000);
  wait fork;
  wait_passes_done();
  wait_quiet(3000);
  check_model(era_start, core_cycle + 1);
  expect_events(EVENT_DECLARED, 1, "declared");

  // The only pass after the warm-up is the one the gap started
  foreach (record_sink.beats[i]) begin
    record_t record = record_t'(record_sink.beats[i].data);
    if (record.reason == REASON_SWEEP && declared_cycle >= 0 &&
        record_sink.beats[i].valid_cycle >= declared_cycle) begin
      last_sweep = record_sink.beats[i].valid_cycle;
      sweeps++;
    end
  end
  if (declared_cycle < 0) error("no gap was declared");
  if (!sweeping_seen) error("CHAN_STATE.SWEEPING was never read as set after the gap");
  if (last_sweep < 0) error("no sweep record after the gap");
  else if (last_sweep - declared_cycle > 40000)
    error($sformatf("recovery took %0d cycles", last_sweep - declared_cycle));
  if (macs_done_before(last_sweep))
    error("traffic ended before the pass, so the load was not held");
  figure = $sformatf(
      "%0d cycles from the gap event to the last of %0d sweep records (target 40000)",
      last_sweep - declared_cycle,
      sweeps
  );
endtask

function automatic bit macs_done_before(longint cycle);
  for (int port = 0; port < PORTS; port++) begin
    foreach (port_frames[port][index]) begin
      tb_frame frame = port_frames[port][index];
      if (frame.finished && frame.beat_cycle[frame.last_beat()] > cycle) return 0;
    end
  end
  return 1;
endfunction

// TEST SELECTION

function automatic bit late_test_exists(string name);
  return name inside {"top_fcs_early", "top_fcs_mid", "top_fcs_last", "top_rx_reset",
                      "top_core_reset", "top_session_skew", "top_replay_epoch", "top_throughput",
                      "top_latency", "top_recovery"};
endfunction

task automatic run_test(string name);
  case (name)
    "top_one_port": test_one_port();
    "top_chan_state": test_chan_state();
    "top_fill_rehole": test_fill_rehole();
    "top_replay_cut": test_replay_cut();
    "top_four_ports_ab": test_four_ports_ab();
    "top_ab_overlap": test_ab_overlap();
    "top_fill_before_expiry": test_fill_before_expiry();
    "top_gap_replay_off": test_gap_replay_off();
    "top_venue_clear": test_venue_clear();
    "top_sink_held": test_sink_held();
    "top_gap_sink_held": test_gap_sink_held();
    default: begin
      $display("FAIL %s: unknown test", name);
      $fatal(1, "unknown test");
    end
  endcase
endtask

task automatic run_late_test(string name);
  case (name)
    "top_fcs_early": test_fcs("early");
    "top_fcs_mid": test_fcs("mid");
    "top_fcs_last": test_fcs("last");
    "top_rx_reset": test_rx_reset();
    "top_core_reset": test_core_reset();
    "top_session_skew": test_session_skew();
    "top_replay_epoch": test_replay_epoch();
    "top_throughput": test_throughput();
    "top_latency": test_latency();
    "top_recovery": test_recovery();
    default: begin
      $display("FAIL %s: unknown test", name);
      $fatal(1, "unknown test");
    end
  endcase
endtask
