// Unit testbench of hfh_arb: directed cases from the review and random A/B traffic.
module tb_hfh_arb;

  import hfh_pkg::*;
  import arb_tb_pkg::*;

  localparam hfh_cfg_t CFG = HFH_CFG;
  localparam int unsigned PORTS = CFG.ports;
  localparam longint WATCHDOG = 8_000_000;

  // CLOCK AND RESET
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  // DUT SIGNALS
  logic         [PORTS-1:0] pay_beat_valid;
  logic         [PORTS-1:0] pay_beat_ready;
  pay_beat_t                pay_beat          [                    PORTS];
  pkt_info_t                pkt_info          [                    PORTS];
  replay_desc_t             unused_replay     [                    PORTS];
  template_t                templates         [            MAX_TEMPLATES];
  logic                     replay_beat_valid;
  logic                     replay_beat_ready;
  pay_beat_t                replay_beat;
  replay_desc_t             replay_desc;
  pkt_info_t                replay_info;
  logic                     hole_evt_valid;
  logic                     hole_evt_ready;
  hole_evt_t                hole_evt;
  logic                     declare_cmd_valid;
  logic                     declare_cmd_ready;
  declare_cmd_t             declare_cmd;
  logic                     mrg_beat_valid;
  logic                     mrg_beat_ready;
  mrg_beat_t                mrg_beat;
  logic                     abort_rpt_valid;
  logic                     abort_rpt_ready;
  abort_rpt_t               abort_rpt;
  logic                     deferred_credit;
  stat_inc_t                stat_inc          [hfh_arb_pkg::ENGINE_STATS];
  logic                     chan_cfg_wr_valid;
  chan_cfg_wr_t             chan_cfg_wr;

  // CONFIGURATION BROADCAST
  // As hfh_csr does, every channel is written once after reset and again whenever a test changes
  // its word, one channel a cycle.
  chan_cfg_t                chan_cfg_sent     [                       64];
  bit                       chan_cfg_known    [                       64];

  function automatic int config_stale();
    for (int c = 0; c < 64; c++) begin
      if (!chan_cfg_known[c] || chan_cfg_sent[c] != chan_cfg[c]) begin
        return c;
      end
    end
    return -1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    int c;
    if (!rst_n) begin
      chan_cfg_wr_valid <= 1'b0;
      chan_cfg_wr       <= '0;
      for (int i = 0; i < 64; i++) begin
        chan_cfg_known[i] = 1'b0;
      end
    end else begin
      c = config_stale();
      chan_cfg_wr_valid <= (c >= 0);
      if (c >= 0) begin
        chan_cfg_wr.channel <= chan_t'(c);
        chan_cfg_wr.cfg     <= chan_cfg[c];
        chan_cfg_sent[c]  = chan_cfg[c];
        chan_cfg_known[c] = 1'b1;
      end
    end
  end

  // A frame is queued only once every configuration change has landed
  task automatic wait_config();
    if (config_stale() >= 0 || chan_cfg_wr_valid) begin
      while (config_stale() >= 0 || chan_cfg_wr_valid) begin
        @(posedge clk);
      end
      repeat (2) @(posedge clk);
    end
  endtask

  hfh_arb #(
      .CFG(CFG)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .pay_beat_valid   (pay_beat_valid),
      .pay_beat_ready   (pay_beat_ready),
      .pay_beat         (pay_beat),
      .pkt_info         (pkt_info),
      .chan_cfg_wr_valid(chan_cfg_wr_valid),
      .chan_cfg_wr      (chan_cfg_wr),
      .templates        (templates),
      .replay_beat_valid(replay_beat_valid),
      .replay_beat_ready(replay_beat_ready),
      .replay_beat      (replay_beat),
      .replay_desc      (replay_desc),
      .hole_evt_valid   (hole_evt_valid),
      .hole_evt_ready   (hole_evt_ready),
      .hole_evt         (hole_evt),
      .declare_cmd_valid(declare_cmd_valid),
      .declare_cmd_ready(declare_cmd_ready),
      .declare_cmd      (declare_cmd),
      .mrg_beat_valid   (mrg_beat_valid),
      .mrg_beat_ready   (mrg_beat_ready),
      .mrg_beat         (mrg_beat),
      .abort_rpt_valid  (abort_rpt_valid),
      .abort_rpt_ready  (abort_rpt_ready),
      .abort_rpt        (abort_rpt),
      .deferred_credit  (deferred_credit),
      .chan_read_valid  (1'b0),
      .chan_read_ready  (),
      .chan_read_channel('0),
      .chan_read_done   (),
      .chan_read_rsp    (),
      .stat_inc         (stat_inc)
  );

  // MODELS
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    arb_port_bfm #(
        .PORT(port)
    ) u_bfm (
        .clk       (clk),
        .rst_n     (rst_n),
        .beat_valid(pay_beat_valid[port]),
        .beat_ready(pay_beat_ready[port]),
        .beat      (pay_beat[port]),
        .info      (pkt_info[port]),
        .replay    (unused_replay[port])
    );
  end

  arb_port_bfm #(
      .PORT(4)
  ) u_replay_bfm (
      .clk       (clk),
      .rst_n     (rst_n),
      .beat_valid(replay_beat_valid),
      .beat_ready(replay_beat_ready),
      .beat      (replay_beat),
      .info      (replay_info),
      .replay    (replay_desc)
  );

  arb_split_model u_split (
      .clk            (clk),
      .rst_n          (rst_n),
      .mrg_valid      (mrg_beat_valid),
      .mrg_ready      (mrg_beat_ready),
      .mrg            (mrg_beat),
      .abort_valid    (abort_rpt_valid),
      .abort_ready    (abort_rpt_ready),
      .abort          (abort_rpt),
      .deferred_credit(deferred_credit)
  );

  arb_gap_model u_gap (
      .clk          (clk),
      .rst_n        (rst_n),
      .hole_valid   (hole_evt_valid),
      .hole_ready   (hole_evt_ready),
      .hole         (hole_evt),
      .declare_valid(declare_cmd_valid),
      .declare_ready(declare_cmd_ready),
      .declare      (declare_cmd),
      .now          (cycle)
  );

  // TRACE
  bit     trace;
  longint trace_from;
  initial begin
    trace = $test$plusargs("trace");
    if ($value$plusargs("trace_from=%d", trace_from)) begin
      trace = 1'b0;
    end else begin
      trace_from = -1;
    end
  end
  always @(posedge clk) begin
    if (trace_from >= 0 && cycle == trace_from) begin
      trace = 1'b1;
    end
  end
  int decisions_traced;
  always @(negedge clk) begin
    if (!rst_n) decisions_traced = decision_log.size();
    while (trace && decisions_traced < decision_log.size()) begin
      decision_rec_t d;
      d = decision_log[decisions_traced];
      $display(
          "[%0d]   decision port %0d %s %s behind %0d ticket %0d page %0d keep %0d+%0d skip %0d",
          d.cycle, d.port, d.decision.action.name(), d.decision.end_kind.name(), d.decision.behind,
          d.decision.ticket, d.page, d.decision.first_seq, d.decision.count, d.decision.skip);
      decisions_traced++;
    end
    if (trace && rst_n && hole_evt_valid && hole_evt_ready) begin
      $display("[%0d]   hole %s ch %0d [%0d, %0d) id %0d token %0d now %0d", cycle,
               hole_evt.kind.name(), hole_evt.channel, hole_evt.lo, hole_evt.hi, hole_evt.hole_id,
               hole_evt.token_sent, hole_evt.declared_now);
    end
    if (trace && rst_n && mrg_beat_valid && mrg_beat_ready && mrg_beat.first) begin
      $display(
          "[%0d]   merge src %0d ch %0d token %0d/%0d first %0d count %0d origin %0d last %0d ab %0d",
          cycle, mrg_beat.source, mrg_beat.desc.channel, mrg_beat.desc.token,
          mrg_beat.desc.token_kind, mrg_beat.desc.first_seq, mrg_beat.desc.count,
          mrg_beat.desc.origin, mrg_beat.last, mrg_beat.aborted);
    end
  end

  // MERGED PACKETS
  // The first beat of every packet in the merged stream, with the cycles from the packet's first
  // payload word at its port to that beat.
  typedef struct {
    int      channel;
    int      source;
    origin_e origin;
    longint  first_seq;
    int      skip;
    int      count;
    int      latency;
    longint  cycle;
  } merged_t;

  merged_t merged   [$];
  int      latencies[$];

  always @(posedge clk) begin
    if (rst_n && mrg_beat_valid && mrg_beat_ready && mrg_beat.first && !mrg_beat.desc.token) begin
      merged_t m;
      m.channel   = int'(mrg_beat.desc.channel);
      m.source    = int'(mrg_beat.source);
      m.origin    = mrg_beat.desc.origin;
      m.first_seq = longint'(mrg_beat.desc.first_seq);
      m.skip      = int'(mrg_beat.desc.skip);
      m.count     = int'(mrg_beat.desc.count);
      m.latency   = int'(g_port[0].u_bfm.cycle - longint'(mrg_beat.desc.stamp));
      m.cycle     = cycle;
      merged.push_back(m);
      if (mrg_beat.source < 3'(4)) begin
        latencies.push_back(m.latency);
      end
    end
  end

  // The merged packet of a channel and origin that starts at a sequence, -1 if none
  function automatic int merged_at(input int channel, input origin_e origin, input longint first);
    foreach (merged[i]) begin
      if (merged[i].channel == channel && merged[i].origin == origin &&
          merged[i].first_seq == first) begin
        return i;
      end
    end
    return -1;
  endfunction

  // PORT PROBES
  // The probe bound into each payload port stamps handshakes with the cycle set here.
  always @(negedge clk) begin
    now_cycle = cycle;
  end

  int head_waits[$];

  function automatic void collect_head_waits();
    head_waits.delete();
    foreach (head_log[i]) head_waits.push_back(head_log[i].waited);
  endfunction

  function automatic int max_head_wait();
    int worst;
    worst = 0;
    collect_head_waits();
    foreach (head_waits[i]) begin
      if (head_waits[i] > worst) worst = head_waits[i];
    end
    return worst;
  endfunction

  function automatic void print_latency(input string name);
    int waits [8];
    int sorted[$];
    int n;
    collect_head_waits();
    foreach (waits[i]) waits[i] = 0;
    foreach (head_waits[i]) begin
      waits[(head_waits[i]>7)?7 : head_waits[i]]++;
    end
    $display("%s: header waits for the engine, 0 to 7+ cycles: %0d %0d %0d %0d %0d %0d %0d %0d",
             name, waits[0], waits[1], waits[2], waits[3], waits[4], waits[5], waits[6], waits[7]);
    sorted = latencies;
    sorted.sort();
    n = sorted.size();
    if (n == 0) begin
      return;
    end
    $display(
        "%s: packet latency in cycles over %0d packets: min %0d median %0d p90 %0d p99 %0d max %0d",
        name, n, sorted[0], sorted[n/2], sorted[(n*9)/10], sorted[(n*99)/100], sorted[n-1]);
  endfunction

  // INGRESS PROBE
  int overflow_seen[4];
  always @(negedge clk) begin
    if (trace && rst_n) begin
      int now_overflows[4];
      now_overflows[0] = g_port[0].u_bfm.overflows;
      now_overflows[1] = g_port[1].u_bfm.overflows;
      now_overflows[2] = g_port[2].u_bfm.overflows;
      now_overflows[3] = g_port[3].u_bfm.overflows;
      for (int p = 0; p < 4; p++) begin
        if (now_overflows[p] != overflow_seen[p]) begin
          $display("[%0d] OVERFLOW port %0d", cycle, p);
          overflow_seen[p] = now_overflows[p];
        end
      end
    end
  end

  // STATISTICS
  int stat_count[2048];
  always @(posedge clk) begin
    for (int i = 0; i < int'(hfh_arb_pkg::ENGINE_STATS); i++) begin
      if (rst_n && stat_inc[i].valid) begin
        stat_count[stat_inc[i].id]++;
      end
    end
  end

  function automatic int chan_stat(input int channel, input int index);
    return stat_count[CHAN_STAT_BASE+16*channel+index];
  endfunction

  // TEST SUPPORT
  int          length_min;
  int          length_max;
  int unsigned seed;
  int          failures;
  int          test_errors;
  string       results     [$];

  function automatic int rand_range(input int lo, input int hi);
    int v;
    v = lo + int'($urandom(seed) % (hi - lo + 1));
    seed = seed + 32'h3C6E_F372;
    return v;
  endfunction

  function automatic void configure(input int channel, input int kind, input arb_mode_e mode,
                                    input int window, input int cap);
    template_kind[channel]        = kind;
    chan_cfg[channel]             = '0;
    chan_cfg[channel].enable      = 1'b1;
    chan_cfg[channel].arb_mode    = mode;
    chan_cfg[channel].template_id = tmpl_t'(kind);
    chan_cfg[channel].wait_window = 16'(window);
    chan_cfg[channel].ahead_cap   = 16'(cap);
  endfunction

  function automatic Frame make_frame(input int channel, input bit line, input int session,
                                      input longint s, input int count);
    Frame f;
    int   kind;
    f = new();
    kind = template_kind[channel];
    f.channel = channel;
    f.line = line;
    f.session = session;
    f.s = s;
    f.count = count;
    f.payload = packet_bytes(
        kind,
        channel,
        session,
        s,
        count,
        (session < 0) ? 64'hDEAD_BEEF_0BAD_0BAD : session_value(
            kind, session
        ),
        length_min,
        length_max
    );
    return f;
  endfunction

  task automatic send(input int port, input int channel, input bit line, input int session,
                      input longint s, input int count, input int gap = 0, input bit aborted = 0,
                      input int cut = 0);
    Frame f;
    wait_config();
    f           = make_frame(channel, line, session, s, count);
    f.gap       = gap;
    f.aborted   = aborted;
    f.cut_bytes = cut;
    push_frame(port, f);
  endtask

  function automatic void push_frame(input int port, input Frame f);
    if (port == 0) g_port[0].u_bfm.push(f);
    else if (port == 1) g_port[1].u_bfm.push(f);
    else if (port == 2) g_port[2].u_bfm.push(f);
    else g_port[3].u_bfm.push(f);
  endfunction

  // A line sends [lo, hi) in packets of min_count to max_count messages. Lost packets never
  // reach the port; an aborted one is cut at a random byte.
  task automatic send_stream(input int port, input int channel, input bit line, input int session,
                             input longint lo, input longint hi, input int min_count,
                             input int max_count, input int loss = 0, input int abort = 0,
                             input int gap_max = 0);
    longint s;
    int     count;
    s = lo;
    while (s < hi) begin
      count = rand_range(min_count, max_count);
      if (s + count > hi) begin
        count = int'(hi - s);
      end
      if (rand_range(0, 99) < loss) begin
        // lost on the wire
      end else if (rand_range(0, 99) < abort) begin
        send(port, channel, line, session, s, count, rand_range(0, gap_max), 1'b1, rand_range(
             1, 20 + 24 * count));
      end else begin
        send(port, channel, line, session, s, count, rand_range(0, gap_max));
      end
      s += count;
    end
  endtask

  function automatic bit ports_idle();
    return g_port[0].u_bfm.idle() && g_port[1].u_bfm.idle() && g_port[2].u_bfm.idle() &&
        g_port[3].u_bfm.idle() && u_replay_bfm.idle();
  endfunction

  // Waits until the ports, the merged stream and the gap model have been quiet for a while
  task automatic drain(input int quiet_cycles = 400, input longint limit = 400_000);
    int     quiet;
    longint start;
    quiet = 0;
    start = cycle;
    while (quiet < quiet_cycles) begin
      @(posedge clk);
      if (ports_idle() && !mrg_beat_valid && u_split.idle() && u_gap.idle() &&
          !hole_evt_valid) begin
        quiet++;
      end else begin
        quiet = 0;
      end
      if (cycle - start > limit) begin
        $display(
            "drain: still busy after %0d cycles (ports idle %0b, split idle %0b, gap idle %0b)",
            limit, ports_idle(), u_split.idle(), u_gap.idle());
        ledger.errors++;
        break;
      end
    end
  endtask

  longint reset_cycle;

  task automatic reset_dut(input int cycles = 5);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    ledger.clear();
    for (int i = 0; i < 2048; i++) begin
      stat_count[i] = 0;
    end
    latencies.delete();
    merged.delete();
    clear_probes();
    g_port[0].u_bfm.flush();
    g_port[1].u_bfm.flush();
    g_port[2].u_bfm.flush();
    g_port[3].u_bfm.flush();
    u_replay_bfm.flush();
    u_gap.events_seen.delete();
    u_gap.history.delete();
    // Every test starts from the default stimulus and sink settings
    length_min = 24;
    length_max = 24;
    u_split.ready_percent = 100;
    u_gap.ready_percent = 100;
    for (int p = 0; p < 4; p++) set_port_mode(p, 0, 0);
    set_empty_close(0);
    set_paced(0);
    u_gap.keep_stale = 0;
    u_gap.extra_delay = 0;
    u_split.report_min = 0;
    u_split.report_delay = 8;
    u_split.report_hold = 0;
    #0.5 rst_n = 1'b1;
    reset_cycle = cycle;
  endtask

  function automatic void setup_defaults();
    for (int t = 0; t < int'(MAX_TEMPLATES); t++) begin
      templates[t] = make_template(t % 3);
    end
    for (int c = 0; c < 64; c++) begin
      chan_cfg[c]      = '0;
      template_kind[c] = 0;
    end
    length_min = 24;
    length_max = 24;
    u_split.ready_percent = 100;
    u_gap.ready_percent = 100;
    for (int p = 0; p < 4; p++) begin
      set_port_mode(p, 0, 0);
    end
  endfunction

  function automatic void set_port_mode(input int port, input int line_rate, input int idle);
    if (port == 0) begin
      g_port[0].u_bfm.line_rate = line_rate;
      g_port[0].u_bfm.idle_percent = idle;
    end else if (port == 1) begin
      g_port[1].u_bfm.line_rate = line_rate;
      g_port[1].u_bfm.idle_percent = idle;
    end else if (port == 2) begin
      g_port[2].u_bfm.line_rate = line_rate;
      g_port[2].u_bfm.idle_percent = idle;
    end else begin
      g_port[3].u_bfm.line_rate = line_rate;
      g_port[3].u_bfm.idle_percent = idle;
    end
  endfunction

  function automatic int overflows();
    return g_port[0].u_bfm.overflows + g_port[1].u_bfm.overflows + g_port[2].u_bfm.overflows +
        g_port[3].u_bfm.overflows;
  endfunction

  function automatic void set_paced(input int on);
    g_port[0].u_bfm.paced = on;
    g_port[1].u_bfm.paced = on;
    g_port[2].u_bfm.paced = on;
    g_port[3].u_bfm.paced = on;
  endfunction

  function automatic void set_rx_depth(input int depth);
    g_port[0].u_bfm.rx_depth = depth;
    g_port[1].u_bfm.rx_depth = depth;
    g_port[2].u_bfm.rx_depth = depth;
    g_port[3].u_bfm.rx_depth = depth;
  endfunction

  function automatic int fifo_peak();
    int peak;
    peak = g_port[0].u_bfm.fifo_peak;
    if (g_port[1].u_bfm.fifo_peak > peak) peak = g_port[1].u_bfm.fifo_peak;
    if (g_port[2].u_bfm.fifo_peak > peak) peak = g_port[2].u_bfm.fifo_peak;
    if (g_port[3].u_bfm.fifo_peak > peak) peak = g_port[3].u_bfm.fifo_peak;
    return peak;
  endfunction

  // Live packets of a channel that reached the merged stream from the ahead buffer
  function automatic int stored_packets(input int channel);
    int n;
    n = 0;
    foreach (merged[i]) begin
      if (merged[i].channel == channel && merged[i].source == 4 && merged[i].origin != ORIGIN_REPLAY)
        n++;
    end
    return n;
  endfunction

  // Tests listed in +known_failures=a,b fail without failing the run; they are the README's known issues
  function automatic bit is_known_failure(input string name);
    string list;
    if (!$value$plusargs("known_failures=%s", list)) return 1'b0;
    list = {",", list, ","};
    for (int start = 0; start + name.len() + 2 <= list.len(); start++) begin
      if (list.substr(start, start + name.len() + 1) == {",", name, ","}) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Every gap or abort token names the lower end of a range the gap model was told about, and
  // every session token comes with a session event that says a token was sent
  function automatic int check_tokens(input int channels[$]);
    int errors;
    int used[int];
    errors = 0;
    foreach (token_log[t]) begin
      bit found;
      bit wanted;
      wanted = 0;
      foreach (channels[i]) wanted |= (channels[i] == token_log[t].channel);
      if (!wanted) continue;
      found = 0;
      foreach (u_gap.history[i]) begin
        if (found || used.exists(i) || u_gap.history[i].channel != token_log[t].channel) continue;
        case (token_log[t].kind)
          TOKEN_SESSION:
          found = u_gap.history[i].kind == HOLE_SESSION && u_gap.history[i].token_sent;
          TOKEN_ABORT:
          found = u_gap.history[i].kind == HOLE_ABORT && u_gap.history[i].lo == token_log[t].first;
          default:
          found = (u_gap.history[i].kind == HOLE_DECLARED ||
                   (u_gap.history[i].kind == HOLE_ABORT && u_gap.history[i].declared_now)) &&
              u_gap.history[i].lo == token_log[t].first;
        endcase
        if (found) used[i] = 1;
      end
      if (!found) begin
        $display("TOKEN ERROR: channel %0d token %s at %0d has no matching hole event",
                 token_log[t].channel, token_log[t].kind.name(), token_log[t].first);
        errors++;
      end
    end
    return errors;
  endfunction

  // Ends a test: every channel's ledger is checked and the result recorded
  task automatic finish_test(input string name, input int channels[$], input int extra_errors = 0);
    int errors;
    errors = extra_errors + u_split.errors;
    u_split.errors = 0;
    foreach (channels[i]) begin
      errors += ledger.check(channels[i], 0);
    end
    errors += check_tokens(channels);
    errors += ledger.errors;
    ledger.errors = 0;
    if (errors == 0) begin
      results.push_back($sformatf(
                        "  %-28s PASS  delivered %0d declared %0d",
                        name,
                        ledger.delivered_total,
                        ledger.declared_total
                        ));
    end else if (is_known_failure(name)) begin
      results.push_back($sformatf("  %-28s FAIL  %0d errors, a known issue", name, errors));
    end else begin
      results.push_back($sformatf("  %-28s FAIL  %0d errors", name, errors));
      failures++;
    end
    $display("%s: %s (%0d errors, delivered %0d, declared %0d, cycle %0d)", name,
             errors == 0 ? "pass" : "FAIL", errors, ledger.delivered_total, ledger.declared_total,
             cycle);
  endtask


  `include "arb_tests.svh"
  `include "arb_tests_seq.svh"
  `include "arb_tests_rules.svh"
  `include "arb_tests_ends.svh"

  // MAIN
  initial begin
    string only;
    rst_n    = 1'b0;
    cycle    = 0;
    failures = 0;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    seed   = seed * 32'h01000193 + 32'h811C_9DC5;
    ledger = new();
    setup_defaults();
    if (!$value$plusargs("test=%s", only)) begin
      only = "";
    end
    run_tests(only);
    run_seq_tests(only);
    run_rule_tests(only);
    run_end_tests(only);
    $display("hfh_arb unit results:");
    foreach (results[i]) begin
      $display("%s", results[i]);
    end
    if (failures == 0) begin
      $display("PASS: hfh_arb, %0d tests", results.size());
      $finish;
    end else begin
      $display("FAIL: hfh_arb, %0d of %0d tests failed", failures, results.size());
      $fatal(1, "hfh_arb tests failed");
    end
  end

endmodule
