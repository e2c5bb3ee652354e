// Random episodes through both exactly-once harnesses, with their properties as concurrent SVA.
module tb_seq_once;

  localparam int unsigned RULES_QUIET = 6;
  localparam int unsigned ENGINE_QUIET = 40;

  logic        clk;
  logic        rst_n;
  int unsigned seed;
  int unsigned episodes;
  int unsigned base;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // SHARED CHOICES
  logic            pick_channel;
  logic            pick_session;
  logic [7:0]      pick_seq;
  logic [1:0][1:0] pick_mode;
  logic [1:0]      pick_enable;
  logic [1:0][1:0] pick_window;
  logic [1:0][2:0] pick_cap;
  logic            stop;

  // RULES HARNESS
  logic            rules_op_slot;
  logic [1:0]      rules_op_kind;
  logic            rules_op_channel;
  logic            rules_op_stale;
  logic            rules_behind;
  logic            rules_channel;
  logic            rules_line;
  logic            rules_session_up;
  logic [7:0]      rules_seq;
  logic [1:0]      rules_count;
  logic            rules_runt;
  logic            rules_aborted;
  logic [1:0]      rules_abort_at;
  logic            rules_report_empty;
  logic            rules_full;
  logic [1:0]      rules_pages;

  seq_once_rules #(
      .QUIET_BOUND(RULES_QUIET)
  ) u_rules_check (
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
      .op_kind         (rules_op_kind),
      .op_slot         (rules_op_slot),
      .op_channel      (rules_op_channel),
      .op_stale        (rules_op_stale),
      .behind          (rules_behind),
      .offer_channel   (rules_channel),
      .offer_line      (rules_line),
      .offer_session_up(rules_session_up),
      .offer_seq       (rules_seq),
      .offer_count     (rules_count),
      .offer_runt      (rules_runt),
      .aborted         (rules_aborted),
      .abort_at        (rules_abort_at),
      .report_empty    (rules_report_empty),
      .full            (rules_full),
      .pages           (rules_pages)
  );

  // ENGINE HARNESS
  logic [1:0]      offer;
  logic [1:0]      offer_channel;
  logic [1:0]      offer_line;
  logic [1:0]      offer_session_up;
  logic [1:0][7:0] offer_seq;
  logic [1:0][1:0] offer_count;
  logic [1:0]      offer_runt;
  logic [1:0]      finish;
  logic [1:0]      aborted;
  logic [1:0][1:0] abort_at;
  logic [1:0]      report_empty;
  logic [1:0]      full;
  logic [1:0][1:0] pages;
  logic            hole_ready;
  logic            room;
  logic [4:0]      park_room;
  logic            page_freed;
  logic            page_freed_chan;

  seq_once_engine #(
      .QUIET_BOUND(ENGINE_QUIET)
  ) u_engine_check (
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
      .offer_runt      (offer_runt),
      .finish          (finish),
      .aborted         (aborted),
      .abort_at        (abort_at),
      .report_empty    (report_empty),
      .full            (full),
      .pages           (pages),
      .hole_ready      (hole_ready),
      .room            (room),
      .park_room       (park_room),
      .page_freed      (page_freed),
      .page_freed_chan (page_freed_chan)
  );

  // PROPERTIES
  bind seq_once_rules seq_once_sva #(
      .QUIET_BOUND(QUIET_BOUND)
  ) u_sva (
      .clk          (clk),
      .rst_n        (rst_n),
      .stopped      (stopped),
      .delivered    (delivered),
      .declared     (declared),
      .delivered_add(delivered_add),
      .declared_add (declared_add),
      .owed         (owed)
  );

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
    rules_op_kind      = chance(7) ? 2'd0 : (chance(12) ? 2'($urandom % 3) : 2'd3);
    rules_op_slot      = 1'($urandom);
    rules_op_channel   = 1'($urandom);
    rules_op_stale     = chance(4);
    rules_behind       = chance(2);
    rules_channel      = chance(11) ? pick_channel : !pick_channel;
    rules_line         = 1'($urandom);
    rules_session_up   = chance(1);
    rules_seq          = 8'(base + $urandom % 16);
    rules_count        = 2'($urandom);
    rules_runt         = chance(1);
    rules_aborted      = chance(3);
    rules_abort_at     = 2'($urandom);
    rules_report_empty = 1'($urandom);
    rules_full         = chance(2);
    rules_pages        = 2'($urandom);
    for (int port = 0; port < 2; port++) begin
      offer[port]            = chance(8);
      offer_channel[port]    = chance(11) ? pick_channel : !pick_channel;
      offer_line[port]       = 1'($urandom);
      offer_session_up[port] = chance(1);
      offer_seq[port]        = 8'(base + $urandom % 16);
      offer_count[port]      = 2'($urandom);
      offer_runt[port]       = chance(1);
      finish[port]           = chance(8);
      aborted[port]          = chance(3);
      abort_at[port]         = 2'($urandom);
      report_empty[port]     = 1'($urandom);
      full[port]             = chance(2);
      pages[port]            = 2'($urandom);
    end
    hole_ready      = chance(12);
    room            = chance(12);
    park_room       = chance(12) ? 5'd16 : 5'($urandom % 17);
    page_freed      = chance(4);
    page_freed_chan = 1'($urandom);
  endtask

  // Outcomes over all episodes, per harness: owed, then delivered and declared of those
  int unsigned rules_owed;
  int unsigned rules_delivered;
  int unsigned rules_declared;
  int unsigned engine_owed;
  int unsigned engine_delivered;
  int unsigned engine_declared;

  initial begin
    int unsigned traffic;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("episodes=%d", episodes)) episodes = 2000;
    void'($urandom(seed));
    {rules_owed, rules_delivered, rules_declared} = '0;
    {engine_owed, engine_delivered, engine_declared} = '0;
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
      rst_n   = 1'b1;

      // Traffic, then the quiet tail
      traffic = 20 + $urandom % 180;
      for (int cycle = 0; cycle < int'(traffic); cycle++) begin
        @(negedge clk);
        draw_cycle();
      end
      stop = 1'b1;
      for (int cycle = 0; cycle < int'(ENGINE_QUIET) + 8; cycle++) begin
        @(negedge clk);
        draw_cycle();
      end

      if (u_rules_check.owed) begin
        rules_owed++;
        rules_delivered += int'(u_rules_check.delivered != '0);
        rules_declared += int'(u_rules_check.declared != '0);
      end
      if (u_engine_check.owed) begin
        engine_owed++;
        engine_delivered += int'(u_engine_check.delivered != '0);
        engine_declared += int'(u_engine_check.declared != '0);
      end
    end

    $display("rules harness: %0d of %0d episodes owed, %0d delivered, %0d declared", rules_owed,
             episodes, rules_delivered, rules_declared);
    $display("engine harness: %0d of %0d episodes owed, %0d delivered, %0d declared", engine_owed,
             episodes, engine_delivered, engine_declared);
    if (rules_owed == 0 || engine_owed == 0 || rules_declared == 0 || engine_declared == 0 ||
        rules_delivered == 0 || engine_delivered == 0) begin
      $display("FAIL: an outcome was never reached, seed %0d", seed);
      $fatal(1);
    end
    $display("PASS tb_seq_once seed %0d", seed);
    $finish;
  end

endmodule
