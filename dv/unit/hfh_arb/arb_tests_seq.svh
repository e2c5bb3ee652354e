// Sequencing tests of declarations, expiry and replay reports, included in tb_hfh_arb.

// CYCLE PROBES

// Cycle in which the gap model saw a hole event of a channel take effect, -1 if none
function automatic longint hole_seen(input hole_kind_e kind, input int channel, input longint lo);
  foreach (u_gap.history[i]) begin
    if (u_gap.history[i].kind == kind && u_gap.history[i].channel == channel &&
        u_gap.history[i].lo == lo) begin
      return u_gap.history[i].t0;
    end
  end
  return -1;
endfunction

// Waits for a hole to open and returns the cycle it took effect
task automatic wait_hole_open(input int channel, input longint lo, output longint t0);
  t0 = -1;
  while (t0 < 0) begin
    @(posedge clk);
    t0 = hole_seen(HOLE_OPEN, channel, lo);
  end
endtask

// STALE DECLARATIONS
// The hole [110,120) is filled in the cycles around its deadline, and the fill reaches the
// buffered run, so the break [130,140) behind it opens a new hole in the same operation. The
// gap model offers its command for the old hole at the old deadline whatever the fill did, as
// hfh_gap does when the fill's event reaches it late. That command must not declare the new
// hole, which waits its own full window.
task automatic arb_declare_stale();
  int     channels[$] = '{28};
  int     window;
  int     errors;
  int     latency;
  longint t0;
  longint t1;
  longint target;
  longint landed;
  longint declared;
  window     = 301;
  errors     = 0;
  latency    = -1;
  length_min = 24;
  length_max = 24;
  for (int trial = 0; trial < 6; trial++) begin
    int offset;
    offset = window - 4 + trial;
    reset_dut();
    configure(28, 0, ARB_FIRST, window, 56);
    ledger.note_sent(28, 0, 100, 150);
    send(0, 28, 1'b0, 0, 100, 10);
    send(0, 28, 1'b0, 0, 120, 10, 3);
    send(0, 28, 1'b0, 0, 140, 10, 3);
    wait_hole_open(28, 110, t0);

    // The first trial measures the decision latency of an idle engine and aims with it
    target = (latency < 0) ? t0 + 20 : t0 + offset - latency;
    while (cycle < target) @(posedge clk);
    decide_seq = 110;
    decide_at  = -1;
    send(2, 28, 1'b1, 0, 110, 10);
    target = cycle;
    while (decide_at < 0) @(posedge clk);
    landed = decide_at;
    if (latency < 0) begin
      latency = int'(landed - target);
      drain();
      void'(ledger.check(28, 1));
      ledger.errors = 0;
      continue;
    end
    drain();
    if (landed != t0 + offset) begin
      $display("arb_declare_stale: fill took effect at t0 + %0d, aimed at t0 + %0d", landed - t0,
               offset);
      errors++;
    end

    // The new hole opens in the operation that fills or declares the old one
    t1 = hole_seen(HOLE_OPEN, 28, 130);
    declared = hole_seen(HOLE_DECLARED, 28, 130);
    if (t1 < 0 || declared < 0) begin
      $display("arb_declare_stale: offset %0d, hole [130,140) opened at %0d, declared at %0d",
               offset, t1, declared);
      errors++;
    end else if (declared < t1 + window) begin
      $display("arb_declare_stale: offset %0d, hole [130,140) opened at %0d declared after %0d cycles",
               offset, t1, declared - t1);
      errors++;
    end
    if ((offset < window) != (hole_seen(HOLE_FILLED, 28, 110) >= 0) ||
        (offset >= window) != (hole_seen(HOLE_DECLARED, 28, 110) >= 0)) begin
      $display("arb_declare_stale: fill at t0 + %0d with a window of %0d gave the wrong outcome",
               offset, window);
      errors++;
    end
    errors += ledger.check(28, 0) + ledger.errors;
    ledger.errors = 0;
  end
  finish_test("arb_declare_stale", channels, errors);
endtask

// EXPIRY OF EVERY CHANNEL IN ONE CYCLE
// Every channel of the build opens the hole [101,102) with a heartbeat, so that no buffer page
// is needed to hold it, and once the openings are known each
// window is set so that all of them expire in cycle T, which stands for a run in which the
// windows were chosen that way in advance. The gap model offers the declarations one at a time,
// so most arrive well after T. In round r, channel r is filled in T - 1 and channel r + 32 in
// T + 1. Each outcome must follow the fill's own decision cycle against T.
longint fill_at[64];

always @(posedge clk) begin
  if (rst_n && u_dut.u_engine.e3_valid && u_dut.u_engine.e3_op.op == hfh_arb_pkg::OP_DECIDE &&
      u_dut.u_engine.e3_op.line) begin
    fill_at[u_dut.u_engine.e3_op.channel] <= cycle;
  end
end

task automatic open_every_hole(output longint expiry);
  longint opened;
  reset_dut();
  for (int c = 0; c < 64; c++) begin
    configure(c, 0, ARB_FIRST, 5000, 56);
    ledger.note_sent(c, 0, 100, 102);
    fill_at[c] = -1;
  end
  for (int c = 0; c < 64; c++) send(c % 4, c, 1'b0, 0, 100, 1);
  for (int c = 0; c < 64; c++) send(c % 4, c, 1'b0, 0, 102, 0);
  expiry = 0;
  for (int c = 0; c < 64; c++) begin
    wait_hole_open(c, 101, opened);
    if (opened > expiry) expiry = opened;
  end
  expiry += 200;
  for (int c = 0; c < 64; c++) begin
    chan_cfg[c].wait_window = 16'(expiry - hole_seen(HOLE_OPEN, c, 101));
    u_gap.deadline[c] = expiry;
  end
  wait_config();
endtask

task automatic aim_fill(input int port, input int channel, input longint target,
                        input int latency);
  while (cycle < target - latency) @(posedge clk);
  send(port, channel, 1'b1, 0, 101, 1);
endtask

task automatic arb_expiry_all_channels();
  int     channels          [$];
  int     latency           [2];
  longint expiry;
  longint last_declared;
  int     errors;
  int     late_declarations;
  errors = 0;
  late_declarations = 0;
  length_min = 24;
  length_max = 24;
  for (int c = 0; c < 64; c++) channels.push_back(c);

  // The fill latency of ports 1 and 3 with the engine idle
  open_every_hole(expiry);
  for (int k = 0; k < 2; k++) begin
    longint sent;
    sent = cycle;
    send(1 + 2 * k, 32 * k, 1'b1, 0, 101, 1);
    while (fill_at[32*k] < 0) @(posedge clk);
    latency[k] = int'(fill_at[32*k] - sent);
    repeat (20) @(posedge clk);
  end

  for (int round = 0; round < 64; round++) begin
    int early_channel;
    int late_channel;
    early_channel = round;
    late_channel  = (round + 32) % 64;
    open_every_hole(expiry);
    fork
      aim_fill(1, early_channel, expiry - 1, latency[0]);
      aim_fill(3, late_channel, expiry + 1, latency[1]);
    join
    drain();
    if (fill_at[early_channel] != expiry - 1 || fill_at[late_channel] != expiry + 1) begin
      $display("arb_expiry_all_channels: round %0d fills took effect at T %0d and T %0d", round,
               fill_at[early_channel] - expiry, fill_at[late_channel] - expiry);
      errors++;
    end
    last_declared = 0;
    for (int c = 0; c < 64; c++) begin
      longint filled;
      longint declared;
      bit     fill_wins;
      filled    = hole_seen(HOLE_FILLED, c, 101);
      declared  = hole_seen(HOLE_DECLARED, c, 101);
      fill_wins = (fill_at[c] >= 0) && (fill_at[c] < expiry);
      if ((filled >= 0) != fill_wins || (declared >= 0) == fill_wins) begin
        $display("arb_expiry_all_channels: round %0d channel %0d fill at T %0d: filled %0d declared %0d",
                 round, c, fill_at[c] - expiry, filled, declared);
        errors++;
      end
      if (declared > last_declared) last_declared = declared;
      errors += ledger.check(c, 0);
    end
    if (last_declared > expiry + 1) late_declarations++;
    errors += ledger.errors;
    ledger.errors = 0;
  end
  if (late_declarations == 0) begin
    $display("arb_expiry_all_channels: no declaration came after T + 1, so the race was not made");
    errors++;
  end
  finish_test("arb_expiry_all_channels", channels, errors);
endtask

// REPLAY PACKETS CUT SHORT
// [50,80) is lost on both lines and replayed in four packets: one truncated after four
// messages, one with a bad length in its third message, one whole, and one truncated inside its
// first message. Each packet cut short reports [k, e) of its admitted part to hfh_gap, and only
// the whole one reports that it reached hfh_split complete.
int replay_done_seen[64];

always @(posedge clk) begin
  if (rst_n && u_dut.replay_done_valid) begin
    replay_done_seen[u_dut.replay_done_channel]++;
  end
end

task automatic push_cut_replay(input longint first, input int cut, input int bad_message);
  Frame         f;
  replay_desc_t d;
  f = make_frame(29, 1'b0, 0, first, 10);
  f.cut_bytes = cut;
  if (bad_message >= 0) begin
    // A length field of 0xFFFF gives a length of 1, short of the field itself
    f.payload[20+24*bad_message]   = 8'hFF;
    f.payload[20+24*bad_message+1] = 8'hFF;
  end
  d = '{channel: chan_t'(29), epoch: 1'b1, first_seq: seq_t'(first), count: 16'd10,
        stamp: time_t'(cycle), key_kind: KEY_LOCATE, default: '0};
  u_replay_bfm.push_replay(f, d);
endtask

task automatic arb_replay_cut();
  int     channels[$] = '{29};
  int     errors;
  int     cuts;
  longint expected[3][2];
  errors = 0;
  length_min = 24;
  length_max = 24;
  reset_dut();
  for (int c = 0; c < 64; c++) replay_done_seen[c] = 0;
  configure(29, 0, ARB_FIRST, 300, 56);
  ledger.note_sent(29, 0, 0, 100);
  for (longint s = 0; s < 100; s += 10) begin
    if (s < 50 || s >= 80) begin
      send(0, 29, 1'b0, 0, s, 10, 2);
      send(2, 29, 1'b1, 0, s, 10, 5);
    end
  end
  drain();
  push_cut_replay(50, 20 + 24 * 4 + 10, -1);
  push_cut_replay(60, 0, 2);
  push_cut_replay(70, 0, -1);
  drain();
  push_cut_replay(54, 20 + 10, -1);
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
  if (cuts != 3) begin
    $display("arb_replay_cut: %0d cut packets reported, expected 3", cuts);
    errors++;
  end
  if (replay_done_seen[29] != 1) begin
    $display("arb_replay_cut: %0d packets reported whole, expected 1", replay_done_seen[29]);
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
    $display("arb_replay_cut: %0d malformed packets counted, expected 3",
             chan_stat(29, STAT_CHAN_MALFORMED));
    errors++;
  end
  finish_test("arb_replay_cut", channels, errors);
endtask

task automatic run_seq_tests(input string only);
  if (only == "" || only == "arb_declare_stale") arb_declare_stale();
  if (only == "" || only == "arb_expiry_all_channels") arb_expiry_all_channels();
  if (only == "" || only == "arb_replay_cut") arb_replay_cut();
endtask
