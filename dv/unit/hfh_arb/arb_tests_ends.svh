// Tests of packet ends decided against the state of their own cycle, included in tb_hfh_arb.

task automatic wait_taken(input int cycles = 50);
  wait_ports_idle();
  repeat (cycles) @(posedge clk);
endtask

// End request of a channel's packet with a first sequence, -1 if none
function automatic int end_taken(input int channel, input longint first);
  foreach (end_log[i]) begin
    if (int'(end_log[i].req.head.channel) == channel && longint'(end_log[i].req.head.first) == first)
      return i;
  end
  return -1;
endfunction

// PROVISIONAL PACKETS
// A's [9,11) is decided beyond a second break past the run [5,7), and B's [3,5), decided a few
// cycles later, fills the hole before A's packet ends. Decided at its last beat, A's packet
// opens [7,9) and becomes the run, B's [7,9) fills that hole, and nothing is declared.
task automatic arb_provisional_refill();
  int     channels   [$] = '{3};
  int     errors;
  int     opened;
  longint ahead_head;
  longint fill_head;
  longint seen;
  errors = 0;
  reset_dut();
  configure(3, 0, ARB_FIRST, 6000, 4);
  ledger.note_sent(3, 0, 1, 19);

  // Hole [3,5) below the run [5,7)
  send(0, 3, 1'b0, 0, 1, 2);
  wait_taken();
  send(0, 3, 1'b0, 0, 5, 2);
  wait_hole_open(3, 3, seen);
  wait_taken();
  send(2, 3, 1'b1, 0, 1, 2);
  wait_taken();

  // A long packet, so that its last beat comes well after B's fill is decided
  length_min = 64;
  length_max = 64;
  send(0, 3, 1'b0, 0, 9, 2);
  length_min = 24;
  length_max = 24;
  send(2, 3, 1'b1, 0, 3, 2, 3);
  wait_taken();
  ahead_head = head_taken(0, 3, 9);
  fill_head  = head_taken(2, 3, 3);
  $display("arb_provisional_refill: B's fill decided %0d cycles after A's [9,11)",
           fill_head - ahead_head);
  if (ahead_head < 0 || fill_head <= ahead_head || fill_head > ahead_head + 8) begin
    $display("arb_provisional_refill: headers taken at %0d and %0d, not in the intended order",
             ahead_head, fill_head);
    errors++;
  end

  send(0, 3, 1'b0, 0, 11, 2);
  send(2, 3, 1'b1, 0, 5, 2);
  wait_taken();
  send(0, 3, 1'b0, 0, 13, 2);
  wait_taken();
  send(2, 3, 1'b1, 0, 7, 2);
  wait_taken();
  send(0, 3, 1'b0, 0, 15, 2);
  wait_taken();
  send(0, 3, 1'b0, 0, 17, 2);
  wait_taken();
  for (longint s = 9; s < 19; s += 2) begin
    send(2, 3, 1'b1, 0, s, 2);
    wait_taken();
  end
  repeat (7000) @(posedge clk);
  drain();

  opened = hole_event(HOLE_OPEN, 3, 7);
  if (opened < 0 || u_gap.history[opened].hi != 9) begin
    $display("arb_provisional_refill: A's [9,11) opened [7, %0d) at its end, expected [7, 9)",
             (opened < 0) ? -1 : u_gap.history[opened].hi);
    errors++;
  end
  if (merged_at(3, ORIGIN_A, 9) < 0) begin
    $display("arb_provisional_refill: A's [9,11) was not released from the buffer");
    errors++;
  end
  if (chan_stat(
          3, STAT_CHAN_BUFFER_FULL
      ) != 0 || chan_stat(
          3, STAT_CHAN_GAPS
      ) != 0 || count_events(
          HOLE_DECLARED, 3
      ) != 0) begin
    $display("arb_provisional_refill: %0d buffer shortages, %0d gaps, %0d declared, expected none",
             chan_stat(3, STAT_CHAN_BUFFER_FULL), chan_stat(3, STAT_CHAN_GAPS), count_events(
             HOLE_DECLARED, 3));
    errors++;
  end
  finish_test("arb_provisional_refill", channels, errors);
endtask

// Channels 6 and 7 hold 48 and 8 ahead pages, so only the reserve is free when A's [20,60) of
// channel 5 arrives with [10,20) missing. It gets no page, and B's [10,20), decided a few cycles
// later, turns it into a fill long before its last beat. Dropped at its end for lack of pages, it
// counts STAT_CHAN_BUFFER_FULL once and opens [20,60), which B's copy then fills.
task automatic arb_reserve_fill();
  int     channels  [$] = '{5, 6, 7};
  int     errors;
  int     ended;
  int     opened;
  longint fill_head;
  errors = 0;
  reset_dut();
  configure(5, 0, ARB_FIRST, 60000, 56);
  configure(6, 0, ARB_FIRST, 60000, 56);
  configure(7, 0, ARB_FIRST, 60000, 56);
  ledger.note_sent(5, 0, 0, 60);
  ledger.note_sent(6, 0, 0, 530);
  ledger.note_sent(7, 0, 0, 130);

  // Runs of 48 and 8 pages above lost [10,50)
  for (int c = 5; c <= 7; c++) begin
    send(0, c, 1'b0, 0, 0, 10);
    send(2, c, 1'b1, 0, 0, 10);
  end
  wait_taken();
  for (longint s = 50; s < 530; s += 40) begin
    send(0, 6, 1'b0, 0, s, 40);
    if (s < 130) send(1, 7, 1'b0, 0, s, 40);
  end
  wait_taken();
  if (u_dut.u_buffer.u_pages.free_count != 8) begin
    $display("arb_reserve_fill: %0d pages free before channel 5's packet, expected 8",
             u_dut.u_buffer.u_pages.free_count);
    errors++;
  end

  // Pageless [20,60) filled under it
  send(1, 5, 1'b0, 0, 20, 40);
  send(3, 5, 1'b1, 0, 10, 10, 12);
  wait_taken();
  ended     = end_taken(5, 20);
  fill_head = head_taken(3, 5, 10);
  if (ended < 0 || end_log[ended].req.pages != 0 || fill_head < 0 ||
      fill_head + 50 > end_log[ended].cycle) begin
    $display("arb_reserve_fill: A's [20,60) ended with %0d pages at %0d, B's fill taken at %0d",
             (ended < 0) ? -1 : int'(end_log[ended].req.pages),
             (ended < 0) ? -1 : end_log[ended].cycle, fill_head);
    errors++;
  end

  // Refills from B
  send(3, 5, 1'b1, 0, 20, 40);
  send(2, 6, 1'b1, 0, 10, 40);
  send(2, 7, 1'b1, 0, 10, 40);
  drain(400, 200_000);

  opened = hole_event(HOLE_OPEN, 5, 20);
  if (opened < 0 || u_gap.history[opened].hi != 60 || count_events(HOLE_OPEN, 5) != 1) begin
    $display("arb_reserve_fill: opened %0d holes, [20, %0d) at A's end, expected [20, 60)",
             count_events(HOLE_OPEN, 5), (opened < 0) ? -1 : u_gap.history[opened].hi);
    errors++;
  end
  if (merged_at(5, ORIGIN_A, 20) >= 0 || merged_at(5, ORIGIN_B, 20) < 0) begin
    $display("arb_reserve_fill: [20,60) was not dropped on A and released from B");
    errors++;
  end
  for (int c = 5; c <= 7; c++) begin
    int full;
    full = (c == 5) ? 1 : 0;
    if (chan_stat(c, STAT_CHAN_BUFFER_FULL) != full || chan_stat(c, STAT_CHAN_GAPS) != 0) begin
      $display(
          "arb_reserve_fill: channel %0d counted %0d shortages and %0d gaps, expected %0d and 0",
          c, chan_stat(c, STAT_CHAN_BUFFER_FULL), chan_stat(c, STAT_CHAN_GAPS), full);
      errors++;
    end
  end
  finish_test("arb_reserve_fill", channels, errors);
endtask

// FRAMES CUT AROUND THE HEADER FIELDS
// Template 0 has its last field byte at 17. Channels 60 and 61 take a heartbeat five beyond
// next with an FCS error, as hfh_hdr sends it (two whole words and an empty close) and with its
// last bytes on the marked word. Channels 62 and 63 take a four-message packet whose abort mark
// comes after the fields, so it is decided and reopens [10,14) for B. On channel 57 the mark
// comes on the word that would have carried the count, and on channel 58 the frame ends there
// with no mark, which alone counts STAT_CHAN_MALFORMED.
task automatic arb_cut_header();
  int channels[$] = '{57, 58, 60, 61, 62, 63};
  int errors;
  errors = 0;
  reset_dut();
  foreach (channels[i]) begin
    configure(channels[i], 0, ARB_FIRST, 4000, 56);
    ledger.note_sent(channels[i], 0, 0, 20);
    send(i % 2, channels[i], 1'b0, 0, 0, 10);
  end
  wait_taken();

  set_empty_close(1);
  send(0, 60, 1'b0, 0, 15, 0, 0, 1'b1);
  send(0, 62, 1'b0, 0, 10, 4, 0, 1'b1, 24);
  send(1, 57, 1'b0, 0, 10, 4, 0, 1'b1, 22);
  wait_taken();
  set_empty_close(0);
  send(1, 61, 1'b0, 0, 15, 0, 0, 1'b1);
  send(1, 63, 1'b0, 0, 10, 4, 0, 1'b1, 22);
  send(0, 58, 1'b0, 0, 10, 4, 0, 1'b0, 14);
  wait_taken(200);

  foreach (channels[i]) begin
    send(2 + i % 2, channels[i], 1'b1, 0, 10, 4);
    send(2 + i % 2, channels[i], 1'b1, 0, 14, 6);
  end
  drain();

  foreach (channels[i]) begin
    int channel;
    int malformed;
    channel   = channels[i];
    malformed = (channel == 58) ? 1 : 0;
    if (chan_stat(channel, STAT_CHAN_MALFORMED) != malformed) begin
      $display("arb_cut_header: channel %0d counted %0d malformed packets, expected %0d", channel,
               chan_stat(channel, STAT_CHAN_MALFORMED), malformed);
      errors++;
    end
    if (chan_stat(channel, STAT_CHAN_GAPS) != 0 || count_events(HOLE_OPEN, channel) != 0) begin
      $display("arb_cut_header: channel %0d declared %0d gaps and opened %0d holes", channel,
               chan_stat(channel, STAT_CHAN_GAPS), count_events(HOLE_OPEN, channel));
      errors++;
    end
  end
  for (int channel = 62; channel <= 63; channel++) begin
    int reopened;
    reopened = hole_event(HOLE_ABORT, channel, 10);
    if (head_taken(
            channel % 2, channel, 10
        ) < 0 || reopened < 0 || u_gap.history[reopened].hi != 14 ||
            u_gap.history[reopened].declared_now) begin
      $display("arb_cut_header: channel %0d did not decide A's cut [10,14) and reopen it", channel);
      errors++;
    end
    if (merged_at(channel, ORIGIN_B, 10) < 0) begin
      $display("arb_cut_header: channel %0d did not take B's [10,14) as the fill", channel);
      errors++;
    end
  end
  if (head_taken(1, 57, 10) >= 0 || count_events(HOLE_ABORT, 57) != 0) begin
    $display("arb_cut_header: channel 57 decided a header whose fields never arrived");
    errors++;
  end
  finish_test("arb_cut_header", channels, errors);
endtask

task automatic run_end_tests(input string only);
  if (only == "" || only == "arb_provisional_refill") arb_provisional_refill();
  if (only == "" || only == "arb_reserve_fill") arb_reserve_fill();
  if (only == "" || only == "arb_cut_header") arb_cut_header();
endtask
