// Directed and random tests, included in tb_hfh_arb.

// One line, one channel, in order
task automatic arb_in_order();
  int channels[$] = '{1};
  reset_dut();
  configure(1, 0, ARB_FIRST, 400, 56);
  ledger.note_sent(1, 0, 100, 400);
  send_stream(0, 1, 1'b0, 0, 100, 400, 1, 4);
  drain();
  finish_test("arb_in_order", channels);
endtask

// Both lines with the same packets, B behind: B is all duplicates
task automatic arb_duplicates();
  int channels[$] = '{2};
  reset_dut();
  configure(2, 0, ARB_FIRST, 400, 56);
  ledger.note_sent(2, 0, 1000, 1300);
  for (longint s = 1000; s < 1300; s += 3) begin
    send(0, 2, 1'b0, 0, s, 3);
    send(2, 2, 1'b1, 0, s, 3, 2);
  end
  drain();
  finish_test("arb_duplicates", channels);
endtask

// A and B packetized differently, overlapping ranges: every packet is trimmed
task automatic arb_trim_overlap();
  int channels[$] = '{3, 4, 5};
  reset_dut();
  for (int k = 0; k < 3; k++) begin
    configure(3 + k, k, ARB_FIRST, 2000, 56);
    ledger.note_sent(3 + k, 0, 500, 800);
  end
  length_min = 10;
  length_max = 40;
  fork
    begin
      for (int k = 0; k < 3; k++) begin
        send_stream(0, 3 + k, 1'b0, 0, 500, 800, 5, 9, 0, 0, 2);
      end
    end
    begin
      for (int k = 0; k < 3; k++) begin
        send_stream(2, 3 + k, 1'b1, 0, 500, 800, 2, 13, 0, 0, 2);
      end
    end
  join
  drain();
  for (int k = 0; k < 3; k++) begin
    if (chan_stat(3 + k, STAT_CHAN_GAPS) != 0) begin
      $display("arb_trim_overlap: channel %0d declared %0d gaps with one line complete", 3 + k,
               chan_stat(3 + k, STAT_CHAN_GAPS));
      ledger.errors++;
    end
  end
  finish_test("arb_trim_overlap", channels);
endtask

// Review finding 1: next = 100, A's [110,120) and [120,130) buffered in a hole, then B's
// [100,110) fills it and must reach decode ahead of them.
task automatic arb_fill_ahead_of_buffer();
  int channels[$] = '{7};
  reset_dut();
  configure(7, 0, ARB_FIRST, 3000, 56);
  ledger.note_sent(7, 0, 90, 140);
  send(0, 7, 1'b0, 0, 90, 10);
  send(0, 7, 1'b0, 0, 110, 10, 5);
  send(0, 7, 1'b0, 0, 120, 10);
  send(0, 7, 1'b0, 0, 130, 10);
  send(2, 7, 1'b1, 0, 100, 10, 400);
  drain();
  if (chan_stat(7, STAT_CHAN_GAPS) != 0) begin
    $display("arb_fill_ahead_of_buffer: a gap was declared");
    ledger.errors++;
  end
  finish_test("arb_fill_ahead_of_buffer", channels);
endtask

// Both lines lose the same packets: the ranges are declared after the window, the buffered
// run is released after the token, and a second break waits for the first hole.
task automatic arb_loss_both_lines();
  int channels[$] = '{8, 9};
  reset_dut();
  configure(8, 0, ARB_FIRST, 300, 56);
  configure(9, 1, ARB_FIRST, 300, 56);
  length_min = 12;
  length_max = 30;
  for (int c = 8; c <= 9; c++) begin
    ledger.note_sent(c, 0, 0, 200);
    for (longint s = 0; s < 200; s += 5) begin
      if (s == 40 || s == 55 || s == 120) begin
        continue;
      end
      send(0, c, 1'b0, 0, s, 5, 1);
      send(2, c, 1'b1, 0, s, 5, 3);
    end
  end
  drain();
  finish_test("arb_loss_both_lines", channels);
endtask

// Heartbeats reveal a hole with nothing buffered, and in-sequence heartbeats do nothing
task automatic arb_heartbeat();
  int channels[$] = '{10};
  reset_dut();
  configure(10, 0, ARB_FIRST, 200, 56);
  ledger.note_sent(10, 0, 50, 90);
  send(0, 10, 1'b0, 0, 50, 10);
  send(0, 10, 1'b0, 0, 60, 0, 20);
  send(0, 10, 1'b0, 0, 70, 0, 20);
  send(2, 10, 1'b1, 0, 60, 0, 20);
  send(0, 10, 1'b0, 0, 70, 10, 600);
  send(0, 10, 1'b0, 0, 80, 10, 10);
  drain();
  if (chan_stat(10, STAT_CHAN_GAPS) != 1) begin
    $display("arb_heartbeat: %0d gaps declared, expected 1", chan_stat(10, STAT_CHAN_GAPS));
    ledger.errors++;
  end
  finish_test("arb_heartbeat", channels);
endtask

// Review finding 5: A moves to a new session while B, far behind, still sends the old one.
// B's old-session packets are duplicates and never toggle the session back. A lost its last
// old-session packet, so B's copy of it is reported as part of the old session.
task automatic arb_session_skew();
  int channels[$] = '{11, 12};
  reset_dut();
  for (int c = 11; c <= 12; c++) begin
    configure(c, c - 11, ARB_FIRST, 3000, 56);
    ledger.note_sent(c, 0, 1, 61);
    ledger.note_sent(c, 1, 1, 61);
    // A: session 0 without its last packet, then session 1
    for (longint s = 1; s < 56; s += 5) send(0, c, 1'b0, 0, s, 5, 2);
    for (longint s = 1; s < 61; s += 6) send(0, c, 1'b0, 1, s, 6, 2);
    // B, far behind: all of session 0 and session 1
    for (longint s = 1; s < 61; s += 4) send(2, c, 1'b1, 0, s, 4, (s == 1) ? 900 : 4);
    for (longint s = 1; s < 61; s += 3) send(2, c, 1'b1, 1, s, 3, 4);
  end
  drain();
  for (int c = 11; c <= 12; c++) begin
    if (chan_stat(c, STAT_CHAN_SESSIONS) != 2) begin
      $display("arb_session_skew: channel %0d counted %0d session changes, expected 2", c,
               chan_stat(c, STAT_CHAN_SESSIONS));
      ledger.errors++;
    end
    // The first session starts without a token
    if (u_split.tokens[c][TOKEN_SESSION] != 1) begin
      $display("arb_session_skew: channel %0d sent %0d session tokens", c,
               u_split.tokens[c][TOKEN_SESSION]);
      ledger.errors++;
    end
  end
  finish_test("arb_session_skew", channels);
endtask

// P2, first branch: A's packet aborts after some messages with nothing admitted after it, so
// its rest becomes the hole again and B fills it within the window.
task automatic arb_late_abort_rehole();
  int channels[$] = '{17};
  reset_dut();
  configure(17, 0, ARB_FIRST, 4000, 56);
  ledger.note_sent(17, 0, 100, 130);
  send(0, 17, 1'b0, 0, 100, 10);
  send(0, 17, 1'b0, 0, 110, 10, 4, 1'b1, 20 + 24 * 4 + 5);
  send(2, 17, 1'b1, 0, 100, 10, 600);
  send(2, 17, 1'b1, 0, 110, 10, 1);
  send(2, 17, 1'b1, 0, 120, 10, 1);
  drain();
  if (u_gap.events_seen[HOLE_ABORT] != 1 || u_split.tokens[17][TOKEN_ABORT] != 1 || chan_stat(
          17, STAT_CHAN_GAPS
      ) != 0 || chan_stat(
          17, STAT_CHAN_ABORTS
      ) != 1) begin
    $display("arb_late_abort_rehole: aborts %0d tokens %0d gaps %0d", u_gap.events_seen[HOLE_ABORT],
             u_split.tokens[17][TOKEN_ABORT], chan_stat(17, STAT_CHAN_GAPS));
    ledger.errors++;
  end
  finish_test("arb_late_abort_rehole", channels);
endtask

// P2, first branch with no other line to fill: the rest of the aborted packet is a hole again
// and is declared when its window runs out.
task automatic arb_late_abort_expiry();
  int channels[$] = '{18};
  reset_dut();
  configure(18, 0, ARB_FIRST, 4000, 56);
  ledger.note_sent(18, 0, 100, 130);
  send(0, 18, 1'b0, 0, 100, 10);
  send(0, 18, 1'b0, 0, 110, 20, 4, 1'b1, 20 + 24 * 14 + 5);
  send(2, 18, 1'b1, 0, 130, 0, 40);
  send(2, 18, 1'b1, 0, 130, 0, 2000);
  drain();
  // The heartbeats told the block about 130; now B's packet past the abort is admitted late
  if (u_gap.events_seen[HOLE_ABORT] != 1 || u_split.tokens[18][TOKEN_ABORT] != 1) begin
    $display("arb_late_abort_expiry: aborts %0d tokens %0d", u_gap.events_seen[HOLE_ABORT],
             u_split.tokens[18][TOKEN_ABORT]);
    ledger.errors++;
  end
  finish_test("arb_late_abort_expiry", channels);
endtask

// P2 with something admitted after the aborted packet: a second port's packet is decided
// while the first is still streaming, so the rest is declared at once. B starts after A's
// first packet has ended, since a packet decided during that cut-through start would admit the
// whole range ahead of A's second packet.
task automatic arb_late_abort_overtaken();
  int channels[$] = '{19};
  reset_dut();
  configure(19, 0, ARB_FIRST, 4000, 56);
  ledger.note_sent(19, 0, 200, 260);
  send(0, 19, 1'b0, 0, 200, 10);
  send(0, 19, 1'b0, 0, 210, 30, 30, 1'b1, 20 + 24 * 20 + 3);
  send(2, 19, 1'b1, 0, 200, 40, 100);
  send(2, 19, 1'b1, 0, 240, 20, 0);
  drain();
  if (u_gap.events_seen[HOLE_ABORT] != 1) begin
    $display("arb_late_abort_overtaken: %0d abort events", u_gap.events_seen[HOLE_ABORT]);
    ledger.errors++;
  end
  finish_test("arb_late_abort_overtaken", channels);
endtask

// P1: a corrupt session field and a corrupt sequence, both in frames with an FCS error, change
// nothing: no session change, no hole.
task automatic arb_corrupt_session();
  int channels[$] = '{21};
  reset_dut();
  configure(21, 0, ARB_FIRST, 400, 56);
  ledger.note_sent(21, 0, 10, 70);
  send(0, 21, 1'b0, 0, 10, 10);
  send(0, 21, 1'b0, -1, 20, 10, 3, 1'b1, 0);
  send(0, 21, 1'b0, 0, 5000, 10, 3, 1'b1, 0);
  send(0, 21, 1'b0, 0, 20, 10, 3);
  send(0, 21, 1'b0, 0, 30, 40, 3);
  drain();
  if (chan_stat(
          21, STAT_CHAN_SESSIONS
      ) != 1 || chan_stat(
          21, STAT_CHAN_GAPS
      ) != 0 || u_gap.events_seen[HOLE_OPEN] != 0) begin
    $display("arb_corrupt_session: sessions %0d gaps %0d opens %0d", chan_stat(
             21, STAT_CHAN_SESSIONS), chan_stat(21, STAT_CHAN_GAPS), u_gap.events_seen[HOLE_OPEN]);
    ledger.errors++;
  end
  finish_test("arb_corrupt_session", channels);
endtask

// Review finding 24: each channel's first packet starts its session cut-through and is cut by
// an abort. On channel 36 it is cut inside its first message, so the start is undone and B's
// overlapping packet starts the session at 10. No other header of session 0 follows that packet,
// so session 0 never takes hold and only the change to session 1 is counted. On channel 37 it
// delivers [1, 13) first, so the session stays and B's packet fills [13, 40) behind the late
// abort. Both then change to session 1, which is provisional because B's clean packet confirmed
// session 0. On channel 38
// the cut packet delivers [1, 4) and session 1 follows before any clean packet, so it starts
// cut-through with a token and reports [4, 10) as the old session's.
task automatic arb_first_start_abort();
  int channels[$] = '{36, 37, 38};
  reset_dut();
  for (int c = 36; c <= 38; c++) begin
    configure(c, (c == 37) ? 1 : 0, ARB_FIRST, 4000, 56);
  end
  ledger.note_sent(36, 0, 1, 40);
  ledger.note_sent(37, 0, 1, 40);
  ledger.note_sent(38, 0, 1, 10);
  for (int c = 36; c <= 37; c++) begin
    ledger.note_sent(c, 1, 1, 20);
    send(0, c, 1'b0, 0, 1, 24, 0, 1'b1, (c == 36) ? 20 + 5 : 20 + 24 * 12 + 5);
    send(2, c, 1'b1, 0, 10, 30, 300);
    send(2, c, 1'b1, 1, 1, 19, 40);
    drain();
  end
  ledger.note_sent(38, 1, 100, 130);
  send(0, 38, 1'b0, 0, 1, 9, 0, 1'b1, 20 + 24 * 3 + 5);
  send(0, 38, 1'b0, 1, 100, 10, 200);
  send(0, 38, 1'b0, 1, 110, 20, 2);
  drain();
  for (int c = 36; c <= 38; c++) begin
    int aborts;
    int sessions;
    aborts   = (c == 36) ? 0 : 1;
    sessions = (c == 36) ? 1 : 2;
    if (chan_stat(
            c, STAT_CHAN_SESSIONS
        ) != sessions || chan_stat(
            c, STAT_CHAN_ABORTS
        ) != aborts || u_split.tokens[c][TOKEN_SESSION] != 1 ||
            u_split.tokens[c][TOKEN_ABORT] != aborts || chan_stat(
            c, STAT_CHAN_GAPS
        ) != 0) begin
      $display("arb_first_start_abort: channel %0d sessions %0d aborts %0d tokens %0d %0d gaps %0d",
               c, chan_stat(c, STAT_CHAN_SESSIONS), chan_stat(c, STAT_CHAN_ABORTS),
               u_split.tokens[c][TOKEN_SESSION], u_split.tokens[c][TOKEN_ABORT], chan_stat(
               c, STAT_CHAN_GAPS));
      ledger.errors++;
    end
  end
  finish_test("arb_first_start_abort", channels);
endtask

// A-only, B-only and a disabled channel
task automatic arb_modes();
  int channels[$] = '{22, 23};
  reset_dut();
  configure(22, 0, ARB_A_ONLY, 400, 56);
  configure(23, 0, ARB_B_ONLY, 400, 56);
  configure(24, 0, ARB_FIRST, 400, 56);
  chan_cfg[24].enable = 1'b0;
  for (int c = 22; c <= 24; c++) begin
    if (c != 24) ledger.note_sent(c, 0, 0, 40);
    for (longint s = 0; s < 40; s += 4) begin
      send(0, c, 1'b0, 0, s, 4, 1);
      send(2, c, 1'b1, 0, s, 4, 1);
    end
  end
  drain();
  if (chan_stat(
          22, STAT_CHAN_DISABLED
      ) != 10 || chan_stat(
          23, STAT_CHAN_DISABLED
      ) != 10 || chan_stat(
          24, STAT_CHAN_DISABLED
      ) != 20 || ledger.delivered[24].size() != 0 || stat_count[PORT_STAT_BASE+STAT_PORT_DISABLED]
          != 20 || stat_count[PORT_STAT_BASE+32+STAT_PORT_DISABLED] != 20) begin
    $display("arb_modes: disabled counts %0d %0d %0d", chan_stat(22, STAT_CHAN_DISABLED),
             chan_stat(23, STAT_CHAN_DISABLED), chan_stat(24, STAT_CHAN_DISABLED));
    ledger.errors++;
  end
  finish_test("arb_modes", channels);
endtask

// Review finding 13: channel 40 is held in a hole at line rate on ports 0 and 2 and reaches
// its ahead cap, while channels 41 to 44 keep flowing. No packet of the other channels may be
// dropped for lack of pages. Sessions are started first.
task automatic arb_cap_starvation();
  int channels[$] = '{40, 41, 42, 43, 44};
  int errors;
  errors = 0;
  reset_dut();
  configure(40, 0, ARB_FIRST, 60000, 12);
  for (int c = 41; c <= 44; c++) begin
    configure(c, c % 3, ARB_FIRST, 3000, 56);
  end
  length_min = 20;
  length_max = 40;
  for (int c = 40; c <= 44; c++) begin
    ledger.note_sent(c, 0, 0, 600);
    send(c % 4, c, 1'b0, 0, 0, 10);
  end
  drain();
  latencies.delete();
  for (int p = 0; p < 4; p++) begin
    set_port_mode(p, 1, 0);
  end
  // Channels 41 and 42 are packetized differently on their two lines, so their packets wait for
  // the other line's while channel 40 holds its pages
  for (longint s = 10; s < 600; s += 10) begin
    if (s != 100) begin
      send(0, 40, 1'b0, 0, s, 10);
      send(2, 40, 1'b1, 0, s, 10, (s == 10) ? 30 : 0);
    end
  end
  send_stream(1, 41, 1'b0, 0, 10, 600, 5, 40);
  send_stream(3, 41, 1'b1, 0, 10, 600, 3, 50);
  send_stream(1, 42, 1'b0, 0, 10, 600, 8, 30);
  send_stream(3, 42, 1'b1, 0, 10, 600, 2, 60);
  for (longint s = 0; s < 600; s += 12) begin
    send(1, 43, 1'b0, 0, s, (s + 12 > 600) ? int'(600 - s) : 12);
    send(3, 43, 1'b1, 0, s, (s + 12 > 600) ? int'(600 - s) : 12, 2);
    send(0, 44, 1'b0, 0, s, (s + 12 > 600) ? int'(600 - s) : 12);
    send(2, 44, 1'b1, 0, s, (s + 12 > 600) ? int'(600 - s) : 12, 2);
  end
  drain(400, 800_000);
  if (chan_stat(40, STAT_CHAN_CAP) == 0) begin
    $display("arb_cap_starvation: channel 40 never reached its cap");
    errors++;
  end
  for (int c = 41; c <= 44; c++) begin
    if (chan_stat(c, STAT_CHAN_BUFFER_FULL) != 0 || chan_stat(c, STAT_CHAN_GAPS) != 0) begin
      $display("arb_cap_starvation: channel %0d lost %0d packets to a full buffer, %0d gaps", c,
               chan_stat(c, STAT_CHAN_BUFFER_FULL), chan_stat(c, STAT_CHAN_GAPS));
      errors++;
    end
  end
  if (overflows() != 0) begin
    $display("arb_cap_starvation: %0d ingress drops", overflows());
    errors++;
  end
  for (int p = 0; p < 4; p++) begin
    set_port_mode(p, 0, 0);
  end
  finish_test("arb_cap_starvation", channels, errors);
endtask

// Review finding 2: A and B packetized differently, both at line rate on all four ports with
// 24-byte messages back to back. No beat may be lost at ingress and no gap declared. Each
// channel's session is started first by one packet, as at the start of a trading day.
task automatic arb_trim_line_rate();
  int channels[$] = '{50, 51};
  int errors;
  errors = 0;
  reset_dut();
  line_rate_pair(50, 51, 1'b1, errors);
  finish_test("arb_trim_line_rate", channels, errors);
endtask

// The same traffic from the first packet on: the two lines' first packets meet at a channel
// with no session, and one of them starts it cut-through.
task automatic arb_session_start_line_rate();
  int channels[$] = '{52, 53};
  int errors;
  errors = 0;
  reset_dut();
  line_rate_pair(52, 53, 1'b0, errors);
  finish_test("arb_session_start_line_rate", channels, errors);
endtask

task automatic line_rate_pair(input int first, input int second, input bit lead_in,
                              inout int errors, input bit paced = 0);
  int     total;
  longint start;
  string  name;
  name = paced ? "arb_trim_paced" : lead_in ? "arb_trim_line_rate" : "arb_session_start_line_rate";
  configure(first, 0, ARB_FIRST, 4000, 56);
  configure(second, 2, ARB_FIRST, 4000, 56);
  total = 4000;
  start = 1;
  ledger.note_sent(first, 0, 1, 1 + total);
  ledger.note_sent(second, 0, 1, 1 + total);
  if (lead_in) begin
    send(0, first, 1'b0, 0, 1, 4);
    send(1, second, 1'b0, 0, 1, 4);
    drain();
    start = 5;
  end
  latencies.delete();
  for (int p = 0; p < 4; p++) begin
    set_port_mode(p, 1, 0);
  end
  set_paced(paced);
  fork
    send_stream(0, first, 1'b0, 0, start, 1 + total, 5, 40);
    send_stream(2, first, 1'b1, 0, start, 1 + total, 3, 50);
    send_stream(1, second, 1'b0, 0, start, 1 + total, 8, 30);
    send_stream(3, second, 1'b1, 0, start, 1 + total, 2, 60);
  join
  drain(400, 2_000_000);
  if (overflows() != 0) begin
    $display("%s: %0d ingress drops", name, overflows());
    errors++;
  end
  for (int c = first; c <= second; c++) begin
    if (chan_stat(c, STAT_CHAN_GAPS) != 0) begin
      $display("%s: channel %0d declared %0d gaps", name, c, chan_stat(c, STAT_CHAN_GAPS));
      errors++;
    end
  end
  $display("%s: %0d packets, %0d of them stored, %0d released beats, deepest FIFO %0d, cycles %0d",
           name, chan_stat(first, STAT_CHAN_PACKETS) + chan_stat(second, STAT_CHAN_PACKETS),
           stored_packets(first) + stored_packets(second), u_split.deferred_beats, fifo_peak(),
           cycle);
  print_latency(name);
  for (int p = 0; p < 4; p++) begin
    set_port_mode(p, 0, 0);
  end
  set_paced(0);
endtask

// The same traffic with the payload of every port held to 19.2 Gb/s, the rate the specification
// states for lines packetized differently
task automatic arb_trim_paced();
  int channels[$] = '{48, 49};
  int errors;
  errors = 0;
  reset_dut();
  line_rate_pair(48, 49, 1'b1, errors, 1'b1);
  finish_test("arb_trim_paced", channels, errors);
endtask

// A declared range is replayed: the admitted part comes out once, marked as replay
task automatic arb_replay();
  int           channels[$] = '{26};
  int           errors;
  Frame         f;
  replay_desc_t d;
  errors = 0;
  reset_dut();
  configure(26, 0, ARB_FIRST, 300, 56);
  ledger.note_sent(26, 0, 0, 100);
  for (longint s = 0; s < 100; s += 10) begin
    if (s != 50) begin
      send(0, 26, 1'b0, 0, s, 10, 2);
      send(2, 26, 1'b1, 0, s, 10, 5);
    end
  end
  drain();
  f = make_frame(26, 1'b0, 0, 45, 20);
  d = '{
      channel: chan_t'(26),
      epoch: 1'b1,
      first_seq: 64'd50,
      skip: 16'd5,
      count: 16'd10,
      stamp: 64'd0,
      key_kind: KEY_LOCATE,
      default: '0
  };
  u_replay_bfm.push_replay(f, d);
  drain();

  // A packet of 1,100 bytes, well past the 63 words a header can span
  f = make_frame(26, 1'b0, 0, 0, 45);
  d = '{
      channel: chan_t'(26),
      epoch: 1'b1,
      first_seq: 64'd20,
      skip: 16'd20,
      count: 16'd20,
      stamp: 64'd0,
      key_kind: KEY_LOCATE,
      default: '0
  };
  u_replay_bfm.push_replay(f, d);
  drain();
  for (longint s = 0; s < 65; s++) begin
    if (u_split.replay_seen[26].exists(s) != ((s >= 50 && s < 60) || (s >= 20 && s < 40))) begin
      $display("arb_replay: sequence %0d replayed %0d", s, u_split.replay_seen[26].exists(s));
      errors++;
    end
  end
  finish_test("arb_replay", channels, errors);
endtask

// Split reports back to back: the four ports abort packets of their own channels in step, and
// every report leaves a fixed number of cycles after its packet's last beat, so reports meet
// headers and each other at the engine's input.
task automatic arb_report_burst();
  int channels[$] = '{40, 41, 42, 43};
  reset_dut();
  for (int c = 40; c <= 43; c++) begin
    configure(c, 0, ARB_FIRST, 300, 56);
    ledger.note_sent(c, 0, 1, 1201);
  end
  u_split.report_min   = 12;
  u_split.report_delay = 0;
  fork
    send_stream(0, 40, 1'b0, 0, 1, 1201, 6, 6, 0, 40);
    send_stream(1, 41, 1'b0, 0, 1, 1201, 6, 6, 0, 40);
    send_stream(2, 42, 1'b0, 0, 1, 1201, 6, 6, 0, 40);
    send_stream(3, 43, 1'b0, 0, 1, 1201, 6, 6, 0, 40);
  join

  // A heartbeat on every channel reveals an aborted tail, which then waits its window
  for (int c = 40; c <= 43; c++) begin
    send(c - 40, c, 1'b0, 0, 1201, 0, 1);
  end
  drain(1500, 2_000_000);
  $display("arb_report_burst: %0d live reports", u_split.live_reports);
  finish_test("arb_report_burst", channels);
endtask

// A split report while the deferred queue has one free slot. B's fill of channel 10 releases the
// run [5,7), so every later A packet is stored behind it, and with the merged stream held the
// queue fills until headers wait for room. The two packets after the run are cut after one
// message, and the later ones are long, so that the deferred reader frees no slot in the few
// cycles the split model runs between the two reports. The model takes nothing while a report
// waits, so while the engine holds the first report the second waits at the model, and the
// queue drains only once the engine issues the first.
task automatic arb_report_defer_full();
  int     channels  [$] = '{10};
  int     errors;
  int     free_seen;
  longint start;
  errors = 0;
  reset_dut();
  configure(10, 0, ARB_FIRST, 3000, 56);
  ledger.note_sent(10, 0, 1, 331);
  send(0, 10, 1'b0, 0, 1, 2);
  wait_taken();
  send(0, 10, 1'b0, 0, 5, 2);
  wait_taken();

  // Fill, then two cut packets and the long ones behind the release
  u_split.ready_percent = 0;
  send(1, 10, 1'b1, 0, 3, 2);
  send(0, 10, 1'b0, 0, 7, 2, 0, 1'b1, 50);
  send(0, 10, 1'b0, 0, 9, 2, 0, 1'b1, 50);
  for (longint s = 11; s < 331; s += 20) begin
    send(0, 10, 1'b0, 0, s, 20);
  end
  start = cycle;
  while (u_dut.u_engine.defer_free > 1 && cycle - start < 20_000) @(posedge clk);
  if (u_dut.u_engine.defer_free > 1) begin
    $display("arb_report_defer_full: %0d deferred slots free with the stream held",
             u_dut.u_engine.defer_free);
    errors++;
  end

  u_split.report_hold   = 1;
  u_split.report_min    = 300;
  u_split.report_delay  = 0;
  u_split.ready_percent = 100;
  wait (abort_rpt_valid);
  free_seen = int'(u_dut.u_engine.defer_free);
  if (free_seen > 1) begin
    $display("arb_report_defer_full: the first report met %0d free deferred slots", free_seen);
    errors++;
  end
  drain(400, 100_000);
  if (u_split.live_reports != 2 || count_events(HOLE_ABORT, 10) != 2) begin
    $display("arb_report_defer_full: %0d reports and %0d abort events, expected 2 and 2",
             u_split.live_reports, count_events(HOLE_ABORT, 10));
    errors++;
  end
  finish_test("arb_report_defer_full", channels, errors);
endtask

// Channels 6 and 7 hold 48 and 6 ahead pages, so A's [20,60) of channel 5, stored ahead of the
// missing [10,20), is refused a further page part-way once only the reserve is left. The
// packet is dropped from that beat, and its one end, at its last beat, counts
// STAT_CHAN_BUFFER_FULL once and opens [10,60), which B then fills.
task automatic arb_ahead_refused();
  int     channels[$] = '{5, 6, 7};
  int     errors;
  int     opened;
  errors = 0;
  reset_dut();
  configure(5, 0, ARB_FIRST, 60000, 56);
  configure(6, 0, ARB_FIRST, 60000, 56);
  configure(7, 0, ARB_FIRST, 60000, 56);
  ledger.note_sent(5, 0, 0, 60);
  ledger.note_sent(6, 0, 0, 530);
  ledger.note_sent(7, 0, 0, 110);

  // Runs of 48 and 6 pages above lost [10,50)
  for (int c = 5; c <= 7; c++) begin
    send(0, c, 1'b0, 0, 0, 10);
    send(2, c, 1'b1, 0, 0, 10);
  end
  wait_taken();
  for (longint s = 50; s < 530; s += 40) begin
    send(0, 6, 1'b0, 0, s, 40);
  end
  send(1, 7, 1'b0, 0, 50, 40);
  send(1, 7, 1'b0, 0, 90, 20);
  wait_taken();
  if (u_dut.u_buffer.u_pages.free_count != 10) begin
    $display("arb_ahead_refused: %0d pages free before channel 5's packet, expected 10",
             u_dut.u_buffer.u_pages.free_count);
    errors++;
  end

  // Refused part-way
  send(1, 5, 1'b0, 0, 20, 40);
  wait_taken();
  if (count_events(HOLE_OPEN, 5) != 1 || chan_stat(5, STAT_CHAN_BUFFER_FULL) != 1) begin
    $display("arb_ahead_refused: %0d holes opened and %0d shortages before the fill, expected 1 and 1",
             count_events(HOLE_OPEN, 5), chan_stat(5, STAT_CHAN_BUFFER_FULL));
    errors++;
  end

  // Refills from B
  send(3, 5, 1'b1, 0, 10, 10);
  send(3, 5, 1'b1, 0, 20, 40);
  send(2, 6, 1'b1, 0, 10, 40);
  send(2, 7, 1'b1, 0, 10, 40);
  drain(400, 200_000);

  opened = hole_event(HOLE_OPEN, 5, 10);
  if (opened < 0 || u_gap.history[opened].hi != 60 || count_events(HOLE_OPEN, 5) != 1) begin
    $display("arb_ahead_refused: opened %0d holes, [10, %0d) at A's end, expected [10, 60)",
             count_events(HOLE_OPEN, 5), (opened < 0) ? -1 : u_gap.history[opened].hi);
    errors++;
  end
  if (merged_at(5, ORIGIN_A, 20) >= 0 || merged_at(5, ORIGIN_B, 20) < 0) begin
    $display("arb_ahead_refused: [20,60) was not dropped on A and released from B");
    errors++;
  end
  for (int c = 5; c <= 7; c++) begin
    int full;
    full = (c == 5) ? 1 : 0;
    if (chan_stat(c, STAT_CHAN_BUFFER_FULL) != full || chan_stat(c, STAT_CHAN_GAPS) != 0) begin
      $display(
          "arb_ahead_refused: channel %0d counted %0d shortages and %0d gaps, expected %0d and 0",
          c, chan_stat(c, STAT_CHAN_BUFFER_FULL), chan_stat(c, STAT_CHAN_GAPS), full);
      errors++;
    end
  end
  if (u_dut.u_buffer.u_pages.free_count != hfh_arb_pkg::PAGES) begin
    $display("arb_ahead_refused: %0d pages free after the fills", u_dut.u_buffer.u_pages.free_count);
    errors++;
  end
  finish_test("arb_ahead_refused", channels, errors);
endtask

// Random A/B traffic on six channels: packetization, losses on one line and both, aborts,
// heartbeats, a session change, backpressure from both sinks, and a reset in mid-traffic.
task automatic arb_random();
  int channels[$] = '{30, 31, 32, 33, 34, 35};
  int errors;
  errors = 0;
  for (int phase = $test$plusargs("noreset") ? 1 : 0; phase < 2; phase++) begin
    reset_dut();
    u_split.ready_percent = 70;
    u_gap.ready_percent = 80;
    length_min = 9;
    length_max = 48;
    for (int c = 30; c <= 35; c++) begin
      configure(c, c % 3, ARB_FIRST, rand_range(150, 2500), rand_range(8, 40));
    end
    fork
      begin
        for (int c = 30; c <= 35; c++) begin
          random_lines(c, (c % 2 == 0) ? 0 : 1, (c % 2 == 0) ? 2 : 3);
        end
      end
      begin
        if (phase == 0) begin
          // Reset in mid-traffic: everything before it is forgotten
          repeat (rand_range(2000, 6000)) @(posedge clk);
        end else begin
          wait (0);
        end
      end
    join_any
    disable fork;
    if (phase == 0) begin
      continue;
    end
    drain(600, 1_500_000);
  end
  u_split.ready_percent = 100;
  u_gap.ready_percent   = 100;
  finish_test("arb_random", channels, errors);
endtask

// Two lines of one channel: the same sequences in sessions 0 and 1, packetized independently.
// A template without a session field continues session 0 instead.
task automatic random_lines(input int channel, input int port_a, input int port_b);
  int     lengths [2];
  longint starts  [2];
  int     sessions[2];
  lengths[0]  = rand_range(150, 400);
  lengths[1]  = rand_range(50, 200);
  starts[0]   = 1;
  sessions[0] = 0;
  if (template_kind[channel] == 2) begin
    starts[1]   = 1 + lengths[0];
    sessions[1] = 0;
    ledger.note_sent(channel, 0, 1, starts[1] + lengths[1]);
  end else begin
    starts[1]   = 1;
    sessions[1] = 1;
    ledger.note_sent(channel, 0, 1, 1 + lengths[0]);
    ledger.note_sent(channel, 1, 1, 1 + lengths[1]);
  end
  for (int part = 0; part < 2; part++) begin
    int     session;
    longint stop;
    session = sessions[part];
    stop    = starts[part] + lengths[part];
    for (int line = 0; line < 2; line++) begin
      longint s;
      s = starts[part];
      while (s < stop) begin
        int count;
        int port;
        port  = (line == 0) ? port_a : port_b;
        count = rand_range(1, 12);
        if (s + count > stop) count = int'(stop - s);
        if (rand_range(0, 99) < 6) begin
          // lost
        end else if (rand_range(0, 99) < 3) begin
          send(port, channel, line[0], session, s, count, rand_range(0, 8), 1'b1, rand_range(
               1, 20 + 20 * count));
        end else begin
          send(port, channel, line[0], session, s, count, rand_range(0, 6));
        end
        if (rand_range(0, 99) < 4) begin
          send(port, channel, line[0], session, s + count, 0, 1);
        end
        s += count;
      end
      // Every line ends each session with a heartbeat, so a lost tail is seen
      send((line == 0) ? port_a : port_b, channel, line[0], session, s, 0, 1);
    end
  end
endtask

// Short messages: several boundaries in one beat, length fields in the same beat as the end
task automatic arb_short_messages();
  int channels[$] = '{27, 28, 29};
  reset_dut();
  length_min = 9;
  length_max = 13;
  for (int k = 0; k < 3; k++) begin
    configure(27 + k, k, ARB_FIRST, 500, 56);
    ledger.note_sent(27 + k, 0, 0, 300);
    send_stream(k, 27 + k, 1'b0, 0, 0, 300, 1, 9);
  end
  drain();
  finish_test("arb_short_messages", channels);
endtask

// Model counterexample: B's packet aborts after A has changed the session. Its report carries the
// old session generation, so [k, e) is reported at once in the old session and no abort token is
// sent, because the session token behind the packet covers what it delivered. On channel 30 an
// old-session packet is admitted behind the aborted one, on channel 31 nothing is.
task automatic arb_ce_abort_old_session();
  int channels[$] = '{30, 31};
  reset_dut();
  length_min = 200;
  length_max = 200;
  for (int c = 30; c <= 31; c++) begin
    configure(c, 0, ARB_FIRST, 4000, 56);
    ledger.note_sent(c, 0, 0, (c == 30) ? 8 : 7);
    ledger.note_sent(c, 1, 0, 1);
    send(2, c, 1'b1, 0, 0, 1);
    send(2, c, 1'b1, 0, 1, 6, 0, 1'b1, 20 + 200 * 4 + 50);
    if (c == 30) begin
      send(0, c, 1'b0, 0, 7, 1, 40);
    end
    send(1, c, 1'b0, 1, 0, 1, 45);
    drain();
  end
  length_min = 24;
  length_max = 24;
  if (u_split.tokens[30][TOKEN_ABORT] != 0 || u_split.tokens[31][TOKEN_ABORT] != 0 ||
        u_split.tokens[30][TOKEN_SESSION] != 1 || u_split.tokens[31][TOKEN_SESSION] != 1) begin
    $display("arb_ce_abort_old_session: abort tokens %0d %0d, session tokens %0d %0d",
             u_split.tokens[30][TOKEN_ABORT], u_split.tokens[31][TOKEN_ABORT],
             u_split.tokens[30][TOKEN_SESSION], u_split.tokens[31][TOKEN_SESSION]);
    ledger.errors++;
  end
  finish_test("arb_ce_abort_old_session", channels);
endtask

// Model counterexample: A moves to session 1 right after session 0 sequence 0, and B later
// delivers session 0 [1, 2). That sequence must be reported in the old session.
task automatic arb_ce_prev_session_tail();
  int channels[$] = '{32};
  reset_dut();
  configure(32, 0, ARB_FIRST, 4000, 56);
  ledger.note_sent(32, 0, 0, 2);
  ledger.note_sent(32, 1, 0, 3);
  send(0, 32, 1'b0, 0, 0, 1);
  send(0, 32, 1'b0, 1, 0, 3, 20);
  send(2, 32, 1'b1, 0, 0, 1, 200);
  send(2, 32, 1'b1, 0, 1, 1, 4);
  drain();
  if (u_split.tokens[32][TOKEN_SESSION] != 1 || chan_stat(32, STAT_CHAN_DUPLICATE) != 2) begin
    $display("arb_ce_prev_session_tail: session tokens %0d duplicates %0d",
             u_split.tokens[32][TOKEN_SESSION], chan_stat(32, STAT_CHAN_DUPLICATE));
    ledger.errors++;
  end
  finish_test("arb_ce_prev_session_tail", channels);
endtask

// Model decision: a packet whose FCS error comes on its last beat is reported only after B's
// next packet has been decided behind it, so [k, e) is declared at once and the abort token
// follows B's packet in the stream.
task automatic arb_ce_fcs_after_last_message();
  int channels[$] = '{33};
  reset_dut();
  length_min = 200;
  length_max = 200;
  configure(33, 0, ARB_FIRST, 4000, 56);
  ledger.note_sent(33, 0, 0, 6);
  send(0, 33, 1'b0, 0, 0, 1);
  send(0, 33, 1'b0, 0, 1, 3, 0, 1'b1, 0);
  send(2, 33, 1'b1, 0, 4, 2, 50);
  drain();
  length_min = 24;
  length_max = 24;
  if (u_split.tokens[33][TOKEN_ABORT] != 1 || chan_stat(33, STAT_CHAN_ABORTS) != 1) begin
    $display("arb_ce_fcs_after_last_message: abort tokens %0d", u_split.tokens[33][TOKEN_ABORT]);
    ledger.errors++;
  end
  finish_test("arb_ce_fcs_after_last_message", channels);
endtask

// Review finding 10: four ports offer headers in the same cycle, packet after packet. Each
// header waits for the engine by at most three operations, and the latency is printed.
task automatic arb_header_collision();
  int channels[$] = '{60, 61, 62, 63};
  int errors;
  errors = 0;
  reset_dut();
  for (int c = 60; c <= 63; c++) begin
    configure(c, 0, ARB_FIRST, 4000, 56);
    ledger.note_sent(c, 0, 0, 200);
    send(c - 60, c, 1'b0, 0, 0, 4);
  end
  drain();
  latencies.delete();
  clear_probes();
  for (int p = 0; p < 4; p++) begin
    set_port_mode(p, 1, 0);
  end
  for (longint s = 4; s < 200; s += 4) begin
    for (int c = 60; c <= 63; c++) begin
      send(c - 60, c, 1'b0, 0, s, 4);
    end
  end
  drain();
  for (int p = 0; p < 4; p++) begin
    set_port_mode(p, 0, 0);
  end
  print_latency("arb_header_collision");
  if (max_head_wait() > 6) begin
    $display("arb_header_collision: a header waited %0d cycles", max_head_wait());
    errors++;
  end
  finish_test("arb_header_collision", channels, errors);
endtask

// FCS errors in mid-packet, each frame closed by an empty beat with the abort mark as hfh_hdr
// sends it. One abort is placed by hand and filled by B, then both lines of two channels run at
// line rate on all four ports with random aborts.
task automatic arb_abort_line_rate();
  int channels[$] = '{54, 55};
  int errors;
  errors = 0;
  reset_dut();
  set_empty_close(1);
  configure(54, 0, ARB_FIRST, 4000, 56);
  configure(55, 2, ARB_FIRST, 4000, 56);
  ledger.note_sent(54, 0, 1, 4001);
  ledger.note_sent(55, 0, 1, 4001);

  // Abort after four messages, nothing admitted behind it
  send(0, 54, 1'b0, 0, 1, 10);
  send(0, 54, 1'b0, 0, 11, 10, 4, 1'b1, 20 + 24 * 4 + 5);
  send(2, 54, 1'b1, 0, 1, 10, 600);
  send(2, 54, 1'b1, 0, 11, 10, 1);
  send(1, 55, 1'b0, 0, 1, 20);
  drain();
  if (u_gap.events_seen[HOLE_ABORT] != 1 || u_split.tokens[54][TOKEN_ABORT] != 1 || chan_stat(
          54, STAT_CHAN_GAPS
      ) != 0) begin
    $display("arb_abort_line_rate: aborts %0d tokens %0d gaps %0d", u_gap.events_seen[HOLE_ABORT],
             u_split.tokens[54][TOKEN_ABORT], chan_stat(54, STAT_CHAN_GAPS));
    errors++;
  end

  // Line rate with aborts on both lines
  latencies.delete();
  for (int p = 0; p < 4; p++) begin
    set_port_mode(p, 1, 0);
  end
  fork
    send_stream(0, 54, 1'b0, 0, 21, 4001, 5, 40, 0, 3);
    send_stream(2, 54, 1'b1, 0, 21, 4001, 3, 50, 0, 3);
    send_stream(1, 55, 1'b0, 0, 21, 4001, 8, 30, 0, 3);
    send_stream(3, 55, 1'b1, 0, 21, 4001, 2, 60, 0, 3);
  join

  // A heartbeat on every line reveals a tail that both lines lost
  send(0, 54, 1'b0, 0, 4001, 0, 1);
  send(2, 54, 1'b1, 0, 4001, 0, 1);
  send(1, 55, 1'b0, 0, 4001, 0, 1);
  send(3, 55, 1'b1, 0, 4001, 0, 1);
  drain(400, 2_000_000);
  if (overflows() != 0) begin
    $display("arb_abort_line_rate: %0d ingress drops", overflows());
    errors++;
  end
  $display("arb_abort_line_rate: %0d abort events, %0d abort tokens, %0d gaps, cycles %0d",
           u_gap.events_seen[HOLE_ABORT],
           u_split.tokens[54][TOKEN_ABORT] + u_split.tokens[55][TOKEN_ABORT], chan_stat(
           54, STAT_CHAN_GAPS) + chan_stat(55, STAT_CHAN_GAPS), cycle);
  for (int p = 0; p < 4; p++) begin
    set_port_mode(p, 0, 0);
  end
  set_empty_close(0);
  finish_test("arb_abort_line_rate", channels, errors);
endtask

function automatic void set_empty_close(input int on);
  g_port[0].u_bfm.empty_close = on;
  g_port[1].u_bfm.empty_close = on;
  g_port[2].u_bfm.empty_close = on;
  g_port[3].u_bfm.empty_close = on;
endfunction

// Heartbeats on both lines at start and end, identical packets, and a B packet that fills the
// hole exactly up to the buffered run: three duplicates and no trim
task automatic arb_stat_counts();
  int channels[$] = '{14};
  reset_dut();
  configure(14, 0, ARB_FIRST, 3000, 56);
  ledger.note_sent(14, 0, 100, 140);
  send(0, 14, 1'b0, 0, 100, 0);
  send(2, 14, 1'b1, 0, 100, 0);
  send(0, 14, 1'b0, 0, 100, 10, 50);
  send(0, 14, 1'b0, 0, 120, 10);
  send(0, 14, 1'b0, 0, 130, 10);
  send(0, 14, 1'b0, 0, 140, 0);
  send(2, 14, 1'b1, 0, 100, 10, 600);
  send(2, 14, 1'b1, 0, 110, 10);
  send(2, 14, 1'b1, 0, 120, 10);
  send(2, 14, 1'b1, 0, 130, 10);
  send(2, 14, 1'b1, 0, 140, 0);
  drain();
  if (chan_stat(
          14, STAT_CHAN_DUPLICATE
      ) != 3 || chan_stat(
          14, STAT_CHAN_TRIMMED
      ) != 0 || chan_stat(
          14, STAT_CHAN_GAPS
      ) != 0) begin
    $display("arb_stat_counts: duplicates %0d trims %0d gaps %0d, expected 3, 0 and 0", chan_stat(
             14, STAT_CHAN_DUPLICATE), chan_stat(14, STAT_CHAN_TRIMMED), chan_stat(
             14, STAT_CHAN_GAPS));
    ledger.errors++;
  end
  finish_test("arb_stat_counts", channels);
endtask

task automatic run_tests(input string only);
  if (only == "" || only == "arb_in_order") arb_in_order();
  if (only == "" || only == "arb_duplicates") arb_duplicates();
  if (only == "" || only == "arb_trim_overlap") arb_trim_overlap();
  if (only == "" || only == "arb_short_messages") arb_short_messages();
  if (only == "" || only == "arb_fill_ahead_of_buffer") arb_fill_ahead_of_buffer();
  if (only == "" || only == "arb_loss_both_lines") arb_loss_both_lines();
  if (only == "" || only == "arb_heartbeat") arb_heartbeat();
  if (only == "" || only == "arb_stat_counts") arb_stat_counts();
  if (only == "" || only == "arb_session_skew") arb_session_skew();
  if (only == "" || only == "arb_late_abort_rehole") arb_late_abort_rehole();
  if (only == "" || only == "arb_late_abort_expiry") arb_late_abort_expiry();
  if (only == "" || only == "arb_late_abort_overtaken") arb_late_abort_overtaken();
  if (only == "" || only == "arb_corrupt_session") arb_corrupt_session();
  if (only == "" || only == "arb_first_start_abort") arb_first_start_abort();
  if (only == "" || only == "arb_ce_abort_old_session") arb_ce_abort_old_session();
  if (only == "" || only == "arb_ce_prev_session_tail") arb_ce_prev_session_tail();
  if (only == "" || only == "arb_ce_fcs_after_last_message") arb_ce_fcs_after_last_message();
  if (only == "" || only == "arb_modes") arb_modes();
  if (only == "" || only == "arb_header_collision") arb_header_collision();
  if (only == "" || only == "arb_window_edge") arb_window_edge();
  if (only == "" || only == "arb_replay") arb_replay();
  if (only == "" || only == "arb_cap_starvation") arb_cap_starvation();
  if (only == "" || only == "arb_trim_line_rate") arb_trim_line_rate();
  if (only == "" || only == "arb_trim_paced") arb_trim_paced();
  if (only == "" || only == "arb_session_start_line_rate") arb_session_start_line_rate();
  if (only == "" || only == "arb_abort_line_rate") arb_abort_line_rate();
  if (only == "" || only == "arb_random") arb_random();
  if (only == "" || only == "arb_report_burst") arb_report_burst();
  if (only == "" || only == "arb_report_defer_full") arb_report_defer_full();
  if (only == "" || only == "arb_ahead_refused") arb_ahead_refused();
endtask
