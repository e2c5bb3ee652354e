// Unit testbench of the receive port crossing.

module tb_hfh_rx;

  import hfh_pkg::*;

  localparam int unsigned PORT = 1;
  localparam int unsigned CORE_HALF = 833;  // 600 MHz
  localparam int unsigned RX_HALF = 1280;  // 390.625 MHz
  localparam int unsigned MAX_FRAMES = 1 << 14;
  localparam int unsigned STAMP_MIN = 1;  // core cycles from the first write to the stamp
  localparam int unsigned STAMP_MAX = 5;
  localparam int unsigned SETTLE = 480;  // core cycles after which a sent frame must have arrived
  localparam int unsigned MAX_FRAME_BEATS = 190;  // 1,518 bytes
  localparam int unsigned MAX_FRAME_CYCLES = 292;  // core cycles for 190 beats at 25 Gb/s
  localparam int unsigned FOUR_MESSAGE_BEATS = 20;  // headers and four 24-byte messages
  localparam int unsigned LATE_LIVE_PS[2] = '{600, 1700};
  localparam int unsigned RESET_AFTER_BEAT[6] = '{1, 3, 5, 8, 12, 15};
  localparam int unsigned WATCHDOG = 400_000;
  localparam int unsigned STAT_PORT = PORT_STAT_BASE + 16 * PORT;

  typedef enum int {
    OUT_NONE,
    OUT_GOOD,
    OUT_FCS,
    OUT_CUT
  } outcome_e;

  // CLOCKS AND RESETS
  logic clk = 1'b0;
  logic rx_clk = 1'b0;
  logic rst_n = 1'b1;
  logic rx_rst_n = 1'b1;
  int unsigned seed = 1;
  longint core_cycle = 0;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
  end

  always #(CORE_HALF) clk = !clk;

  initial begin
    #($urandom_range(2000, 1));
    forever #(RX_HALF) rx_clk = !rx_clk;
  end

  always @(posedge clk) core_cycle <= core_cycle + 1;

  // DUT
  logic [RX_DATA_W-1:0] tdata = '0;
  logic [RX_KEEP_W-1:0] tkeep = '0;
  logic tlast = 1'b0;
  logic tuser = 1'b0;
  logic tvalid = 1'b0;
  logic tready;
  logic accept_enable = 1'b0;
  logic beat_valid;
  logic beat_ready = 1'b0;
  rx_beat_t beat;
  stat_inc_t [4:0] stat_inc;

  hfh_rx #(
      .PORT(PORT)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .rx_clk       (rx_clk),
      .rx_rst_n     (rx_rst_n),
      .s_axis_tdata (tdata),
      .s_axis_tkeep (tkeep),
      .s_axis_tlast (tlast),
      .s_axis_tuser (tuser),
      .s_axis_tvalid(tvalid),
      .s_axis_tready(tready),
      .time_now     (core_cycle),
      .accept_enable(accept_enable),
      .beat_valid   (beat_valid),
      .beat_ready   (beat_ready),
      .beat         (beat),
      .stat_inc     (stat_inc)
  );

  // FRAME MODEL
  int unsigned frame_beats[MAX_FRAMES];
  int unsigned frame_tail_bytes[MAX_FRAMES];
  bit frame_fcs[MAX_FRAMES];
  bit frame_sent[MAX_FRAMES];
  longint frame_first_time[MAX_FRAMES];
  longint frame_done_time[MAX_FRAMES];
  int unsigned frame_epoch[MAX_FRAMES];
  outcome_e frame_outcome[MAX_FRAMES];

  function automatic logic [63:0] beat_word(int unsigned id, int unsigned index);
    logic [15:0] mix;
    mix = 16'(id * 16'h9e37) ^ 16'(index * 16'h7f4b) ^ 16'h5a5a;
    return {id[31:0], index[15:0], mix};
  endfunction

  function automatic logic [7:0] keep_of(int unsigned bytes);
    return 8'((9'd1 << bytes) - 1);
  endfunction

  // MAC MODEL
  int unsigned mac_id = 0;
  int unsigned mac_beat = 0;
  bit mac_active = 1'b0;
  int unsigned mac_gap = 0;
  bit mac_run = 1'b0;
  int unsigned knob_min_beats = 8;
  int unsigned knob_max_beats = 24;
  int unsigned knob_short_pct = 0;
  int unsigned knob_gap_max = 3;
  int unsigned knob_hole_pct = 0;
  int unsigned knob_fcs_pct = 10;
  int unsigned knob_ready_pct = 100;
  int unsigned epoch = 0;  // resets so far
  int errors = 0;

  task automatic start_frame();
    int unsigned beats;
    beats = ($urandom_range(99) < knob_short_pct) ? $urandom_range(7, 1) :
        $urandom_range(knob_max_beats, knob_min_beats);
    frame_beats[mac_id] = beats;
    frame_tail_bytes[mac_id] = $urandom_range(8, 1);
    frame_fcs[mac_id] = ($urandom_range(99) < knob_fcs_pct);
    frame_sent[mac_id] = 1'b0;
    frame_outcome[mac_id] = OUT_NONE;
    mac_active = 1'b1;
    mac_beat = 0;
  endtask

  // The MAC shares the port reset, so even a pulse between two clock edges abandons its frame
  always @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      if (mac_active) begin
        mac_id++;
      end
      mac_active = 1'b0;
      mac_gap = 0;
      tvalid <= 1'b0;
    end else begin
      if (tvalid && tready) begin
        if (mac_beat == 0) begin
          frame_first_time[mac_id] = core_cycle;
          frame_epoch[mac_id] = epoch;
        end
        mac_beat++;
        if (tlast) begin
          frame_sent[mac_id] = 1'b1;
          frame_done_time[mac_id] = core_cycle;
          mac_active = 1'b0;
          mac_id++;
          mac_gap = $urandom_range(knob_gap_max);
        end
      end
      if (!mac_active && mac_run) begin
        if (mac_gap == 0) begin
          start_frame();
        end else begin
          mac_gap--;
        end
      end
      if (!mac_active) begin
        tvalid <= 1'b0;
      end else if (!(tvalid && !tready)) begin
        if (mac_beat != 0 && $urandom_range(99) < knob_hole_pct) begin
          tvalid <= 1'b0;
        end else begin
          tvalid <= 1'b1;
          tdata <= beat_word(mac_id, mac_beat);
          tlast <= (mac_beat == frame_beats[mac_id] - 1);
          tkeep <= (mac_beat == frame_beats[mac_id] - 1) ? keep_of(
              frame_tail_bytes[mac_id]
          ) : 8'hff;
          tuser <= (mac_beat == frame_beats[mac_id] - 1) && frame_fcs[mac_id];
        end
      end
    end
  end

  // No transfer while either side is in reset. The first edges are skipped because a reset that
  // is low from time zero reaches flops only at their first clock edge in simulation.
  // A reset that falls in the same time step as the edge is checked one edge later.
  int unsigned rx_edges = 0;
  bit in_reset_before = 1'b0;

  always @(posedge rx_clk) begin
    rx_edges <= rx_edges + 1;
    in_reset_before <= !rx_rst_n || !rst_n;
    if (rx_edges > 2 && in_reset_before && (!rx_rst_n || !rst_n) && tready) begin
      $error("tready high during reset");
      errors++;
    end
  end

  // LATE LIVE CROSSING
  // A delayed copy of rx_live is forced onto its synchronizer input. 600 ps is within the
  // crossing constraint, and 1,700 ps stands for a synchronizer that resolves a cycle late.
  int unsigned live_delay = 0;
  logic live_route = 1'b0;

  always @(dut.rx_live) live_route <= #(live_delay) dut.rx_live;

  // SINK AND CHECKER
  bit sink_open = 1'b0;
  int unsigned sink_id = 0;
  int unsigned sink_index = 0;
  logic [63:0] sink_stamp = '0;
  int unsigned last_id = 0;
  bit any_seen = 1'b0;
  int unsigned stamp_histogram[STAMP_MAX+2];
  int unsigned crossing_histogram[8];  // first beat out, in cycles after its write, sink ready
  int unsigned frames_out = 0;
  int unsigned closes_out = 0;

  task automatic fail(string text);
    $fatal(1, "FAIL: %s (frame %0d beat %0d, cycle %0d)", text, sink_id, sink_index, core_cycle);
  endtask

  task automatic check_beat();
    logic [63:0] expected;
    longint delay;
    if (beat.first) begin
      if (sink_open) fail("first beat inside an open frame");
      sink_id = beat.data[63:32];
      sink_index = 0;
      if (any_seen && sink_id <= last_id) fail("frame out of order or repeated");
      if (sink_id >= mac_id + 1) fail("frame id never sent");
      if (beat.data[31:16] != 16'd0) fail("frame starts with a later beat");
      last_id = sink_id;
      any_seen = 1'b1;
      sink_open = 1'b1;
      sink_stamp = beat.stamp;
      frames_out++;
      if (knob_ready_pct == 100)
        crossing_histogram[(core_cycle - frame_first_time[sink_id] > 7) ?
          7 : core_cycle - frame_first_time[sink_id]]++;
      delay = beat.stamp - frame_first_time[sink_id];
      if (delay < STAMP_MIN || delay > STAMP_MAX) begin
        fail($sformatf("stamp %0d cycles after the first beat", delay));
      end else begin
        stamp_histogram[delay]++;
      end
    end else if (!sink_open) begin
      fail("beat outside a frame");
      return;
    end else if (beat.stamp != sink_stamp) begin
      fail("stamp changed inside a frame");
    end
    if (beat.last && beat.aborted && beat.keep == '0) begin
      if (beat.first) fail("close mark on a first beat");
      frame_outcome[sink_id] = OUT_CUT;
      closes_out++;
      sink_open = 1'b0;
      return;
    end
    expected = beat_word(sink_id, sink_index);
    if (beat.data != expected) fail("data mismatch");
    if (sink_index >= frame_beats[sink_id]) fail("frame longer than sent");
    if (sink_index + 1 == frame_beats[sink_id]) begin
      if (!beat.last) fail("last beat not marked");
      if (beat.keep != keep_of(frame_tail_bytes[sink_id])) fail("last keep mismatch");
      if (beat.aborted != frame_fcs[sink_id]) fail("abort mark differs from FCS error");
      frame_outcome[sink_id] = beat.aborted ? OUT_FCS : OUT_GOOD;
      sink_open = 1'b0;
    end else begin
      if (beat.last) fail("frame ended early without a close mark");
      if (beat.keep != 8'hff) fail("keep mismatch");
      if (beat.aborted) fail("abort mark on a middle beat");
    end
    sink_index++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      sink_open = 1'b0;
    end else begin
      if (beat_valid && beat_ready && $test$plusargs("trace")) begin
        $display("%0d out first=%0d last=%0d abort=%0d keep=%h id=%0d idx=%0d", core_cycle,
                 beat.first, beat.last, beat.aborted, beat.keep, beat.data[63:32],
                 beat.data[31:16]);
      end
      if (beat_valid && beat_ready) begin
        check_beat();
      end
      beat_ready <= ($urandom_range(99) < knob_ready_pct);
    end
  end

  // STATISTICS
  int unsigned stat_count[5];
  int unsigned stat_id[5] = '{
      STAT_PORT + STAT_PORT_FRAMES,
      STAT_PORT + STAT_PORT_FCS,
      STAT_PORT + STAT_PORT_OVERFLOW,
      STAT_PORT + STAT_PORT_RESET_ABORT,
      GLOBAL_STAT_BASE + STAT_INIT_DROP
  };
  int unsigned orphans = 0;  // frames in progress at a core reset

  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < 5; lane++) begin
        if (stat_inc[lane].valid) begin
          stat_count[lane]++;
          if (stat_inc[lane].id != STAT_ID_W'(stat_id[lane])) begin
            $error("statistics lane %0d has id %0d", lane, stat_inc[lane].id);
            errors++;
          end
        end
      end
    end
  end

  // PHASE HELPERS
  task automatic core_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic stop_and_drain();
    mac_run = 1'b0;
    wait (!mac_active);
    knob_ready_pct = 100;
    core_cycles(SETTLE);
  endtask

  task automatic clear_stats();
    for (int lane = 0; lane < 5; lane++) stat_count[lane] = 0;
  endtask

  // Every frame sent in [first, mac_id) must have arrived whole, and nothing was dropped
  task automatic check_clean(string name, int unsigned first);
    int unsigned good = 0;
    for (int unsigned id = first; id < mac_id; id++) begin
      if (frame_outcome[id] == OUT_GOOD || frame_outcome[id] == OUT_FCS) begin
        good++;
      end else begin
        $error("%s: frame %0d outcome %s", name, id, frame_outcome[id].name());
        errors++;
      end
    end
    if (stat_count[2] != 0 || stat_count[3] != 0) begin
      $error("%s: %0d overflows and %0d reset aborts counted", name, stat_count[2], stat_count[3]);
      errors++;
    end
    $display("%s: %0d frames delivered whole", name, good);
  endtask

  // Every dropped or cut frame must be counted once as an overflow
  task automatic check_overflow(string name, int unsigned first, int unsigned frames_before);
    int unsigned whole = 0;
    int unsigned cut = 0;
    int unsigned lost = 0;
    int unsigned fcs = 0;
    for (int unsigned id = first; id < mac_id; id++) begin
      case (frame_outcome[id])
        OUT_GOOD: whole++;
        OUT_FCS: begin
          whole++;
          fcs++;
        end
        OUT_CUT:  cut++;
        default:  lost++;
      endcase
    end
    if (stat_count[2] != cut + lost) begin
      $error("%s: %0d overflows counted for %0d cut and %0d lost frames", name, stat_count[2], cut,
             lost);
      errors++;
    end
    if (stat_count[0] != frames_out - frames_before || stat_count[1] != fcs) begin
      $error("%s: frame or FCS count mismatch", name);
      errors++;
    end
    if (stat_count[3] != 0) begin
      $error("%s: reset aborts counted without a reset", name);
      errors++;
    end
    $display("%s: %0d whole, %0d cut, %0d dropped, %0d overflows counted", name, whole, cut, lost,
             stat_count[2]);
  endtask

  // Frames begun after the last reset and sent long enough ago must have arrived whole
  int unsigned settled_from = 0;

  task automatic check_settled(string name);
    for (int unsigned id = settled_from; id < mac_id; id++) begin
      if (frame_sent[id] && frame_epoch[id] == epoch && core_cycle - frame_done_time[id] > SETTLE &&
          frame_outcome[id] != OUT_GOOD && frame_outcome[id] != OUT_FCS) begin
        $error("%s: frame %0d sent after the reset did not arrive whole", name, id);
        errors++;
      end
    end
    settled_from = mac_id;
  endtask

  // First accepted beat after a reset: tready rises and the waiting beat moves at once
  int unsigned ready_wait_max = 0;  // receive edges from the call to tready

  task automatic expect_first_transfer(string name);
    int unsigned waited = 0;
    while (!tready) begin
      @(posedge rx_clk);
      waited++;
      if (waited > 20) begin
        $error("%s: tready did not rise", name);
        errors++;
        return;
      end
    end
    if (waited > ready_wait_max) ready_wait_max = waited;
    if (!tvalid) begin
      $error("%s: no beat waiting when tready rose", name);
      errors++;
    end
  endtask

  task automatic receive_reset(int unsigned hold);
    check_settled("before receive reset");
    @(posedge rx_clk);
    #($urandom_range(RX_HALF, 1));
    rx_rst_n = 1'b0;
    epoch++;
    if ($test$plusargs("trace"))
      $display("%0d receive reset, mac frame %0d beat %0d", core_cycle, mac_id, mac_beat);
    repeat (hold) @(posedge rx_clk);
    #($urandom_range(RX_HALF, 1));
    rx_rst_n = 1'b1;
  endtask

  // The reset falls in the cycle after the MAC's beat-th beat of a frame has been taken
  task automatic receive_reset_after_beat(int unsigned beat, int unsigned hold);
    check_settled("before receive reset");
    do @(negedge rx_clk); while (!(mac_active && mac_beat == beat));
    #($urandom_range(RX_HALF - 1, 1));
    rx_rst_n = 1'b0;
    epoch++;
    if ($test$plusargs("trace"))
      $display("%0d receive reset after beat %0d of frame %0d", core_cycle, beat, mac_id);
    repeat (hold) @(posedge rx_clk);
    #($urandom_range(RX_HALF, 1));
    rx_rst_n = 1'b1;
  endtask

  task automatic core_reset(int unsigned hold);
    check_settled("before core reset");
    @(posedge clk);
    #($urandom_range(CORE_HALF, 1));
    rst_n = 1'b0;
    accept_enable = 1'b0;
    epoch++;
    if ($test$plusargs("trace"))
      $display("%0d core reset, mac frame %0d beat %0d", core_cycle, mac_id, mac_beat);
    repeat (hold) @(posedge clk);
    #($urandom_range(CORE_HALF, 1));
    if (mac_active && mac_beat != 0) orphans++;
    rst_n = 1'b1;
    @(posedge clk);
    accept_enable <= 1'b1;
  endtask

  // SEQUENCE
  int unsigned phase_first;
  int unsigned frames_before;

  initial begin
    for (int i = 0; i < STAMP_MAX + 2; i++) stamp_histogram[i] = 0;
    for (int i = 0; i < 8; i++) crossing_histogram[i] = 0;
    for (int lane = 0; lane < 5; lane++) stat_count[lane] = 0;

    fork
      begin
        repeat (WATCHDOG) @(posedge clk);
        $fatal(1, "FAIL: watchdog expired");
      end
    join_none

    // Power-up, receive side released first, book initializing for a while
    #1;
    rst_n = 1'b0;
    rx_rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rx_rst_n = 1'b1;
    repeat (7) @(posedge clk);
    rst_n   = 1'b1;
    mac_run = 1'b1;
    repeat (40) @(posedge rx_clk);
    if (tready) begin
      $error("tready high before accept_enable");
      errors++;
    end
    accept_enable <= 1'b1;
    expect_first_transfer("power-up");

    // Clean traffic, sink always ready
    phase_first = 0;
    clear_stats();
    knob_gap_max  = 3;
    knob_hole_pct = 5;
    repeat (4000) @(posedge clk);
    stop_and_drain();
    check_clean("clean", phase_first);

    // Back-to-back frames, light backpressure
    phase_first = mac_id;
    clear_stats();
    knob_gap_max = 0;
    knob_hole_pct = 0;
    knob_ready_pct = 75;
    mac_run = 1'b1;
    repeat (6000) @(posedge clk);
    stop_and_drain();
    check_clean("line rate, ready 75%", phase_first);

    // Maximum frames back to back at line rate, the sink held at a frame start for the frame
    // itself and one maximum frame of wait
    phase_first = mac_id;
    clear_stats();
    knob_min_beats = MAX_FRAME_BEATS;
    knob_max_beats = MAX_FRAME_BEATS;
    knob_ready_pct = 100;
    mac_run = 1'b1;
    for (int round = 0; round < 6; round++) begin
      do @(posedge clk); while (!(beat_valid && beat.first));
      knob_ready_pct = 0;
      repeat (2 * MAX_FRAME_CYCLES) @(posedge clk);
      knob_ready_pct = 100;
      repeat (1500) @(posedge clk);
    end
    stop_and_drain();
    check_clean("maximum frames, sink held for two frame times", phase_first);
    knob_min_beats = 8;
    knob_max_beats = 24;

    // Heavy backpressure: overflow cuts and drops
    phase_first = mac_id;
    frames_before = frames_out;
    clear_stats();
    knob_short_pct = 15;
    knob_ready_pct = 100;
    mac_run = 1'b1;
    for (int burst = 0; burst < 40; burst++) begin
      knob_ready_pct = $urandom_range(40);
      repeat ($urandom_range(300, 20)) @(posedge clk);
      knob_ready_pct = 100;
      repeat ($urandom_range(200, 10)) @(posedge clk);
    end
    stop_and_drain();
    check_overflow("overflow", phase_first, frames_before);
    knob_short_pct = 0;

    // Receive resets alone in mid-traffic
    knob_ready_pct = 90;
    knob_gap_max = 2;
    mac_run = 1'b1;
    settled_from = mac_id;
    clear_stats();
    closes_out = 0;
    for (int round = 0; round < 24; round++) begin
      repeat ($urandom_range(400, 150)) @(posedge clk);
      receive_reset($urandom_range(6, 1));
      expect_first_transfer("after receive reset");
    end
    repeat (600) @(posedge clk);
    check_settled("receive resets");
    if (stat_count[2] != 0 || stat_count[3] != closes_out) begin
      $error("receive resets: %0d frames closed, %0d reset aborts and %0d overflows counted",
             closes_out, stat_count[3], stat_count[2]);
      errors++;
    end
    if (stat_count[4] != 0) begin
      $error("receive resets: %0d frames counted as dropped after a core reset", stat_count[4]);
      errors++;
    end
    $display("receive resets: %0d open frames closed by the core side", closes_out);

    // Receive resets at set beats of four-message frames, with the live bit crossing late and
    // the next frame offered in the first cycle after release
    knob_min_beats = FOUR_MESSAGE_BEATS;
    knob_max_beats = FOUR_MESSAGE_BEATS;
    knob_gap_max   = 0;
    knob_hole_pct  = 0;
    for (int late = 0; late < 2; late++) begin
      live_delay = LATE_LIVE_PS[late];
      force dut.u_live_sync.d = live_route;
      clear_stats();
      closes_out = 0;
      for (int round = 0; round < 36; round++) begin
        receive_reset_after_beat(RESET_AFTER_BEAT[round%6], $urandom_range(15, 4));
        expect_first_transfer("after receive reset, live crossing late");
        repeat (SETTLE + 2 * FOUR_MESSAGE_BEATS) @(posedge clk);
      end
      check_settled("receive resets, live crossing late");
      if (stat_count[2] != 0 || stat_count[3] != closes_out || stat_count[4] != 0) begin
        $error("live %0d ps late: %0d closed, %0d reset aborts, %0d overflows, %0d init drops",
               live_delay, closes_out, stat_count[3], stat_count[2], stat_count[4]);
        errors++;
      end
      $display("receive resets, live crossing %0d ps late: %0d open frames closed", live_delay,
               closes_out);
      release dut.u_live_sync.d;
    end
    knob_min_beats = 8;
    knob_max_beats = 24;
    knob_gap_max   = 2;
    clear_stats();

    // Core resets alone in mid-traffic
    for (int round = 0; round < 24; round++) begin
      repeat ($urandom_range(400, 150)) @(posedge clk);
      core_reset($urandom_range(6, 1));
      expect_first_transfer("after core reset");
    end
    repeat (600) @(posedge clk);
    check_settled("core resets");
    if (stat_count[4] != orphans) begin
      $error("core resets: %0d frames in progress, %0d counted as dropped", orphans, stat_count[4]);
      errors++;
    end
    $display("core resets: %0d frames in progress dropped", orphans);

    // Core reset at a frame boundary, with the next frame waiting at tready
    for (int round = 0; round < 6; round++) begin
      stop_and_drain();
      knob_ready_pct = 90;
      check_settled("boundary");
      @(posedge clk);
      rst_n = 1'b0;
      accept_enable = 1'b0;
      epoch++;
      mac_run = 1'b1;
      repeat (4) @(posedge clk);
      rst_n = 1'b1;
      accept_enable <= 1'b1;
      expect_first_transfer("boundary core reset");
      repeat (300) @(posedge clk);
      check_settled("boundary core reset");
    end

    // Short receive reset pulses, shorter than one receive clock
    for (int round = 0; round < 8; round++) begin
      repeat ($urandom_range(300, 100)) @(posedge clk);
      check_settled("before pulse");
      #($urandom_range(3000, 1));
      rx_rst_n = 1'b0;
      epoch++;
      #($urandom_range(900, 100));
      rx_rst_n = 1'b1;
      expect_first_transfer("after short receive reset");
    end
    repeat (600) @(posedge clk);
    check_settled("short receive resets");

    // Book initialization gate: tready falls within three receive clocks and frames resume
    for (int round = 0; round < 10; round++) begin
      repeat ($urandom_range(300, 50)) @(posedge clk);
      accept_enable <= 1'b0;
      repeat (3) @(posedge rx_clk);
      @(negedge rx_clk);
      if (tready) begin
        $error("tready still high after accept_enable fell");
        errors++;
      end
      repeat ($urandom_range(100, 5)) @(posedge clk);
      accept_enable <= 1'b1;
    end
    repeat (600) @(posedge clk);
    check_settled("accept gate");

    stop_and_drain();
    if (sink_open) begin
      $error("frame left open at the end");
      errors++;
    end

    $display("stamp delay histogram (core cycles):");
    for (int i = STAMP_MIN; i <= STAMP_MAX; i++) $display("  %0d: %0d", i, stamp_histogram[i]);
    $display("first beat handed over, cycles after its write, sink ready:");
    for (int i = 0; i < 8; i++) begin
      if (crossing_histogram[i] != 0) $display("  %0d: %0d", i, crossing_histogram[i]);
    end
    $display("tready up at most %0d receive edges after a reset was released", ready_wait_max);
    $display("frames sent %0d, frames received %0d", mac_id, frames_out);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS tb_hfh_rx seed %0d", seed);
    $finish;
  end

endmodule
