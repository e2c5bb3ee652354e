// Tests of the one-hole rules and of the review cases of the rebuilt unit, included in tb_hfh_arb.

task automatic wait_ports_idle();
  while (!ports_idle()) @(posedge clk);
endtask

function automatic longint event_hi(input hole_kind_e kind, input int channel, input longint lo);
  int i;
  i = hole_event(kind, channel, lo);
  return (i < 0) ? -1 : u_gap.history[i].hi;
endfunction

// ONE HOLE AND ONE RUN
// With the hole [10,20) and the run [20,30), A's [40,50) lies beyond a second break and A's
// [12,15) inside the hole, so both are dropped and only raise the highest end seen. B's fill of
// [10,20) reaches the run, and [30,50) opens at once as a new hole, which B then fills.
task automatic arb_second_break();
  int     channels[$] = '{45};
  int     errors;
  int     fill;
  longint seen;
  errors = 0;
  reset_dut();
  configure(45, 0, ARB_FIRST, 3000, 56);
  ledger.note_sent(45, 0, 0, 50);
  send(0, 45, 1'b0, 0, 0, 10);
  send(0, 45, 1'b0, 0, 20, 10, 3);
  wait_hole_open(45, 10, seen);
  send(0, 45, 1'b0, 0, 40, 10, 3);
  send(0, 45, 1'b0, 0, 12, 3, 3);
  wait_ports_idle();
  repeat (100) @(posedge clk);
  send(2, 45, 1'b1, 0, 10, 10);
  wait_hole_open(45, 30, seen);
  send(2, 45, 1'b1, 0, 30, 10, 20);
  send(2, 45, 1'b1, 0, 40, 10, 3);
  drain();
  fill = merged_at(45, ORIGIN_B, 10);
  if (event_hi(HOLE_OPEN, 45, 30) != 50) begin
    $display("arb_second_break: the hole after the run opened as [30, %0d), expected [30, 50)",
             event_hi(HOLE_OPEN, 45, 30));
    errors++;
  end
  if (fill < 0 || merged[fill].count != 10) begin
    $display("arb_second_break: B's fill of [10,20) was not delivered whole");
    errors++;
  end
  if (merged_at(45, ORIGIN_A, 40) >= 0 || merged_at(45, ORIGIN_A, 12) >= 0) begin
    $display("arb_second_break: a packet beyond the second break or inside the hole was kept");
    errors++;
  end
  if (chan_stat(45, STAT_CHAN_GAPS) != 0 || count_events(HOLE_DECLARED, 45) != 0) begin
    $display("arb_second_break: %0d gaps declared", chan_stat(45, STAT_CHAN_GAPS));
    errors++;
  end
  finish_test("arb_second_break", channels, errors);
endtask

// The same hole and run with nobody to fill them: [10,20) is declared at the end of its window,
// the run is released after the token, and [30,50) opens at once with a fresh window of its own.
task automatic arb_declare_reopens();
  int     channels [$] = '{46};
  int     errors;
  int     window;
  int     first;
  int     reopened;
  int     second;
  longint seen;
  errors = 0;
  window = 400;
  reset_dut();
  configure(46, 0, ARB_FIRST, window, 56);
  ledger.note_sent(46, 0, 0, 60);
  send(0, 46, 1'b0, 0, 0, 10);
  send(0, 46, 1'b0, 0, 20, 10, 3);
  wait_hole_open(46, 10, seen);
  send(0, 46, 1'b0, 0, 40, 10, 3);
  drain();
  send(0, 46, 1'b0, 0, 50, 10, 3);
  drain();
  first    = hole_event(HOLE_DECLARED, 46, 10);
  reopened = hole_event(HOLE_OPEN, 46, 30);
  second   = hole_event(HOLE_DECLARED, 46, 30);
  if (first < 0 || reopened < 0 || second < 0) begin
    $display("arb_declare_reopens: declared [10,..) %0d, opened [30,..) %0d, declared [30,..) %0d",
             first >= 0, reopened >= 0, second >= 0);
    errors++;
  end else begin
    if (u_gap.history[first].hi != 20 || u_gap.history[reopened].hi != 50 ||
        u_gap.history[second].hi != 50) begin
      $display("arb_declare_reopens: ranges [10, %0d), [30, %0d) and [30, %0d)",
               u_gap.history[first].hi, u_gap.history[reopened].hi, u_gap.history[second].hi);
      errors++;
    end
    if (u_gap.history[reopened].seen > u_gap.history[first].seen + 2 ||
        u_gap.history[second].seen < u_gap.history[reopened].seen + window) begin
      $display(
          "arb_declare_reopens: [30,50) opened %0d cycles after the first declaration and was declared %0d cycles after it opened",
          u_gap.history[reopened].seen - u_gap.history[first].seen,
          u_gap.history[second].seen - u_gap.history[reopened].seen);
      errors++;
    end
  end
  if (chan_stat(
          46, STAT_CHAN_GAPS
      ) != 2 || u_split.tokens[46][TOKEN_GAP] != 2 || merged_at(
          46, ORIGIN_A, 50
      ) < 0) begin
    $display("arb_declare_reopens: gaps %0d, gap tokens %0d, [50,60) merged %0d", chan_stat(
             46, STAT_CHAN_GAPS), u_split.tokens[46][TOKEN_GAP], merged_at(46, ORIGIN_A, 50) >= 0);
    errors++;
  end
  finish_test("arb_declare_reopens", channels, errors);
endtask

// A packet 2^31 sequences beyond next declares [next, s) at once when it takes effect, and is
// released after the token. One sequence less opens an ordinary hole that waits its window.
task automatic arb_far_ahead();
  int     channels [$] = '{47, 48};
  int     errors;
  longint far;
  longint ended;
  int     declared;
  errors = 0;
  reset_dut();
  far = 64'h8000_0000;
  configure(47, 0, ARB_FIRST, 2000, 56);
  configure(48, 0, ARB_FIRST, 2000, 56);
  ledger.note_sent(47, 0, 0, 10);
  ledger.note_sent(47, 0, 10 + far, 30 + far);
  ledger.note_sent(48, 0, 0, 10);
  ledger.note_sent(48, 0, 9 + far, 29 + far);
  send(0, 47, 1'b0, 0, 0, 10);
  send(1, 48, 1'b0, 0, 0, 10);
  drain();
  send(0, 47, 1'b0, 0, 10 + far, 10);
  send(1, 48, 1'b0, 0, 9 + far, 10);
  wait_ports_idle();
  ended = cycle;
  send(0, 47, 1'b0, 0, 20 + far, 10, 3);
  send(1, 48, 1'b0, 0, 19 + far, 10, 3);
  drain(400, 20_000);
  declared = hole_event(HOLE_DECLARED, 47, 10);
  if (declared < 0 || u_gap.history[declared].hi != 10 + far || hole_event(
          HOLE_OPEN, 47, 10
      ) >= 0 || u_gap.history[declared].seen > ended + 200) begin
    $display("arb_far_ahead: channel 47 did not declare [10, 10 + 2^31) at once");
    errors++;
  end
  if (u_split.tokens[47][TOKEN_GAP] != 1 || merged_at(47, ORIGIN_A, 10 + far) < 0) begin
    $display("arb_far_ahead: channel 47 sent %0d gap tokens and released the far packet %0d",
             u_split.tokens[47][TOKEN_GAP], merged_at(47, ORIGIN_A, 10 + far) >= 0);
    errors++;
  end
  if (event_hi(HOLE_OPEN, 48, 10) != 9 + far) begin
    $display("arb_far_ahead: channel 48 did not open the hole [10, 9 + 2^31)");
    errors++;
  end
  declared = hole_event(HOLE_DECLARED, 48, 10);
  if (declared < 0 || u_gap.history[declared].seen < hole_seen(HOLE_OPEN, 48, 10) + 2000) begin
    $display("arb_far_ahead: channel 48's hole was not declared at the end of its window");
    errors++;
  end
  finish_test("arb_far_ahead", channels, errors);
endtask

// Six channels with a hole each store ahead packets until the free pages reach the reserve.
// The packets that find no page are dropped and their ranges join the holes, and the lagging
// B line then fills everything, so nothing is declared.
task automatic arb_buffer_full();
  int channels[$] = '{0, 1, 2, 3, 4, 5};
  int errors;
  int full;
  errors = 0;
  reset_dut();
  for (int c = 0; c < 6; c++) begin
    configure(c, c % 3, ARB_FIRST, 30000, 56);
    ledger.note_sent(c, 0, 0, 150);
    send(c % 4, c, 1'b0, 0, 0, 10);
  end
  drain();
  for (longint s = 20; s < 150; s += 10) begin
    for (int c = 0; c < 6; c++) begin
      send(c % 4, c, 1'b0, 0, s, 10, 1);
    end
  end
  wait_ports_idle();
  repeat (200) @(posedge clk);
  for (int c = 0; c < 6; c++) begin
    for (longint s = 10; s < 150; s += 10) begin
      send((c + 2) % 4, c, 1'b1, 0, s, 10, 30);
    end
  end
  drain(400, 200_000);
  full = 0;
  for (int c = 0; c < 6; c++) begin
    full += chan_stat(c, STAT_CHAN_BUFFER_FULL);
    if (chan_stat(c, STAT_CHAN_GAPS) != 0) begin
      $display("arb_buffer_full: channel %0d declared %0d gaps", c, chan_stat(c, STAT_CHAN_GAPS));
      errors++;
    end
  end
  $display("arb_buffer_full: %0d packets found no page", full);
  if (full == 0) begin
    $display("arb_buffer_full: the buffer never filled");
    errors++;
  end
  finish_test("arb_buffer_full", channels, errors);
endtask

// B's packet [95,115) is admitted as [110,115) behind A's [100,110), and ends after five messages,
// before its first kept byte: cleanly on channel 20, with an abort mark on channel 39. The port
// still sends one beat, hfh_split reports [110,115) with nothing delivered, and the range becomes
// the hole again for A's [110,120) to fill.
task automatic arb_cut_before_kept();
  int channels[$] = '{20, 39};
  int errors;
  errors = 0;
  reset_dut();
  for (int c = 20; c <= 39; c += 19) begin
    configure(c, 0, ARB_FIRST, 4000, 56);
    ledger.note_sent(c, 0, 100, 120);
    send((c == 20) ? 0 : 1, c, 1'b0, 0, 100, 10);
    send((c == 20) ? 2 : 3, c, 1'b1, 0, 95, 20, 200, (c == 39), 20 + 24 * 5 + ((c == 39) ? 3 : 0));
    send((c == 20) ? 0 : 1, c, 1'b0, 0, 110, 10, 800);
  end
  drain();
  for (int c = 20; c <= 39; c += 19) begin
    int cut;
    int reopened;
    cut      = merged_at(c, ORIGIN_B, 110);
    reopened = hole_event(HOLE_ABORT, c, 110);
    if (cut < 0 || merged[cut].count != 5 || merged[cut].skip != 15) begin
      $display("arb_cut_before_kept: channel %0d sent no beat for B's cut packet", c);
      errors++;
    end
    if (reopened < 0 || u_gap.history[reopened].hi != 115 || u_gap.history[reopened].declared_now ||
        u_gap.history[reopened].delivered_any) begin
      $display("arb_cut_before_kept: channel %0d did not reopen [110, 115) with nothing delivered",
               c);
      errors++;
    end
    if (u_split.tokens[c][TOKEN_ABORT] != 0 || u_split.tokens[c][TOKEN_GAP] != 0 || chan_stat(
            c, STAT_CHAN_GAPS
        ) != 0 || merged_at(
            c, ORIGIN_A, 110
        ) < 0) begin
      $display("arb_cut_before_kept: channel %0d tokens %0d %0d, gaps %0d, A's fill merged %0d", c,
               u_split.tokens[c][TOKEN_ABORT], u_split.tokens[c][TOKEN_GAP], chan_stat(
               c, STAT_CHAN_GAPS), merged_at(c, ORIGIN_A, 110) >= 0);
      errors++;
    end
  end
  if (u_split.live_reports != 2 || chan_stat(
          20, STAT_CHAN_MALFORMED
      ) != 1 || chan_stat(
          39, STAT_CHAN_MALFORMED
      ) != 0) begin
    $display("arb_cut_before_kept: %0d reports, malformed counts %0d and %0d, expected 2, 1 and 0",
             u_split.live_reports, chan_stat(20, STAT_CHAN_MALFORMED), chan_stat(
             39, STAT_CHAN_MALFORMED));
    errors++;
  end
  finish_test("arb_cut_before_kept", channels, errors);
endtask

// REVIEW CASES

// Case 25: A loses [96,136) of a channel at line rate and B, a little behind, fills it. A's packets
// decided while the run is released are stored behind it, and the channel must be cut-through
// again within four packets of the fill: from the fifth on, every packet comes from its port at
// the first-beat delay measured before the hole.
task automatic arb_review_25();
  int     channels[$] = '{50};
  int     errors;
  int     figure;
  longint filled;
  int     after;
  errors = 0;
  reset_dut();
  configure(50, 0, ARB_FIRST, 6000, 56);
  ledger.note_sent(50, 0, 0, 800);
  for (int p = 0; p < 4; p++) set_port_mode(p, 1, 0);
  for (longint s = 0; s < 800; s += 8) begin
    if (s < 96 || s >= 136) send(0, 50, 1'b0, 0, s, 8);
    send(2, 50, 1'b1, 0, s, 8, (s == 0) ? 20 : 0);
  end
  drain(400, 400_000);
  for (int p = 0; p < 4; p++) set_port_mode(p, 0, 0);

  // Cut-through figure: the worst first-beat delay of A's packets before the hole
  figure = 0;
  for (longint s = 8; s < 96; s += 8) begin
    int i;
    i = merged_at(50, ORIGIN_A, s);
    if (i >= 0 && merged[i].source < 4 && merged[i].latency > figure) figure = merged[i].latency;
  end
  filled = head_taken(2, 50, 128);
  $display("arb_review_25: cut-through first-beat delay %0d cycles, fill decided at %0d", figure,
           filled);
  if (figure == 0 || filled < 0) begin
    $display("arb_review_25: no cut-through figure or no fill");
    errors++;
  end
  after = 0;
  foreach (head_log[i]) begin
    int m;
    if (head_log[i].port != 0 || head_log[i].cycle <= filled || filled < 0) continue;
    m = merged_at(50, ORIGIN_A, longint'(head_log[i].head.first));
    if (after < 8) begin
      $display(
          "arb_review_25: packet %0d after the fill, [%0d, +8): source %0d, first-beat delay %0d",
          after, head_log[i].head.first, (m < 0) ? -1 : merged[m].source,
          (m < 0) ? -1 : merged[m].latency);
    end
    if (after >= 4 && (m < 0 || merged[m].source >= 4 || merged[m].latency > figure + 2)) begin
      $display(
          "arb_review_25: packet %0d after the fill, [%0d, +8), is not cut-through: source %0d, delay %0d",
          after, head_log[i].head.first, (m < 0) ? -1 : merged[m].source,
          (m < 0) ? -1 : merged[m].latency);
      errors++;
    end
    after++;
  end
  if (after < 8) begin
    $display("arb_review_25: only %0d packets after the fill", after);
    errors++;
  end
  if (overflows() != 0 || chan_stat(50, STAT_CHAN_GAPS) != 0) begin
    $display("arb_review_25: %0d ingress drops, %0d gaps", overflows(), chan_stat(
             50, STAT_CHAN_GAPS));
    errors++;
  end
  finish_test("arb_review_25", channels, errors);
endtask

// Case 26: channel 51 has a long hole that its lagging B line fills, so a long run is released,
// while channel 52 on the same ports takes FCS aborts during that release (the second one may
// fall on a provisional packet, which leaves no trace). All four ports run
// at line rate with A and B packetized alike, channel 53 on ports 1 and 3, so no packet ever has
// a reason to wait for the other line. The receive FIFOs are cut to 24 beats, and no beat may be
// lost at ingress.
task automatic arb_review_26();
  int channels[$] = '{51, 52, 53};
  int errors;
  errors = 0;
  reset_dut();
  configure(51, 0, ARB_FIRST, 8000, 56);
  configure(52, 0, ARB_FIRST, 8000, 56);
  configure(53, 2, ARB_FIRST, 8000, 56);
  ledger.note_sent(51, 0, 0, 480);
  ledger.note_sent(52, 0, 0, 480);
  ledger.note_sent(53, 0, 0, 488);
  send(0, 51, 1'b0, 0, 0, 8);
  send(0, 52, 1'b0, 0, 0, 8);
  send(1, 53, 1'b0, 0, 0, 8);
  drain();
  set_rx_depth(24);
  for (int p = 0; p < 4; p++) set_port_mode(p, 1, 0);
  fork
    begin
      for (longint s = 8; s < 480; s += 8) begin
        if (s < 80 || s >= 200) send(0, 51, 1'b0, 0, s, 8);
        if (s == 304 || s == 320) send(0, 52, 1'b0, 0, s, 8, 0, 1'b1, 20 + 24 * 4 + 5);
        else send(0, 52, 1'b0, 0, s, 8);
      end
    end
    begin
      for (longint s = 8; s < 480; s += 8) begin
        send(2, 51, 1'b1, 0, s, 8, (s == 8) ? 1000 : 0);
        send(2, 52, 1'b1, 0, s, 8);
      end
    end
    begin
      for (longint s = 8; s < 488; s += 12) begin
        send(1, 53, 1'b0, 0, s, 12);
        send(3, 53, 1'b1, 0, s, 12, (s == 8) ? 30 : 0);
      end
    end
  join
  drain(400, 400_000);
  for (int p = 0; p < 4; p++) set_port_mode(p, 0, 0);
  $display(
      "arb_review_26: %0d released or stored packets of channel 51, %0d abort tokens, deepest FIFO %0d, %0d ingress drops",
      stored_packets(51), u_split.tokens[52][TOKEN_ABORT], fifo_peak(), overflows());
  if (overflows() != 0) begin
    errors++;
  end
  if (u_split.tokens[52][TOKEN_ABORT] == 0 || stored_packets(51) < 10) begin
    $display("arb_review_26: the abort or the long release did not happen");
    errors++;
  end
  for (int c = 51; c <= 53; c++) begin
    if (chan_stat(c, STAT_CHAN_GAPS) != 0) begin
      $display("arb_review_26: channel %0d declared %0d gaps", c, chan_stat(c, STAT_CHAN_GAPS));
      errors++;
    end
  end
  finish_test("arb_review_26", channels, errors);
endtask

// Case 27: a channel's first packet has its sequence field hit by the bit error that also fails
// its FCS (100 becomes 100 + 2^40). On channel 54 it delivers messages before the abort mark, on
// channel 55 it is cut inside its first message. The clean packets that follow must be taken
// as a new first start, never as duplicates, and every sequence from 100 on is delivered.
task automatic arb_review_27();
  int channels[$] = '{54, 55};
  int errors;
  errors = 0;
  reset_dut();
  for (int c = 54; c <= 55; c++) begin
    Frame f;
    configure(c, 0, ARB_FIRST, 4000, 56);
    ledger.note_sent(c, 0, 100, 200);
    wait_config();
    f = make_frame(c, 1'b0, 0, 100, 10);
    f.payload[10] = f.payload[10] ^ 8'h01;
    f.aborted = 1'b1;
    f.cut_bytes = (c == 54) ? 0 : 20 + 5;
    push_frame(c - 54, f);
    send(2 + c - 54, c, 1'b1, 0, 100, 10, 400);
    for (longint s = 110; s < 200; s += 10) send(c - 54, c, 1'b0, 0, s, 10, (s == 110) ? 600 : 2);
  end
  drain();
  for (int c = 54; c <= 55; c++) begin
    int tokens;
    tokens = (c == 54) ? 1 : 0;
    if (chan_stat(c, STAT_CHAN_DUPLICATE) != 0 || u_split.tokens[c][TOKEN_SESSION] != tokens) begin
      $display(
          "arb_review_27: channel %0d counted %0d duplicates and sent %0d session tokens, expected 0 and %0d",
          c, chan_stat(c, STAT_CHAN_DUPLICATE), u_split.tokens[c][TOKEN_SESSION], tokens);
      errors++;
    end
    for (longint s = 100; s < 200; s++) begin
      if (!ledger.delivered[c].exists(Ledger::key(0, s))) begin
        $display("arb_review_27: channel %0d sequence %0d was not delivered", c, s);
        errors++;
        break;
      end
    end
  end
  if (ledger.corrupt_delivered == 0) begin
    $display("arb_review_27: channel 54's corrupted packet delivered nothing before its abort");
    errors++;
  end
  finish_test("arb_review_27", channels, errors);
endtask

// Case 27 with the report late: B's clean [100,110) restarts the session below the corrupted
// first packet before that packet's report comes back. The restart keeps the session generation,
// so the report is judged in the current session, where next is below its e, and nothing is
// declared.
task automatic arb_review_27_late();
  int   channels[$] = '{53};
  int   errors;
  Frame f;
  errors = 0;
  reset_dut();
  u_split.report_min = 300;
  configure(53, 0, ARB_FIRST, 4000, 56);
  ledger.note_sent(53, 0, 100, 200);
  wait_config();
  f = make_frame(53, 1'b0, 0, 100, 10);
  f.payload[10] = f.payload[10] ^ 8'h01;
  f.aborted = 1'b1;
  push_frame(0, f);
  send(2, 53, 1'b1, 0, 100, 10, 50);
  for (longint s = 110; s < 200; s += 10) send(0, 53, 1'b0, 0, s, 10, (s == 110) ? 600 : 2);
  drain();
  foreach (u_gap.history[i]) begin
    if (u_gap.history[i].channel == 53 && (u_gap.history[i].kind == HOLE_DECLARED ||
        (u_gap.history[i].kind == HOLE_ABORT && u_gap.history[i].declared_now))) begin
      $display("arb_review_27_late: %s [%0d, %0d) after the restart", u_gap.history[i].kind.name(),
               u_gap.history[i].lo, u_gap.history[i].hi);
      errors++;
    end
  end
  if (chan_stat(
          53, STAT_CHAN_DUPLICATE
      ) != 0 || u_split.tokens[53][TOKEN_SESSION] != 1 || u_split.live_reports != 1) begin
    $display("arb_review_27_late: %0d duplicates, %0d session tokens, %0d reports", chan_stat(
             53, STAT_CHAN_DUPLICATE), u_split.tokens[53][TOKEN_SESSION], u_split.live_reports);
    errors++;
  end
  for (longint s = 100; s < 200; s++) begin
    if (!ledger.delivered[53].exists(Ledger::key(0, s))) begin
      $display("arb_review_27_late: sequence %0d was not delivered", s);
      errors++;
      break;
    end
  end
  finish_test("arb_review_27_late", channels, errors);
endtask

// Case 28, the part seen at this unit: three replay packets of one record back to back, the
// first with a malformed message at 55. The three reach hfh_split in order, and the report of the
// first, which comes back only after the others have been sent, reaches hfh_gap as [55, 60).
task automatic arb_review_28();
  int channels[$] = '{56};
  int errors;
  int packets [3];
  int cut;
  errors = 0;
  reset_dut();
  u_split.report_min   = 60;
  u_split.report_delay = 20;
  configure(56, 0, ARB_FIRST, 300, 56);
  ledger.note_sent(56, 0, 0, 100);
  for (longint s = 0; s < 100; s += 10) begin
    if (s < 50 || s >= 80) send(0, 56, 1'b0, 0, s, 10, 2);
  end
  drain();
  push_cut_replay(56, 50, 0, 5);
  push_cut_replay(56, 60, 0, -1);
  push_cut_replay(56, 70, 0, -1);
  drain();
  for (int i = 0; i < 3; i++) packets[i] = merged_at(56, ORIGIN_REPLAY, 50 + 10 * i);
  cut = hole_event(HOLE_REPLAY, 56, 55);
  if (packets[0] < 0 || packets[1] < packets[0] || packets[2] < packets[1]) begin
    $display("arb_review_28: replay packets merged at %0d, %0d and %0d", packets[0], packets[1],
             packets[2]);
    errors++;
  end
  if (cut < 0 || u_gap.history[cut].hi != 60 || count_events(HOLE_REPLAY, 56) != 1) begin
    $display("arb_review_28: %0d replay cuts reported, expected [55, 60) alone", count_events(
             HOLE_REPLAY, 56));
    errors++;
  end else if (packets[2] >= 0 && u_gap.history[cut].seen < merged[packets[2]].cycle) begin
    $display("arb_review_28: the report came back before the third packet was sent");
    errors++;
  end
  for (longint s = 50; s < 80; s++) begin
    if (u_split.replay_seen[56].exists(s) != (s < 55 || s >= 60)) begin
      $display("arb_review_28: sequence %0d replayed %0d", s, u_split.replay_seen[56].exists(s));
      errors++;
    end
  end
  if (chan_stat(56, STAT_CHAN_MALFORMED) != 1) begin
    $display("arb_review_28: %0d malformed packets counted, expected 1", chan_stat(
             56, STAT_CHAN_MALFORMED));
    errors++;
  end
  finish_test("arb_review_28", channels, errors);
endtask

// Case 29: A and B copies of two channels in lockstep on all four ports, so four headers arrive
// in the same cycle. Every packet's first merged beat must leave within 24 cycles of its first
// payload word at the port.
task automatic arb_review_29();
  int channels[$] = '{57, 58};
  int errors;
  int worst;
  errors = 0;
  reset_dut();
  configure(57, 0, ARB_FIRST, 4000, 56);
  configure(58, 0, ARB_FIRST, 4000, 56);
  ledger.note_sent(57, 0, 0, 480);
  ledger.note_sent(58, 0, 0, 480);
  send(0, 57, 1'b0, 0, 0, 8);
  send(1, 58, 1'b0, 0, 0, 8);
  drain();
  latencies.delete();
  clear_probes();
  for (int p = 0; p < 4; p++) set_port_mode(p, 1, 0);
  for (longint s = 8; s < 480; s += 8) begin
    send(0, 57, 1'b0, 0, s, 8);
    send(1, 58, 1'b0, 0, s, 8);
    send(2, 57, 1'b1, 0, s, 8);
    send(3, 58, 1'b1, 0, s, 8);
  end
  drain();
  for (int p = 0; p < 4; p++) set_port_mode(p, 0, 0);
  print_latency("arb_review_29");
  worst = 0;
  foreach (latencies[i]) if (latencies[i] > worst) worst = latencies[i];
  if (worst > 24 || latencies.size() < 100) begin
    $display("arb_review_29: worst first-beat delay %0d cycles over %0d packets, bound 24", worst,
             latencies.size());
    errors++;
  end
  if (overflows() != 0) begin
    $display("arb_review_29: %0d ingress drops", overflows());
    errors++;
  end
  finish_test("arb_review_29", channels, errors);
endtask

// Line B's first packet [1,2) is cut by an FCS error and undone, and its [2,7) starts the session.
// Line A's [1,2), decided while that start is still unconfirmed, lies below it by less than 2^31,
// so it is a duplicate and never moves next back below what [2,7) delivered.
task automatic arb_restart_below_start();
  int channels[$] = '{25};
  int errors;
  errors = 0;
  reset_dut();
  length_min = 200;
  length_max = 200;
  configure(25, 0, ARB_FIRST, 3000, 56);
  ledger.note_sent(25, 0, 1, 7);
  send(0, 25, 1'b1, 0, 1, 1, 0, 1'b1, 20 + 5);
  send(0, 25, 1'b1, 0, 2, 5, 40);
  send(2, 25, 1'b0, 0, 1, 1, 52);
  send(2, 25, 1'b0, 0, 2, 5, 0);
  drain();
  for (longint s = 2; s < 7; s++) begin
    if (!ledger.delivered[25].exists(Ledger::key(0, s))) begin
      $display("arb_restart_below_start: sequence %0d was not delivered", s);
      errors++;
    end
  end
  if (u_split.tokens[25][TOKEN_SESSION] != 0 || chan_stat(25, STAT_CHAN_SESSIONS) != 1) begin
    $display("arb_restart_below_start: %0d session tokens and %0d sessions, expected 0 and 1",
             u_split.tokens[25][TOKEN_SESSION], chan_stat(25, STAT_CHAN_SESSIONS));
    errors++;
  end
  finish_test("arb_restart_below_start", channels, errors);
endtask

// Line A starts session 1 with [1,51). Line B, still on the old session 0, sends [7000,7002)
// while that start is unconfirmed and replaces it, then moves to session 1 itself. Its copy of
// [1,51) resumes session 1 from 51, and the live packets from 51 on are applied.
task automatic arb_lagging_old_session();
  int channels[$] = '{32};
  int errors;
  errors = 0;
  reset_dut();
  configure(32, 0, ARB_FIRST, 3000, 56);
  ledger.note_sent(32, 1, 1, 69);
  ledger.note_sent(32, 0, 7000, 7002);
  send(0, 32, 1'b0, 1, 1, 50);
  send(1, 32, 1'b1, 0, 7000, 2, 30);
  send(1, 32, 1'b1, 1, 1, 50, 0);
  for (longint s = 51; s < 69; s += 3) begin
    send(0, 32, 1'b0, 1, s, 3, 2);
    send(1, 32, 1'b1, 1, s, 3, 2);
  end
  drain();
  for (longint s = 51; s < 69; s++) begin
    if (!ledger.delivered[32].exists(Ledger::key(1, s))) begin
      $display("arb_lagging_old_session: live sequence %0d of session 1 was not delivered", s);
      errors++;
    end
  end
  if (u_split.tokens[32][TOKEN_SESSION] != 2 || chan_stat(32, STAT_CHAN_SESSIONS) != 2) begin
    $display("arb_lagging_old_session: %0d session tokens and %0d sessions, expected 2 and 2",
             u_split.tokens[32][TOKEN_SESSION], chan_stat(32, STAT_CHAN_SESSIONS));
    errors++;
  end
  finish_test("arb_lagging_old_session", channels, errors);
endtask

// A first packet whose message 0 has length zero ends with a good FCS. hfh_split reports it
// malformed with nothing delivered, so the start is undone without an event or a count. A later
// packet of another session then starts the channel afresh, with no token.
task automatic arb_malformed_first();
  int   channels[$] = '{44};
  int   errors;
  Frame f;
  errors = 0;
  reset_dut();
  configure(44, 0, ARB_FIRST, 3000, 56);
  wait_config();
  f = make_frame(44, 1'b0, 2, 5000, 3);
  f.payload[20] = 8'hFF;
  f.payload[21] = 8'hFE;
  push_frame(0, f);
  drain();
  if (chan_stat(
          44, STAT_CHAN_SESSIONS
      ) != 0 || chan_stat(
          44, STAT_CHAN_MALFORMED
      ) != 1 || chan_stat(
          44, STAT_CHAN_GAPS
      ) != 0 || u_gap.history.size() != 0) begin
    $display("arb_malformed_first: sessions %0d malformed %0d gaps %0d hole events %0d", chan_stat(
             44, STAT_CHAN_SESSIONS), chan_stat(44, STAT_CHAN_MALFORMED), chan_stat(
             44, STAT_CHAN_GAPS), u_gap.history.size());
    errors++;
  end
  ledger.note_sent(44, 3, 6000, 6006);
  send(0, 44, 1'b0, 3, 6000, 3, 10);
  send(0, 44, 1'b0, 3, 6003, 3, 2);
  drain();
  if (u_split.tokens[44][TOKEN_SESSION] != 0 || chan_stat(44, STAT_CHAN_SESSIONS) != 1) begin
    $display("arb_malformed_first: %0d session tokens and %0d sessions after the next start",
             u_split.tokens[44][TOKEN_SESSION], chan_stat(44, STAT_CHAN_SESSIONS));
    errors++;
  end
  finish_test("arb_malformed_first", channels, errors);
endtask

// Line A's first packet [900,950) of session 1 is still arriving when line B's [10,12) of
// session 2 replaces the unconfirmed start. Session 1 never took hold, so the session token's
// event is the only session event and STAT_CHAN_SESSIONS counts it once.
task automatic arb_replaced_start();
  int channels[$] = '{45};
  int errors;
  int session_events;
  errors = 0;
  reset_dut();
  configure(45, 0, ARB_FIRST, 3000, 56);
  ledger.note_sent(45, 1, 900, 950);
  ledger.note_sent(45, 2, 10, 12);
  send(0, 45, 1'b0, 1, 900, 50);
  send(1, 45, 1'b1, 2, 10, 2, 46);
  drain();
  session_events = 0;
  foreach (u_gap.history[i]) begin
    if (u_gap.history[i].channel == 45 && u_gap.history[i].kind == HOLE_SESSION) begin
      session_events++;
      if (!u_gap.history[i].token_sent || u_gap.history[i].session != 1) begin
        $display("arb_replaced_start: session event of session %0d, token sent %0d",
                 u_gap.history[i].session, u_gap.history[i].token_sent);
        errors++;
      end
    end
  end
  if (session_events != 1 || chan_stat(45, STAT_CHAN_SESSIONS) != 1) begin
    $display("arb_replaced_start: %0d session events and %0d sessions, expected 1 and 1",
             session_events, chan_stat(45, STAT_CHAN_SESSIONS));
    errors++;
  end
  finish_test("arb_replaced_start", channels, errors);
endtask

// SESSIONS THAT TOOK HOLD
// Line A starts session 1 with [1,4) and [4,7), and the start takes hold at the second header.
// Line B, still on the old session 0, then sends [7000,7002), which takes effect at its clean end
// and replaces session 1 after it took hold. B's later packets of session 1 are on the line that
// started session 0, so session 1 is the newer one and resumes at the end of such a packet.

typedef struct {
  bit     token_sent;
  int     session;
  longint lo;           // and hi
  int     new_session;  // with a token
  longint new_first;
} session_note_t;

// The session events of a channel, in the order the gap model took them
function automatic int check_session_events(input string name, input int channel,
                                            input session_note_t expected[$]);
  int errors;
  int n;
  errors = 0;
  n = 0;
  foreach (u_gap.history[i]) begin
    if (u_gap.history[i].channel != channel || u_gap.history[i].kind != HOLE_SESSION) continue;
    if (n >= expected.size() || u_gap.history[i].token_sent != expected[n].token_sent ||
        u_gap.history[i].session != expected[n].session || u_gap.history[i].lo != expected[n].lo ||
        u_gap.history[i].hi != expected[n].lo || expected[n].token_sent &&
        (u_gap.history[i].new_session != expected[n].new_session ||
         u_gap.history[i].new_first != expected[n].new_first)) begin
      $display(
          "%s: session event %0d has token %0d, session %0d [%0d, %0d), new session %0d from %0d",
          name, n, u_gap.history[i].token_sent, u_gap.history[i].session, u_gap.history[i].lo,
          u_gap.history[i].hi, u_gap.history[i].new_session, u_gap.history[i].new_first);
      errors++;
    end
    n++;
  end
  if (n != expected.size()) begin
    $display("%s: %0d session events, expected %0d", name, n, expected.size());
    errors++;
  end
  return errors;
endfunction

// Session 1 taken hold on A, then replaced by B's [7000,7002) of session 0
task automatic held_start_replaced(input int channel);
  reset_dut();
  configure(channel, 0, ARB_FIRST, 60000, 56);
  ledger.note_sent(channel, 0, 7000, 7002);
  send(0, channel, 1'b0, 1, 1, 3);
  send(0, channel, 1'b0, 1, 4, 3);
  drain();
  send(1, channel, 1'b1, 0, 7000, 2);
  drain();
endtask

// Sessions counted and session tokens sent on a channel
function automatic int check_session_counts(input string name, input int channel,
                                            input int sessions, input int tokens);
  if (chan_stat(
          channel, STAT_CHAN_SESSIONS
      ) != sessions || u_split.tokens[channel][TOKEN_SESSION] != tokens) begin
    $display("%s: %0d sessions and %0d session tokens, expected %0d and %0d", name, chan_stat(
             channel, STAT_CHAN_SESSIONS), u_split.tokens[channel][TOKEN_SESSION], sessions,
             tokens);
    return 1;
  end
  return 0;
endfunction

function automatic int check_live_delivered(input string name, input int channel, input longint lo,
                                            input longint hi);
  int errors;
  errors = 0;
  for (longint s = lo; s < hi; s++) begin
    if (!ledger.delivered[channel].exists(Ledger::key(1, s))) begin
      $display("%s: live sequence %0d of session 1 was not delivered", name, s);
      errors++;
    end
  end
  return errors;
endfunction

// B sends session 1's [1,4) and [4,7), then both lines carry [7,25) in packets of three. A waits
// until B's [1,4) has ended, because a packet of session 1 on A before the resume would only be
// reported. [1,4) is stored whole and resumes session 1 from 7 at its end, with nothing kept.
task automatic arb_held_resume();
  int            channels[$] = '{31};
  int            errors;
  int            stored;
  session_note_t expected[$];
  errors = 0;
  held_start_replaced(31);
  ledger.note_sent(31, 1, 1, 25);
  send(1, 31, 1'b1, 1, 1, 3);
  send(1, 31, 1'b1, 1, 4, 3);
  for (longint s = 7; s < 25; s += 3) begin
    send(0, 31, 1'b0, 1, s, 3, (s == 7) ? 60 : 2);
    send(1, 31, 1'b1, 1, s, 3, 2);
  end
  drain();
  errors += check_live_delivered("arb_held_resume", 31, 7, 25);
  errors += check_session_counts("arb_held_resume", 31, 3, 2);
  stored = 0;
  foreach (decision_log[i]) begin
    if (decision_log[i].port == 1 && decision_log[i].decision.first_seq == 1 &&
        decision_log[i].decision.action == hfh_arb_pkg::DECIDE_STORE &&
        decision_log[i].decision.end_kind == hfh_arb_pkg::END_PROVISIONAL) begin
      stored++;
    end
  end
  if (stored != 1) begin
    $display("arb_held_resume: B's [1,4) of session 1 stored provisionally %0d times", stored);
    errors++;
  end
  expected = '{
      '{token_sent: 0, session: 1, lo: 1, new_session: 0, new_first: 0},
      '{token_sent: 1, session: 1, lo: 7, new_session: 0, new_first: 7000},
      '{token_sent: 1, session: 0, lo: 7002, new_session: 1, new_first: 7}
  };
  errors += check_session_events("arb_held_resume", 31, expected);
  finish_test("arb_held_resume", channels, errors);
endtask

// B's first packet of session 1 is [4,10), past the end 7 reported for it. At its end the resume
// releases [7,10) from the buffer after the session token, trimmed by three messages.
task automatic arb_held_resume_trim();
  int            channels[$] = '{31};
  int            errors;
  int            first;
  session_note_t expected[$];
  errors = 0;
  held_start_replaced(31);
  ledger.note_sent(31, 1, 1, 22);
  send(1, 31, 1'b1, 1, 4, 6);
  drain();
  for (longint s = 10; s < 22; s += 3) begin
    send(0, 31, 1'b0, 1, s, 3, 2);
    send(1, 31, 1'b1, 1, s, 3, 2);
  end
  drain();
  errors += check_live_delivered("arb_held_resume_trim", 31, 7, 22);
  errors += check_session_counts("arb_held_resume_trim", 31, 3, 2);
  first = merged_at(31, ORIGIN_B, 7);
  if (first < 0 || merged[first].source != 4 || merged[first].skip != 3 ||
      merged[first].count != 3 || chan_stat(
          31, STAT_CHAN_TRIMMED
      ) != 1) begin
    $display(
        "arb_held_resume_trim: [7,10) not released from the buffer as skip 3 count 3, %0d trims",
        chan_stat(31, STAT_CHAN_TRIMMED));
    errors++;
  end
  expected = '{
      '{token_sent: 0, session: 1, lo: 1, new_session: 0, new_first: 0},
      '{token_sent: 1, session: 1, lo: 7, new_session: 0, new_first: 7000},
      '{token_sent: 1, session: 0, lo: 7002, new_session: 1, new_first: 7}
  };
  errors += check_session_events("arb_held_resume_trim", 31, expected);
  finish_test("arb_held_resume_trim", channels, errors);
endtask

// B's [1,4) of session 1 ends with an abort mark, so it changes nothing. Its clean [4,7) then
// resumes session 1 at its end, and the live packets from 7 on are applied.
task automatic arb_held_resume_abort();
  int            channels[$] = '{31};
  int            errors;
  session_note_t expected[$];
  errors = 0;
  held_start_replaced(31);
  ledger.note_sent(31, 1, 1, 19);
  send(1, 31, 1'b1, 1, 1, 3, 0, 1'b1);
  drain();
  errors += check_session_counts("arb_held_resume_abort", 31, 2, 1);
  send(1, 31, 1'b1, 1, 4, 3);
  drain();
  for (longint s = 7; s < 19; s += 3) begin
    send(0, 31, 1'b0, 1, s, 3, 2);
    send(1, 31, 1'b1, 1, s, 3, 2);
  end
  drain();
  errors += check_live_delivered("arb_held_resume_abort", 31, 7, 19);
  errors += check_session_counts("arb_held_resume_abort", 31, 3, 2);
  expected = '{
      '{token_sent: 0, session: 1, lo: 1, new_session: 0, new_first: 0},
      '{token_sent: 1, session: 1, lo: 7, new_session: 0, new_first: 7000},
      '{token_sent: 1, session: 0, lo: 7002, new_session: 1, new_first: 7}
  };
  errors += check_session_events("arb_held_resume_abort", 31, expected);
  finish_test("arb_held_resume_abort", channels, errors);
endtask

task automatic run_rule_tests(input string only);
  if (only == "" || only == "arb_second_break") arb_second_break();
  if (only == "" || only == "arb_declare_reopens") arb_declare_reopens();
  if (only == "" || only == "arb_far_ahead") arb_far_ahead();
  if (only == "" || only == "arb_buffer_full") arb_buffer_full();
  if (only == "" || only == "arb_cut_before_kept") arb_cut_before_kept();
  if (only == "" || only == "arb_review_25") arb_review_25();
  if (only == "" || only == "arb_review_26") arb_review_26();
  if (only == "" || only == "arb_review_27") arb_review_27();
  if (only == "" || only == "arb_review_27_late") arb_review_27_late();
  if (only == "" || only == "arb_review_28") arb_review_28();
  if (only == "" || only == "arb_review_29") arb_review_29();
  if (only == "" || only == "arb_restart_below_start") arb_restart_below_start();
  if (only == "" || only == "arb_lagging_old_session") arb_lagging_old_session();
  if (only == "" || only == "arb_malformed_first") arb_malformed_first();
  if (only == "" || only == "arb_replaced_start") arb_replaced_start();
  if (only == "" || only == "arb_held_resume") arb_held_resume();
  if (only == "" || only == "arb_held_resume_trim") arb_held_resume_trim();
  if (only == "" || only == "arb_held_resume_abort") arb_held_resume_abort();
endtask
