// Sweep unit testbench against a book stand-in that grants steps at random.
module tb_hfh_sweep;

  import hfh_pkg::*;

  localparam hfh_cfg_t CFG = '{
      ports: 4,
      channels: 16,
      venues: 4,
      instruments: 48,
      templates: 8,
      seq_bits: 64,
      buffer_bytes: 16384,
      match_entries: 32,
      ticker_slots: 64,
      stash_entries: 8,
      skid_records: 4
  };
  localparam int CHANNELS = CFG.channels;
  localparam int INSTRUMENTS = CFG.instruments;
  localparam int CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  logic        sweep_valid;
  logic        sweep_ready;
  sweep_req_t  sweep;
  logic        pass_start_valid;
  pass_start_t pass_start;
  logic        pass_end_valid;
  logic        pass_end_ready;
  chan_t       pass_end;

  hfh_sweep #(
      .CFG(CFG)
  ) u_sweep (
      .clk             (clk),
      .rst_n           (rst_n),
      .sweep_valid     (sweep_valid),
      .sweep_ready     (sweep_ready),
      .sweep           (sweep),
      .pass_start_valid(pass_start_valid),
      .pass_start      (pass_start),
      .pass_end_valid  (pass_end_valid),
      .pass_end_ready  (pass_end_ready),
      .pass_end        (pass_end)
  );

  int unsigned seed;
  longint      cycle = 0;
  int          errors = 0;
  int          passes_done = 0;
  int          steps_taken = 0;
  int          resets = 0;

  function automatic void fail(string message);
    errors++;
    $display("ERROR cycle %0d: %0s", cycle, message);
    if (errors > 20) $fatal(1, "FAIL: too many errors");
  endfunction

  // BOOK STAND-IN AND CHECKER
  // A channel is idle, running its pass, or waiting for the book to take its pass end.
  typedef enum {
    IDLE,
    RUNNING,
    ENDING
  } pass_state_e;

  pass_state_e state         [CHANNELS];
  int          steps         [CHANNELS];
  bit          covered       [CHANNELS] [INSTRUMENTS];
  bit          start_next    [CHANNELS];
  bit          ending_seen   [CHANNELS];
  int          init_next;
  bit          initializing;
  int          ready_percent;

  task automatic checker_reset();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      state[channel]       = IDLE;
      steps[channel]       = 0;
      start_next[channel]  = 1'b0;
      ending_seen[channel] = 1'b0;
      for (int instrument = 0; instrument < INSTRUMENTS; instrument++) begin
        covered[channel][instrument] = 1'b0;
      end
    end
    init_next    = 0;
    initializing = 1'b1;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      // Steps
      if (sweep_valid && sweep_ready) begin
        steps_taken++;
        if (initializing) begin
          if (!sweep.init || int'(sweep.instrument) != init_next) begin
            fail($sformatf("initialization step %0d, expected %0d", sweep.instrument, init_next));
          end
          init_next++;
          if (init_next == INSTRUMENTS) initializing = 1'b0;
        end else begin
          if (sweep.init) fail("initialization step after the walk");
          for (int channel = 0; channel < CHANNELS; channel++) begin
            if (sweep.channels[channel]) begin
              if (state[channel] != RUNNING)
                fail($sformatf("step carries idle channel %0d", channel));
              if (covered[channel][sweep.instrument]) begin
                fail($sformatf("channel %0d swept instrument %0d twice", channel, sweep.instrument
                     ));
              end
              covered[channel][sweep.instrument] = 1'b1;
              steps[channel]++;
              if (steps[channel] == INSTRUMENTS) state[channel] = ENDING;
            end else if (state[channel] == RUNNING && steps[channel] > 0 &&
                         steps[channel] < INSTRUMENTS) begin
              fail($sformatf("channel %0d left out of its own pass", channel));
            end
          end
          if (sweep.channels[MAX_CHANNELS-1:CHANNELS] != '0) fail("step carries unbuilt channels");
        end
      end

      // Pass ends
      if (pass_end_valid && pass_end_ready) begin
        if (state[pass_end] != ENDING || steps[pass_end] != INSTRUMENTS) begin
          fail($sformatf("pass end for channel %0d after %0d steps", pass_end, steps[pass_end]));
        end
        state[pass_end] = IDLE;
        passes_done++;
        // The book follows with a new pass now and then, as after a merged pass
        if ($urandom % 3 == 0) start_next[pass_end] = 1'b1;
      end
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (state[channel] == ENDING && ending_seen[channel] && !pass_end_valid) begin
          fail($sformatf("channel %0d finished its steps without a pass end", channel));
        end
        ending_seen[channel] = (state[channel] == ENDING);
      end
    end
    cycle <= cycle + 1;
  end

  // Pass starts and grants, driven after the checks of the cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_start_valid <= 1'b0;
      sweep_ready      <= 1'b0;
      pass_end_ready   <= 1'b0;
    end else begin
      int pick;
      pass_start_valid <= 1'b0;
      pick = -1;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (start_next[channel] && pick < 0 && state[channel] == IDLE) pick = channel;
      end
      if (pick < 0 && !initializing && $urandom % 40 == 0) begin
        pick = int'($urandom % CHANNELS);
        if (state[pick] != IDLE || (pass_end_valid && pass_end == chan_t'(pick))) pick = -1;
      end
      if (pick >= 0) begin
        pass_start_valid   <= 1'b1;
        pass_start.channel <= chan_t'(pick);
        start_next[pick] = 1'b0;
        state[pick]      = RUNNING;
        steps[pick]      = 0;
        for (int instrument = 0; instrument < INSTRUMENTS; instrument++) begin
          covered[pick][instrument] = 1'b0;
        end
      end
      sweep_ready    <= ($urandom % 100) < ready_percent;
      pass_end_ready <= ($urandom % 4) != 0;
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    pass_start = '0;
    ready_percent = 60;
    checker_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int phase = 0; phase < 8; phase++) begin
      ready_percent = (phase % 2 == 0) ? 15 : 80;
      repeat (CYCLES / 8) @(negedge clk);
      // Reset in mid-pass
      if (phase == 3 || phase == 6) begin
        rst_n = 1'b0;
        checker_reset();
        resets++;
        repeat (1 + $urandom % 4) @(negedge clk);
        rst_n = 1'b1;
      end
    end
    $display("steps %0d passes %0d resets %0d", steps_taken, passes_done, resets);
    if (passes_done < 50) fail("too few passes finished");
    if (errors != 0) $fatal(1, "FAIL: %0d errors, seed %0d", errors, seed);
    $display("PASS tb_hfh_sweep seed %0d", seed);
    $finish;
  end

endmodule
