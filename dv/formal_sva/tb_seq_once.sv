// Random episodes through the exactly-once engine harness, with its properties as concurrent SVA.
module tb_seq_once;

  localparam int unsigned QUIET = 40;

  logic        clk;
  logic        rst_n;
  int unsigned seed;
  int unsigned episodes;
  int unsigned base;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // CHOICES
  logic            pick_channel;
  logic            pick_session;
  logic [7:0]      pick_seq;
  logic [1:0][1:0] pick_mode;
  logic [1:0]      pick_enable;
  logic [1:0][1:0] pick_window;
  logic [1:0][2:0] pick_cap;
  logic            stop;
  logic [1:0]      offer;
  logic [1:0]      offer_channel;
  logic [1:0]      offer_line;
  logic [1:0]      offer_session_up;
  logic [1:0][7:0] offer_seq;
  logic [1:0][1:0] offer_count;
  logic [1:0]      offer_short;
  logic [1:0]      finish;
  logic [1:0]      aborted;
  logic [1:0]      malformed;
  logic [1:0][1:0] abort_at;
  logic [1:0]      no_page;
  logic [1:0][1:0] pages;
  logic            report_go;
  logic            report_pick;
  logic            declare_go;
  logic            declare_pick;
  logic            hole_ready;
  logic            done_go;
  logic            done_pick;
  logic            free_low;
  logic [6:0]      free_pick;

  seq_once_engine #(
      .QUIET_BOUND(QUIET)
  ) u_check (
      .clk             (clk),
      .rst_n           (rst_n),
      .pick_channel    (pick_channel),
      .pick_session    (pick_session),
      .pick_seq        (pick_seq),
      .pick_mode       (pick_mode),
      .pick_enable     (pick_enable),
      .pick_window     (pick_window),
      .pick_cap        (pick_cap),
      .stop            (stop),
      .offer           (offer),
      .offer_channel   (offer_channel),
      .offer_line      (offer_line),
      .offer_session_up(offer_session_up),
      .offer_seq       (offer_seq),
      .offer_count     (offer_count),
      .offer_short     (offer_short),
      .finish          (finish),
      .aborted         (aborted),
      .malformed       (malformed),
      .abort_at        (abort_at),
      .no_page         (no_page),
      .pages           (pages),
      .report_go       (report_go),
      .report_pick     (report_pick),
      .declare_go      (declare_go),
      .declare_pick    (declare_pick),
      .hole_ready      (hole_ready),
      .done_go         (done_go),
      .done_pick       (done_pick),
      .free_low        (free_low),
      .free_pick       (free_pick)
  );

  // PROPERTIES
  bind seq_once_engine seq_once_sva #(
      .QUIET_BOUND(QUIET_BOUND)
  ) u_sva (
      .clk          (clk),
      .rst_n        (rst_n),
      .stopped      (stopped),
      .delivered    (delivered),
      .declared     (declared),
      .delivered_add(delivered_add),
      .declared_add (declared_add),
      .restart      (restart),
      .stale_range  (stale_range),
      .owed         (owed)
  );

  // STIMULUS
  // Sequences come from a window of 16 above a base drawn for each episode, and the tracked
  // sequence lies in the same window, so most episodes owe an account of it.
  function automatic logic chance(input int unsigned in_sixteen);
    return ($urandom % 16) < in_sixteen;
  endfunction

  task automatic draw_episode();
    base         = $urandom % 200;
    pick_channel = 1'($urandom);
    pick_session = chance(4);
    pick_seq     = 8'(base + $urandom % 16);
    for (int channel = 0; channel < 2; channel++) begin
      pick_mode[channel]   = chance(10) ? 2'd0 : 2'($urandom);
      pick_enable[channel] = chance(15);
      pick_window[channel] = 2'($urandom);
      pick_cap[channel]    = 3'($urandom);
    end
  endtask

  task automatic draw_cycle();
    for (int port = 0; port < 2; port++) begin
      offer[port]            = chance(8);
      offer_channel[port]    = chance(11) ? pick_channel : !pick_channel;
      offer_line[port]       = 1'($urandom);
      offer_session_up[port] = chance(1);
      offer_seq[port]        = 8'(base + $urandom % 16);
      offer_count[port]      = 2'($urandom);
      offer_short[port]      = chance(1);
      finish[port]           = chance(8);
      aborted[port]          = chance(3);
      malformed[port]        = chance(1);
      abort_at[port]         = 2'($urandom);
      no_page[port]          = chance(2);
      pages[port]            = 2'($urandom);
    end
    report_go    = chance(6);
    report_pick  = 1'($urandom);
    declare_go   = chance(2);
    declare_pick = 1'($urandom);
    hole_ready   = chance(12);
    done_go      = chance(8);
    done_pick    = 1'($urandom);
    free_low     = chance(3);
    free_pick    = 7'($urandom % 72);
  endtask

  // Outcomes over all episodes: owed, then delivered and declared of those
  int unsigned owed_count;
  int unsigned delivered_count;
  int unsigned declared_count;
  int unsigned restart_count;
  int unsigned settle_cycles;  // after stop, until the episode's last unsettled cycle
  int unsigned settle_max;
  int unsigned stop_cycles;

  always @(posedge clk) begin
    if (rst_n && u_check.restart) begin
      restart_count++;
    end
    if (rst_n && stop) begin
      stop_cycles++;
      if (u_check.owed && u_check.delivered == '0 && u_check.declared == '0) begin
        settle_cycles = stop_cycles;
      end
    end
  end

  // TRACE
  // +trace_from=T prints the tracked channel's decisions, queue pushes and events from time T on
  longint unsigned trace_from;

  initial begin
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = '1;
  end

  always @(posedge clk) begin
    if (rst_n && $time >= trace_from) begin
      if (u_check.at_s4.valid) begin
        $display("%0t s4 %s port %0d chan %0d sess %0d first %0d", $time,
                 u_check.at_s4.kind.name(), u_check.at_s4.port, u_check.at_s4.channel,
                 u_check.at_s4.session, u_check.at_s4.first);
      end
      if (|u_check.decision_valid) begin
        $display(
            "%0t   decision %s end %s behind %0d page %0d first %0d skip %0d count %0d epoch %0d",
            $time, u_check.decision.action.name(), u_check.decision.end_kind.name(),
            u_check.decision.behind, u_check.free_page, u_check.decision.first_seq,
            u_check.decision.skip, u_check.decision.count, u_check.decision.epoch);
      end
      if (u_check.token_push) begin
        $display("%0t   token %s chan %0d first %0d", $time, u_check.token.desc.token_kind.name(),
                 u_check.token.desc.channel, u_check.token.desc.first_seq);
      end
      for (int i = 0; i < 2; i++) begin
        if (u_check.defer_push[i]) begin
          $display("%0t   defer %s chan %0d page %0d packets %0d", $time,
                   u_check.defer_item[i].kind.name(), u_check.defer_item[i].channel,
                   u_check.defer_item[i].first_page, u_check.defer_item[i].packets);
        end
      end
      if (u_check.keep_write) begin
        $display("%0t   keep page %0d chan %0d first %0d count %0d", $time, u_check.keep_page,
                 u_check.keep.channel, u_check.keep.first_seq, u_check.keep.count);
      end
      if (u_check.link_valid) begin
        $display("%0t   link %0d to %0d", $time, u_check.link.from_page, u_check.link.to_page);
      end
      if (u_check.splice_valid) begin
        $display("%0t   splice %0d to %0d, %0d pages", $time, u_check.splice.first_page,
                 u_check.splice.last_page, u_check.splice.pages);
      end
      if (u_check.hole_take) begin
        $display(
            "%0t   event %s chan %0d [%0d, %0d) sess %0d new %0d first %0d token %0d now %0d id %0d",
            $time, u_check.hole_evt.kind.name(), u_check.hole_evt.channel, u_check.hole_evt.lo,
            u_check.hole_evt.hi, u_check.hole_evt.session, u_check.hole_evt.new_session,
            u_check.hole_evt.new_first, u_check.hole_evt.token_sent, u_check.hole_evt.declared_now,
            u_check.hole_evt.hole_id);
      end
      if (u_check.abort_rpt_valid && u_check.abort_rpt_ready) begin
        $display("%0t   report chan %0d k %0d e %0d delivered %0d malformed %0d epoch %0d", $time,
                 u_check.abort_rpt.channel, u_check.abort_rpt.first_missing,
                 u_check.abort_rpt.packet_end, u_check.abort_rpt.delivered_any,
                 u_check.abort_rpt.malformed, u_check.abort_rpt.epoch);
      end
      if (u_check.declare_cmd_valid && u_check.declare_cmd_ready) begin
        $display("%0t   declare chan %0d id %0d", $time, u_check.declare_cmd.channel,
                 u_check.declare_cmd.hole_id);
      end
      if (u_check.delivered_add != 0 || u_check.declared_add != 0) begin
        $display("%0t   ledger +%0d delivered +%0d declared (track chan %0d sess %0d seq %0d)",
                 $time, u_check.delivered_add, u_check.declared_add, u_check.track_channel,
                 u_check.track_session, u_check.track_seq);
      end
    end
  end

  initial begin
    int unsigned traffic;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("episodes=%d", episodes)) episodes = 2000;
    void'($urandom(seed));
    {owed_count, delivered_count, declared_count, restart_count, settle_max} = '0;
    rst_n = 1'b0;
    stop = 1'b0;
    draw_episode();
    draw_cycle();

    for (int episode = 0; episode < int'(episodes); episode++) begin
      // Reset, with the episode's picks held through it
      rst_n = 1'b0;
      stop  = 1'b0;
      draw_episode();
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      if ($time >= trace_from) begin
        $display("%0t episode %0d tracks channel %0d session %0d sequence %0d", $time, episode,
                 pick_channel, pick_session, pick_seq);
      end

      // Traffic, then the quiet tail
      traffic = 20 + $urandom % 180;
      for (int cycle = 0; cycle < int'(traffic); cycle++) begin
        @(negedge clk);
        draw_cycle();
      end
      stop = 1'b1;
      stop_cycles = 0;
      settle_cycles = 0;
      for (int cycle = 0; cycle < int'(QUIET) + 8; cycle++) begin
        @(negedge clk);
        draw_cycle();
      end

      if (settle_cycles > settle_max) begin
        settle_max = settle_cycles;
      end
      if (u_check.owed) begin
        owed_count++;
        delivered_count += int'(u_check.delivered != '0);
        declared_count += int'(u_check.declared != '0);
      end
    end

    $display("harness: %0d of %0d episodes owed, %0d delivered, %0d declared, %0d restarts",
             owed_count, episodes, delivered_count, declared_count, restart_count);
    $display("harness: settled at most %0d cycles after stop", settle_max);
    if (owed_count == 0 || declared_count == 0 || delivered_count == 0) begin
      $display("FAIL: an outcome was never reached, seed %0d", seed);
      $fatal(1);
    end
    $display("PASS tb_seq_once seed %0d", seed);
    $finish;
  end

endmodule
