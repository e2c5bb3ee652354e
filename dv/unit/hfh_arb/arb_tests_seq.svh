// Sequencing tests of declarations, expiry and replay reports, included in tb_hfh_arb.

// CYCLE PROBES

// Event of a channel starting at lo, the n-th one, or -1
function automatic int hole_event(input hole_kind_e kind, input int channel, input longint lo,
                                  input int n = 0);
  foreach (u_gap.history[i]) begin
    if (u_gap.history[i].kind == kind && u_gap.history[i].channel == channel &&
        u_gap.history[i].lo == lo) begin
      if (n == 0) return i;
      n--;
    end
  end
  return -1;
endfunction

// Cycle in which the gap model took a hole event, -1 if none
function automatic longint hole_seen(input hole_kind_e kind, input int channel, input longint lo);
  int i;
  i = hole_event(kind, channel, lo);
  return (i < 0) ? -1 : u_gap.history[i].seen;
endfunction

function automatic int count_events(input hole_kind_e kind, input int channel);
  int n;
  n = 0;
  foreach (u_gap.history[i]) begin
    if (u_gap.history[i].kind == kind && u_gap.history[i].channel == channel) n++;
  end
  return n;
endfunction

task automatic wait_hole_open(input int channel, input longint lo, output longint seen);
  longint start;
  start = cycle;
  seen  = -1;
  while (seen < 0 && cycle - start < 200_000) begin
    @(posedge clk);
    seen = hole_seen(HOLE_OPEN, channel, lo);
  end
  if (seen < 0) begin
    $display("wait_hole_open: channel %0d never opened a hole at %0d", channel, lo);
    ledger.errors++;
  end
endtask

// Waits until the engine has taken a header, and returns the cycle
task automatic wait_head(input int port, input int channel, input longint first,
                         output longint taken);
  longint start;
  start = cycle;
  taken = -1;
  while (taken < 0 && cycle - start < 200_000) begin
    @(posedge clk);
    taken = head_taken(port, channel, first);
  end
  if (taken < 0) begin
    $display("wait_head: port %0d never offered channel %0d at %0d", port, channel, first);
    ledger.errors++;
  end
endtask

// A hole [next, high) that a header decision opens: [base, base + 10) is admitted, [base + 20,
// base + 30) is stored as the run above the hole [base + 10, base + 20), and [base + 40, base + 50)
// lies beyond a second break, so it only raises high. B's fill [base + 10, base + 20) reaches the
// run and opens [base + 30, base + 50) in its own decision, which the engine takes in cycle t0.
task automatic open_by_fill(input int channel, input int port_a, input int port_b,
                            input longint base, output longint t0, output int latency);
  longint seen;
  longint pushed;
  send(port_a, channel, 1'b0, 0, base, 10);
  send(port_a, channel, 1'b0, 0, base + 20, 10, 3);
  wait_hole_open(channel, base + 10, seen);
  send(port_a, channel, 1'b0, 0, base + 40, 10, 3);
  while (!g_port[0].u_bfm.idle() || !g_port[1].u_bfm.idle() || !g_port[2].u_bfm.idle() ||
         !g_port[3].u_bfm.idle()) begin
    @(posedge clk);
  end
  repeat (40) @(posedge clk);
  wait_config();
  pushed = cycle;
  send(port_b, channel, 1'b1, 0, base + 10, 10);
  wait_head(port_b, channel, base + 10, t0);
  latency = int'(t0 - pushed);
  wait_hole_open(channel, base + 30, seen);
endtask

// EXACT EXPIRY
// A fill decided in cycle t0 + W - 1 fills silently, one decided in cycle t0 + W finds the hole
// declared. The gap model declares late, so the engine's own expiry check decides.
task automatic arb_window_edge();
  int     channels[$] = '{25};
  int     window;
  int     errors;
  int     latency;
  longint t0;
  longint landed;
  int     offsets [3];
  window  = 301;
  errors  = 0;
  offsets = '{40, window - 1, window};
  foreach (offsets[trial]) begin
    int     offset;
    int     measured;
    int     open_event;
    longint pushed;
    offset = offsets[trial];
    reset_dut();
    u_gap.extra_delay = 64;
    configure(25, 0, ARB_FIRST, window, 56);
    ledger.note_sent(25, 0, 100, 150);
    open_by_fill(25, 0, 2, 100, t0, measured);
    if (trial == 0) latency = measured;
    open_event = hole_event(HOLE_OPEN, 25, 130);
    if (open_event >= 0) begin
      $display(
          "arb_window_edge: hole [130, %0d) opened by the header taken in cycle %0d after reset, hole_id %0d",
          u_gap.history[open_event].hi, t0 - reset_cycle, u_gap.history[open_event].hole_id);
    end

    // Aim the second fill's header at t0 + offset
    while (cycle < t0 + offset - latency) @(posedge clk);
    send(2, 25, 1'b1, 0, 130, 10);
    wait_head(2, 25, 130, landed);
    drain();
    if (landed != t0 + offset) begin
      $display("arb_window_edge: fill taken at t0 + %0d, aimed at t0 + %0d", landed - t0, offset);
      errors++;
    end else if (offset < window) begin
      if (hole_event(HOLE_DECLARED, 25, 130) >= 0 || merged_at(25, ORIGIN_B, 130) < 0) begin
        $display("arb_window_edge: fill at t0 + %0d with W = %0d did not fill silently", offset,
                 window);
        errors++;
      end
    end else if (hole_event(HOLE_DECLARED, 25, 130) < 0 || merged_at(25, ORIGIN_B, 130) >= 0) begin
      $display("arb_window_edge: fill at t0 + W did not find the hole declared");
      errors++;
    end
    errors += ledger.check(25, 0) + ledger.errors;
    ledger.errors = 0;
  end
  finish_test("arb_window_edge", channels, errors);
endtask

// STALE DECLARATIONS
// The hole [110,120) is filled in the cycles around its expiry, and the fill reaches the buffered
// run, so [130,150) opens in the same operation. The gap model sends the command for the old hole
// at the old deadline whatever happened to it, as hfh_gap does when the fill's event reaches it
// late. That command must not declare the new hole, which waits its own full window.
task automatic arb_declare_stale();
  int     channels      [$] = '{28};
  int     window;
  int     errors;
  int     wins;
  int     losses;
  int     stale_answers;
  int     latency;
  longint name_offset;
  longint seen;
  window        = 301;
  errors        = 0;
  wins          = 0;
  losses        = 0;
  stale_answers = 0;
  latency       = 0;
  name_offset   = 0;
  for (int trial = 0; trial < 11; trial++) begin
    int     open_event;
    int     declared_event;
    longint t0;
    longint landed;
    reset_dut();
    u_gap.keep_stale = 1;
    configure(28, 0, ARB_FIRST, window, 56);
    ledger.note_sent(28, 0, 100, 150);
    send(0, 28, 1'b0, 0, 100, 10);
    send(0, 28, 1'b0, 0, 120, 10, 3);
    wait_hole_open(28, 110, seen);
    send(0, 28, 1'b0, 0, 140, 10, 3);

    // The first trial fills well inside the window. Its fill opens [130,150) in its own
    // decision, which gives port 2's header latency and the offset of a hole's name from the
    // cycle its operation was taken.
    if (trial == 0) begin
      longint pushed;
      longint taken;
      while (cycle < seen + 100) @(posedge clk);
      pushed = cycle;
      send(2, 28, 1'b1, 0, 110, 10);
      wait_head(2, 28, 110, taken);
      latency = int'(taken - pushed);
      drain();
      open_event = hole_event(HOLE_OPEN, 28, 130);
      if (open_event >= 0) begin
        name_offset = longint'(u_gap.history[open_event].hole_id) - (taken - reset_cycle);
      end
      void'(ledger.check(28, 1));
      ledger.errors = 0;
      continue;
    end

    // The hole [110,120) was named by an end operation taken in cycle t0
    t0 = reset_cycle + longint'(u_gap.history[hole_event(HOLE_OPEN, 28, 110)].hole_id) -
        name_offset;
    while (cycle < t0 + window - latency - 6 + trial) @(posedge clk);
    send(2, 28, 1'b1, 0, 110, 10);
    wait_head(2, 28, 110, landed);
    drain();
    $display("arb_declare_stale: trial %0d, fill taken at t0 + %0d, W = %0d, filled %0d", trial,
             landed - t0, window, hole_event(HOLE_FILLED, 28, 110) >= 0);
    if ((landed - t0 < window) != (hole_event(HOLE_FILLED, 28, 110) >= 0)) begin
      $display("arb_declare_stale: trial %0d, the fill's outcome does not follow its cycle", trial);
      errors++;
    end

    if (hole_event(HOLE_FILLED, 28, 110) >= 0 || merged_at(28, ORIGIN_B, 110) >= 0) wins++;
    else losses++;
    stale_answers += u_gap.events_seen.exists(HOLE_NONE) ? u_gap.events_seen[HOLE_NONE] : 0;
    open_event     = hole_event(HOLE_OPEN, 28, 130);
    declared_event = hole_event(HOLE_DECLARED, 28, 130);
    if (open_event < 0 || declared_event < 0) begin
      $display("arb_declare_stale: trial %0d, hole [130,150) open event %0d, declared event %0d",
               trial, open_event, declared_event);
      errors++;
    end else if (u_gap.history[declared_event].seen < u_gap.history[open_event].seen + window) begin
      $display(
          "arb_declare_stale: trial %0d, hole [130,150) opened at %0d declared after %0d cycles",
          trial, u_gap.history[open_event].seen,
          u_gap.history[declared_event].seen - u_gap.history[open_event].seen);
      errors++;
    end
    errors += ledger.check(28, 0) + ledger.errors;
    ledger.errors = 0;
  end
  $display("arb_declare_stale: %0d fills won, %0d lost, %0d commands found no hole", wins, losses,
           stale_answers);
  if (wins == 0 || losses == 0 || stale_answers == 0) begin
    $display("arb_declare_stale: the race around the expiry was not made");
    errors++;
  end
  finish_test("arb_declare_stale", channels, errors);
endtask

// EXPIRY OF MANY CHANNELS IN ONE CYCLE
// Every channel opens the hole [123,143) by a fill's decision, and the windows are then set so
// that all of them expire in cycle T. The gap model offers the declarations one at a time from T
// on, so most arrive well after T. In round r, channel 9r is filled in T - 1 and channel
// 9r + 34 in T + 1, and each outcome must follow the fill's own decision cycle against T.
longint opened_at[64];

task automatic open_every_hole(output longint expiry, output int latency);
  longint seen;
  longint pushed;
  reset_dut();
  for (int c = 0; c < 64; c++) begin
    configure(c, 0, ARB_FIRST, 60000, 56);
    ledger.note_sent(c, 0, 90, 143);
  end
  for (int c = 0; c < 64; c++) send(c % 4, c, 1'b0, 0, 90, 13);
  drain();

  // Sixteen channels at a time, so that their runs fit in the buffer
  expiry = 0;
  for (int batch = 0; batch < 4; batch++) begin
    for (int c = 16 * batch; c < 16 * batch + 16; c++) send(c % 4, c, 1'b0, 0, 113, 10);
    for (int c = 16 * batch; c < 16 * batch + 16; c++) wait_hole_open(c, 103, seen);
    for (int c = 16 * batch; c < 16 * batch + 16; c++) send(c % 4, c, 1'b0, 0, 133, 10);
    wait_ports_idle();
    repeat (40) @(posedge clk);
    wait_config();
    pushed = cycle;
    for (int c = 16 * batch; c < 16 * batch + 16; c++) send(1 + 2 * (c % 2), c, 1'b1, 0, 103, 10);
    for (int c = 16 * batch; c < 16 * batch + 16; c++) begin
      wait_head(1 + 2 * (c % 2), c, 103, opened_at[c]);
      if (opened_at[c] > expiry) expiry = opened_at[c];
    end
    latency = int'(opened_at[16*batch] - pushed);
    for (int c = 16 * batch; c < 16 * batch + 16; c++) wait_hole_open(c, 123, seen);
  end
  expiry += 300;
  for (int c = 0; c < 64; c++) begin
    chan_cfg[c].wait_window = 16'(expiry - opened_at[c]);
  end
  wait_config();
  for (int c = 0; c < 64; c++) begin
    u_gap.set_deadline(c, expiry);
  end
endtask

task automatic aim_fill(input int port, input int channel, input longint target, input int latency);
  while (cycle < target - latency) @(posedge clk);
  send(port, channel, 1'b1, 0, 123, 10);
endtask

task automatic arb_expiry_all_channels();
  int     channels          [$];
  int     latency           [2];
  longint expiry;
  int     errors;
  int     late_declarations;
  errors = 0;
  late_declarations = 0;
  for (int c = 0; c < 64; c++) channels.push_back(c);

  for (int round = 0; round < 8; round++) begin
    int     early;
    int     late;
    int     measured;
    longint last_declared;
    early = 9 * round;
    late  = (9 * round + 34) % 64;
    open_every_hole(expiry, measured);

    // The fill latency of ports 1 and 3 with the engine idle, from the openings
    latency[0] = measured;
    latency[1] = measured;
    fork
      aim_fill(1, early, expiry - 1, latency[0]);
      aim_fill(3, late, expiry + 1, latency[1]);
    join
    drain();
    if (head_taken(1, early, 123) != expiry - 1 || head_taken(3, late, 123) != expiry + 1) begin
      $display("arb_expiry_all_channels: round %0d fills taken at T %0d and T %0d", round,
               head_taken(1, early, 123) - expiry, head_taken(3, late, 123) - expiry);
      errors++;
    end
    last_declared = 0;
    for (int c = 0; c < 64; c++) begin
      int declared;
      bit fill_wins;
      declared  = hole_event(HOLE_DECLARED, c, 123);
      fill_wins = (c == early);
      if ((declared < 0) != fill_wins || (merged_at(c, ORIGIN_B, 123) >= 0) != fill_wins) begin
        $display("arb_expiry_all_channels: round %0d channel %0d: declared %0d, fill merged %0d",
                 round, c, declared >= 0, merged_at(c, ORIGIN_B, 123) >= 0);
        errors++;
      end
      if (declared >= 0) begin
        if (u_gap.history[declared].seen < expiry) begin
          $display("arb_expiry_all_channels: round %0d channel %0d declared at T %0d", round, c,
                   u_gap.history[declared].seen - expiry);
          errors++;
        end
        if (u_gap.history[declared].seen > last_declared) begin
          last_declared = u_gap.history[declared].seen;
        end
      end
      errors += ledger.check(c, 0);
    end
    if (last_declared > expiry + 8) late_declarations++;
    errors += ledger.errors;
    ledger.errors = 0;
  end
  if (late_declarations == 0) begin
    $display("arb_expiry_all_channels: no declaration came late, so the race was not made");
    errors++;
  end
  finish_test("arb_expiry_all_channels", channels, errors);
endtask

// REPLAY PACKETS CUT SHORT
// [50,80) is lost on both lines and replayed in four packets: one truncated after four
// messages, one with a bad length in its third message, one whole, and one truncated inside its
// first message. Each packet cut short reaches hfh_gap as [k, e) of its admitted part.
task automatic push_cut_replay(input int channel, input longint first, input int cut,
                               input int bad_message, input int skip = 0, input int keep = 10);
  Frame         f;
  replay_desc_t d;
  f = make_frame(channel, 1'b0, 0, first - skip, skip + keep);
  f.cut_bytes = cut;
  if (bad_message >= 0) begin
    // A length field of 0xFFFF gives a length of 1, short of the field itself
    f.payload[20+24*bad_message]   = 8'hFF;
    f.payload[20+24*bad_message+1] = 8'hFF;
  end
  d = '{
      channel: chan_t'(channel),
      epoch: 1'b1,
      first_seq: seq_t'(first),
      skip: 16'(skip),
      count: 16'(keep),
      stamp: time_t'(cycle),
      key_kind: KEY_LOCATE,
      template_id: tmpl_t'(template_kind[channel]),
      default: '0
  };
  u_replay_bfm.push_replay(f, d);
endtask

task automatic arb_replay_cut();
  int     channels[$] = '{29};
  int     errors;
  int     cuts;
  longint expected[3]         [2];
  errors = 0;
  reset_dut();
  configure(29, 0, ARB_FIRST, 300, 56);
  ledger.note_sent(29, 0, 0, 100);
  for (longint s = 0; s < 100; s += 10) begin
    if (s < 50 || s >= 80) begin
      send(0, 29, 1'b0, 0, s, 10, 2);
      send(2, 29, 1'b1, 0, s, 10, 5);
    end
  end
  drain();
  push_cut_replay(29, 50, 20 + 24 * 4 + 10, -1);
  push_cut_replay(29, 60, 0, 2);
  push_cut_replay(29, 70, 0, -1);
  drain();
  push_cut_replay(29, 54, 20 + 10, -1);
  drain();
  expected = '{'{54, 60}, '{62, 70}, '{54, 64}};
  cuts = 0;
  foreach (u_gap.history[i]) begin
    if (u_gap.history[i].kind == HOLE_REPLAY && u_gap.history[i].channel == 29) begin
      if (cuts > 2 || u_gap.history[i].lo != expected[cuts][0] ||
          u_gap.history[i].hi != expected[cuts][1]) begin
        $display("arb_replay_cut: cut %0d reported [%0d, %0d)", cuts, u_gap.history[i].lo,
                 u_gap.history[i].hi);
        errors++;
      end
      cuts++;
    end
  end
  if (cuts != 3 || u_split.replay_reports != 3) begin
    $display("arb_replay_cut: %0d cut packets reported by hfh_split and %0d passed on, expected 3",
             u_split.replay_reports, cuts);
    errors++;
  end
  for (longint s = 50; s < 80; s++) begin
    bit should;
    should = (s >= 50 && s < 54) || (s >= 60 && s < 62) || (s >= 70);
    if (u_split.replay_seen[29].exists(s) != should) begin
      $display("arb_replay_cut: sequence %0d replayed %0d", s, u_split.replay_seen[29].exists(s));
      errors++;
    end
  end
  if (chan_stat(29, STAT_CHAN_MALFORMED) != 3) begin
    $display("arb_replay_cut: %0d malformed packets counted, expected 3", chan_stat(
             29, STAT_CHAN_MALFORMED));
    errors++;
  end
  finish_test("arb_replay_cut", channels, errors);
endtask

task automatic run_seq_tests(input string only);
  if (only == "" || only == "arb_declare_stale") arb_declare_stale();
  if (only == "" || only == "arb_expiry_all_channels") arb_expiry_all_channels();
  if (only == "" || only == "arb_replay_cut") arb_replay_cut();
endtask
