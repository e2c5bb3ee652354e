// Unit testbench of hfh_csr: register access, table commands, statistics and interrupt.
module tb_hfh_csr;

  import hfh_pkg::*;

  localparam hfh_cfg_t CFG = HFH_CFG;
  localparam int unsigned SOURCES = 8;
  localparam int unsigned WATCHDOG = 4000000;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  logic           [AXIL_ADDR_W-1:0] awaddr;
  logic                             awvalid;
  logic                             awready;
  logic           [           31:0] wdata;
  logic           [            3:0] wstrb;
  logic                             wvalid;
  logic                             wready;
  logic           [            1:0] bresp;
  logic                             bvalid;
  logic                             bready;
  logic           [AXIL_ADDR_W-1:0] araddr;
  logic                             arvalid;
  logic                             arready;
  logic           [           31:0] rdata;
  logic           [            1:0] rresp;
  logic                             rvalid;
  logic                             rready;
  time_t                            ptp_time;
  logic                             chan_cfg_wr_valid;
  chan_cfg_wr_t                     chan_cfg_wr;
  logic                             chan_cfg_done;
  chan_cfg_t                        chan_cfg        [ MAX_CHANNELS];
  template_t                        templates       [MAX_TEMPLATES];
  logic                             tmpl_wr_valid;
  tmpl_wr_t                         tmpl_wr;
  template_t                        tmpl_copy       [MAX_TEMPLATES];
  logic                             accept;
  logic                             chan_host_valid;
  logic                             fld_host_valid;
  logic                             sym_host_valid;
  host_req_t                        host_req;
  logic                             chan_host_ready;
  logic                             fld_host_ready;
  logic                             sym_host_ready;
  logic                             chan_host_done;
  logic                             fld_host_done;
  logic                             sym_host_done;
  host_rsp_t                        chan_host_rsp;
  host_rsp_t                        fld_host_rsp;
  host_rsp_t                        sym_host_rsp;
  logic                             book_read_valid;
  logic                             book_read_ready;
  book_read_req_t                   book_read_req;
  logic                             book_read_done;
  book_read_rsp_t                   book_read_rsp;
  logic                             init_done;
  logic                             event_pending;
  stat_inc_t                        stat_inc        [      SOURCES];
  logic           [    SOURCES-1:0] stat_is_drop;
  logic                             irq;

  hfh_csr #(
      .CFG           (CFG),
      .STAT_SOURCES  (SOURCES),
      .STAT_BANK_MAP (hfh_stats_pkg::NO_BANKS),
      .STAT_FIXED_MAP(hfh_stats_pkg::NO_FIXED),
      .STAT_DEEP     ('1),
      .STAT_NO_QUEUE ('0)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axil_awaddr  (awaddr),
      .s_axil_awvalid (awvalid),
      .s_axil_awready (awready),
      .s_axil_wdata   (wdata),
      .s_axil_wstrb   (wstrb),
      .s_axil_wvalid  (wvalid),
      .s_axil_wready  (wready),
      .s_axil_bresp   (bresp),
      .s_axil_bvalid  (bvalid),
      .s_axil_bready  (bready),
      .s_axil_araddr  (araddr),
      .s_axil_arvalid (arvalid),
      .s_axil_arready (arready),
      .s_axil_rdata   (rdata),
      .s_axil_rresp   (rresp),
      .s_axil_rvalid  (rvalid),
      .s_axil_rready  (rready),
      .ptp_time       (ptp_time),
      .chan_cfg_wr_valid(chan_cfg_wr_valid),
      .chan_cfg_wr      (chan_cfg_wr),
      .templates      (templates),
      .tmpl_wr_valid  (tmpl_wr_valid),
      .tmpl_wr        (tmpl_wr),
      .accept         (accept),
      .chan_cfg_done  (chan_cfg_done),
      .chan_host_valid(chan_host_valid),
      .fld_host_valid (fld_host_valid),
      .sym_host_valid (sym_host_valid),
      .host_req       (host_req),
      .chan_host_ready(chan_host_ready),
      .fld_host_ready (fld_host_ready),
      .sym_host_ready (sym_host_ready),
      .chan_host_done (chan_host_done),
      .fld_host_done  (fld_host_done),
      .sym_host_done  (sym_host_done),
      .chan_host_rsp  (chan_host_rsp),
      .fld_host_rsp   (fld_host_rsp),
      .sym_host_rsp   (sym_host_rsp),
      .book_read_valid(book_read_valid),
      .book_read_ready(book_read_ready),
      .book_read_req  (book_read_req),
      .book_read_done (book_read_done),
      .book_read_rsp  (book_read_rsp),
      .init_done      (init_done),
      .event_pending  (event_pending),
      .stat_inc       (stat_inc),
      .stat_is_drop   (stat_is_drop),
      .irq            (irq)
  );

  localparam int unsigned TEMPLATE_WORDS_TB = ($bits(template_t) + 31) / 32;

  int errors = 0;
  int unsigned seed;

  // AXI4-LITE MASTER
  task automatic write32(input logic [AXIL_ADDR_W-1:0] address, input logic [31:0] value,
                         input logic [3:0] strobe = 4'hF, output logic [1:0] response);
    @(negedge clk);
    awaddr  = address;
    awvalid = 1'b1;
    wdata   = value;
    wstrb   = strobe;
    wvalid  = 1'b1;
    do @(posedge clk); while (!(awready && wready));
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    repeat ($urandom_range(2)) @(negedge clk);
    bready = 1'b1;
    do @(posedge clk); while (!bvalid);
    response = bresp;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic read32(input logic [AXIL_ADDR_W-1:0] address, output logic [31:0] value,
                        output logic [1:0] response, input bit now = 1'b0);
    if (!now) @(negedge clk);
    araddr  = address;
    arvalid = 1'b1;
    do @(posedge clk); while (!arready);
    @(negedge clk);
    arvalid = 1'b0;
    repeat ($urandom_range(2)) @(negedge clk);
    rready = 1'b1;
    do @(posedge clk); while (!rvalid);
    value    = rdata;
    response = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic expect_read(input logic [AXIL_ADDR_W-1:0] address, input logic [31:0] want,
                             input logic [1:0] want_response = 2'b00, input bit now = 1'b0);
    logic [31:0] value;
    logic [ 1:0] response;
    read32(address, value, response, now);
    if (value !== want || response !== want_response) begin
      $error("read %h: got %h/%0d, want %h/%0d", address, value, response, want, want_response);
      errors++;
    end
  endtask

  task automatic write_ok(input logic [AXIL_ADDR_W-1:0] address, input logic [31:0] value);
    logic [1:0] response;
    write32(address, value, 4'hF, response);
    if (response !== 2'b00) begin
      $error("write %h refused", address);
      errors++;
    end
  endtask

  // The unit takes its reset already synchronized. Both channels stay closed in the cycle its
  // reset ends and take a waiting read at the second edge after it.
  task automatic check_wake();
    @(posedge clk);
    if (arready || awready || wready) begin
      $error("AXI4-Lite ready in the cycle reset ends");
      errors++;
    end
    @(posedge clk);
    if (!arready) begin
      $error("AXI4-Lite read not taken at the second edge after reset");
      errors++;
    end
  endtask

  // CONFIGURATION BROADCAST MODEL
  // Every channel is broadcast once with its reset value after reset, in channel order and before
  // chan_cfg_done, then once for every write of a channel word with the channel's whole new word.
  localparam logic [31:0] CFG_WORD_MASK[3] = '{32'h0000_7777, 32'hFFFF_FFFF, 32'hFFFF_FFFF};

  typedef struct {
    int unsigned channel;
    logic [31:0] words[3];
  } cfg_expect_t;

  logic        [31:0] cfg_model    [MAX_CHANNELS][3];
  cfg_expect_t        cfg_expected [$];
  int unsigned        walk_next;
  int unsigned        cfg_broadcasts;

  function automatic logic [31:0] cfg_word_of(input chan_cfg_t value, input int word);
    logic [31:0] result;
    result = '0;
    unique case (word)
      0: begin
        result[0]     = value.enable;
        result[2:1]   = value.arb_mode;
        result[6:4]   = value.template_id;
        result[10:8]  = value.venue;
        result[12]    = value.key_kind;
        result[13]    = value.replay_on;
        result[14]    = value.every_change;
      end
      1: result = {value.ahead_cap, value.wait_window};
      default: result = value.recovery_timeout;
    endcase
    return result;
  endfunction

  always @(negedge rst_n) begin
    walk_next = 0;
    cfg_expected.delete();
    for (int channel = 0; channel < int'(MAX_CHANNELS); channel++) begin
      for (int word = 0; word < 3; word++) cfg_model[channel][word] = '0;
    end
  end

  // A unit's copy of the configuration, kept from the broadcast alone
  always @(posedge clk) begin
    if (rst_n && chan_cfg_wr_valid) chan_cfg[chan_cfg_wr.channel] <= chan_cfg_wr.cfg;
  end

  always @(posedge clk) begin
    if (rst_n && chan_cfg_wr_valid) begin
      cfg_broadcasts++;
      if (walk_next < CFG.channels) begin
        if (chan_cfg_wr.channel != chan_t'(walk_next) || chan_cfg_wr.cfg != '0 || chan_cfg_done) begin
          $error("reset broadcast %0d: channel %0d, word %h, init done %0d", walk_next,
                 chan_cfg_wr.channel, chan_cfg_wr.cfg, chan_cfg_done);
          errors++;
        end
        walk_next++;
      end else if (cfg_expected.size() == 0) begin
        $error("broadcast of channel %0d without a write", chan_cfg_wr.channel);
        errors++;
      end else begin
        cfg_expect_t want;
        want = cfg_expected.pop_front();
        if (chan_cfg_wr.channel != chan_t'(want.channel)
            || cfg_word_of(chan_cfg_wr.cfg, 0) != want.words[0]
            || cfg_word_of(chan_cfg_wr.cfg, 1) != want.words[1]
            || cfg_word_of(chan_cfg_wr.cfg, 2) != want.words[2]) begin
          $error("broadcast of channel %0d: got %h for channel %0d", want.channel, chan_cfg_wr.cfg,
                 chan_cfg_wr.channel);
          errors++;
        end
      end
    end
  end

  // A write of a channel word, with the broadcast it must cause
  task automatic write_chan(input int unsigned channel, input int word, input logic [31:0] value,
                            input logic [3:0] strobe = 4'hF);
    logic        [ 1:0] response;
    logic        [31:0] bytes;
    cfg_expect_t        want;
    for (int lane = 0; lane < 4; lane++) bytes[lane*8+:8] = {8{strobe[lane]}};
    cfg_model[channel][word] = ((cfg_model[channel][word] & ~bytes) | (value & bytes)) &
        CFG_WORD_MASK[word];
    want.channel = channel;
    for (int index = 0; index < 3; index++) want.words[index] = cfg_model[channel][index];
    cfg_expected.push_back(want);
    write32(CHAN_BASE + 20'(CHAN_STRIDE * channel + 4 * word), value, strobe, response);
    if (response !== 2'b00) begin
      $error("channel %0d word %0d write refused", channel, word);
      errors++;
    end
  endtask

  // A reading unit's copy of the templates, kept from the broadcast alone
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < int'(MAX_TEMPLATES); index++) tmpl_copy[index] <= '0;
    end else if (tmpl_wr_valid) begin
      tmpl_copy[tmpl_wr.id] <= tmpl_wr.tmpl;
    end
  end

  logic chan_busy_hold = 1'b0;

  // TABLE UNITS
  // Each stand-in unit accepts after a random delay and answers with a function of the request.
  host_req_t seen_req;

  task automatic serve(input int which);
    forever begin
      @(posedge clk);
      if ((which == 0 && chan_host_valid) || (which == 1 && fld_host_valid)
          || (which == 2 && sym_host_valid)) begin
        host_rsp_t answer;
        repeat ($urandom_range(3)) @(negedge clk);
        while (chan_busy_hold) @(negedge clk);
        @(negedge clk);
        seen_req = host_req;
        answer.status = host_status_e'(host_req.addr[1:0]);
        answer.data = ~host_req.data ^ HOST_DATA_W'(which);
        unique case (which)
          0: begin
            chan_host_ready = 1'b1;
            chan_host_rsp   = answer;
          end
          1: begin
            fld_host_ready = 1'b1;
            fld_host_rsp   = answer;
          end
          default: begin
            sym_host_ready = 1'b1;
            sym_host_rsp   = answer;
          end
        endcase
        @(negedge clk);
        chan_host_ready = 1'b0;
        fld_host_ready  = 1'b0;
        sym_host_ready  = 1'b0;
        repeat ($urandom_range(4)) @(negedge clk);
        unique case (which)
          0: chan_host_done = 1'b1;
          1: fld_host_done = 1'b1;
          default: sym_host_done = 1'b1;
        endcase
        @(negedge clk);
        chan_host_done = 1'b0;
        fld_host_done  = 1'b0;
        sym_host_done  = 1'b0;
      end
    end
  endtask

  int unsigned book_reads = 0;

  task automatic serve_book();
    forever begin
      @(posedge clk);
      if (book_read_valid) begin
        book_reads++;
        @(negedge clk);
        book_read_ready               = 1'b1;
        book_read_rsp                 = '0;
        book_read_rsp.entry.bid.price = 36'(book_read_req.instrument) * 3;
        book_read_rsp.entry.channel   = 6'(book_read_req.venue);
        book_read_rsp.cons.dirty      = book_read_req.consolidated;
        @(negedge clk);
        book_read_ready = 1'b0;
        repeat (2) @(negedge clk);
        book_read_done = 1'b1;
        @(negedge clk);
        book_read_done = 1'b0;
      end
    end
  endtask

  task automatic run_command(input host_op_e op, input logic [23:0] address,
                             input logic [95:0] data, output logic [31:0] status);
    logic [1:0] response;
    write_ok(REG_TABLE_ADDR, 32'(address));
    write_ok(REG_TABLE_DATA0, data[31:0]);
    write_ok(REG_TABLE_DATA1, data[63:32]);
    write_ok(REG_TABLE_DATA2, data[95:64]);
    write32(REG_TABLE_CMD, 32'(op), 4'hF, response);
    if (response !== 2'b00) begin
      $error("table command refused");
      errors++;
    end
    do begin
      logic [1:0] read_response;
      read32(REG_TABLE_STATUS, status, read_response);
    end while (status[0]);
  endtask

  // A command that finishes at once with HOST_ERROR, reaches no unit and raises IRQ_TABLE_DONE
  task automatic expect_refused(input host_op_e op, input logic [23:0] address, input string what);
    logic        [31:0] status;
    logic        [31:0] value;
    logic        [ 1:0] response;
    int unsigned        reads;
    host_req_t          last_req;
    reads    = book_reads;
    last_req = seen_req;
    write_ok(REG_IRQ_STATUS, 32'hF);
    run_command(op, address, 96'h0, status);
    if (status[2:1] !== 2'(HOST_ERROR) || book_reads != reads || seen_req != last_req) begin
      $error("%s: status %h, %0d book reads", what, status, book_reads - reads);
      errors++;
    end
    read32(REG_IRQ_STATUS, value, response);
    if (!value[IRQ_TABLE_DONE] || !irq) begin
      $error("%s: IRQ_TABLE_DONE not raised (status %h, irq %0d)", what, value, irq);
      errors++;
    end
  endtask

  // STATISTICS MODEL
  longint unsigned counts[int unsigned];

  task automatic pulse_stats(input int cycles, input int unsigned percent = 5,
                             input int unsigned spread = 3);
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      for (int source = 0; source < int'(SOURCES); source++) begin
        stat_inc[source].valid = ($urandom_range(99) < percent);
        stat_inc[source].id    = STAT_ID_W'(source * 7 + $urandom_range(spread - 1));
        if (stat_inc[source].valid) counts[stat_inc[source].id]++;
      end
    end
    @(negedge clk);
    for (int source = 0; source < int'(SOURCES); source++) stat_inc[source].valid = 1'b0;
  endtask

  // Every source pulses every cycle. In the held mode a source names four counters of its own and
  // shared ones, in the moving mode it moves to a fresh counter every two service intervals.
  localparam int unsigned SERVICE = 2 * (SOURCES + 2);
  localparam int unsigned SHARED = 1000;

  longint unsigned cycle_count = 0;
  int unsigned     watched;
  longint unsigned history[longint unsigned];
  logic            streaming = 1'b0;
  longint unsigned accepted_cycle;
  longint unsigned answered_cycle;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (arvalid && arready) accepted_cycle = cycle_count;
    if (rvalid && rready) answered_cycle = cycle_count;
  end

  // Write response latency once the reset walk has ended: three cycles for a channel or template
  // word
  longint unsigned write_taken_cycle;
  logic [AXIL_ADDR_W-1:0] write_taken_addr;
  logic bvalid_seen = 1'b0;
  logic write_after_walk = 1'b0;

  always @(posedge clk) begin
    if (rst_n && awvalid && awready) begin
      write_taken_cycle = cycle_count;
      write_taken_addr  = awaddr;
      write_after_walk  = chan_cfg_done;
    end
    if (rst_n && bvalid && !bvalid_seen && write_after_walk) begin
      int unsigned want;
      want = 0;
      if (write_taken_addr >= TMPL_BASE && write_taken_addr < TMPL_BASE + 20'(TMPL_STRIDE * MAX_TEMPLATES)
          && write_taken_addr[5:2] < 4'(TEMPLATE_WORDS_TB)) begin
        want = 3;
      end else if (write_taken_addr >= CHAN_BASE && write_taken_addr < CHAN_BASE + 20'(CHAN_STRIDE * CFG.channels)
                   && write_taken_addr[4:2] < 3'd3) begin
        want = 3;
      end
      if (want != 0 && cycle_count - write_taken_cycle != longint'(want)) begin
        $error("write of %h answered after %0d cycles, want %0d", write_taken_addr,
               cycle_count - write_taken_cycle, want);
        errors++;
      end
    end
    bvalid_seen <= rst_n && bvalid;
  end

  task automatic stream_stats(input int cycles, input bit moving);
    int unsigned current[SOURCES];
    for (int source = 0; source < int'(SOURCES); source++) begin
      current[source] = 200 + $urandom_range(SHARED - 201);
    end
    streaming = 1'b1;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      for (int source = 0; source < int'(SOURCES); source++) begin
        int unsigned id;
        if (moving) begin
          if (cycle % int'(2 * SERVICE) == source) begin
            current[source] = 200 + $urandom_range(SHARED - 201);
          end
          id = current[source];
        end else begin
          unique case ($urandom_range(3))
            0: id = 16 * source;
            1: id = 16 * source + 1;
            2: id = SHARED;
            default: id = SHARED + 1 + source % 2;
          endcase
        end
        stat_inc[source].valid = 1'b1;
        stat_inc[source].id    = STAT_ID_W'(id);
        counts[id]++;
      end
      history[cycle_count] = counts[watched];
    end
    @(negedge clk);
    for (int source = 0; source < int'(SOURCES); source++) stat_inc[source].valid = 1'b0;
    streaming = 1'b0;
  endtask

  // A live read must hold every increment pulsed before its address was accepted and none pulsed
  // after its data was returned.
  task automatic read_live(input bit moving);
    while (streaming) begin
      logic [31:0] low;
      logic [31:0] high;
      logic [ 1:0] response;
      longint unsigned floor_count;
      longint unsigned ceiling_count;
      watched = moving ? 200 + $urandom_range(SHARED - 201) : (($urandom_range(1) == 0) ?
          SHARED : 16 * $urandom_range(SOURCES - 1));
      repeat (2) @(negedge clk);
      read32(STAT_BASE + 20'(8 * watched), low, response);
      if (!streaming) break;
      floor_count   = history.exists(accepted_cycle - 1) ? history[accepted_cycle - 1] : 0;
      ceiling_count = history.exists(answered_cycle) ? history[answered_cycle] : counts[watched];
      read32(STAT_BASE + 20'(8 * watched) + 4, high, response);
      if ({high, low} < floor_count || {high, low} > ceiling_count) begin
        $error("live read of counter %0d: %0d outside %0d to %0d", watched, {high, low},
               floor_count, ceiling_count);
        errors++;
      end
      history.delete();
    end
  endtask

  task automatic check_counters();
    for (int id = 0; id < int'(STAT_COUNTERS); id++) begin
      logic [31:0] low;
      logic [31:0] high;
      logic [ 1:0] response;
      longint unsigned want;
      want = counts.exists(id) ? counts[id] : 0;
      read32(STAT_BASE + 20'(8 * id), low, response);
      read32(STAT_BASE + 20'(8 * id) + 4, high, response);
      if ({high, low} != want) begin
        $error("counter %0d: got %0d want %0d", id, {high, low}, want);
        errors++;
      end
    end
  endtask

  // ENGINE AT THE TOP'S SIZE
  // A second engine with as many sources as hfh_top runs beside the registers under its own reset.
  localparam int unsigned WIDE = 40;

  logic                 wide_rst_n;
  stat_inc_t            wide_inc         [WIDE];
  logic                 wide_read_valid;
  logic                 wide_read_ready;
  logic [STAT_ID_W-1:0] wide_read_id;
  logic                 wide_read_done;
  logic [         63:0] wide_read_data;
  logic                 wide_clearing;
  longint unsigned      wide_counts      [int unsigned];
  bit                   wide_finished = 1'b0;

  hfh_csr_stats #(
      .SOURCES  (WIDE),
      .BANK_MAP (hfh_stats_pkg::NO_BANKS),
      .FIXED_MAP(hfh_stats_pkg::NO_FIXED),
      .DEEP     ('1),
      .NO_QUEUE ('0)
  ) u_wide (
      .clk       (clk),
      .rst_n     (wide_rst_n),
      .increments(wide_inc),
      .read_valid(wide_read_valid),
      .read_ready(wide_read_ready),
      .read_id   (wide_read_id),
      .read_done (wide_read_done),
      .read_data (wide_read_data),
      .clearing  (wide_clearing)
  );

  task automatic wide_read(input int unsigned id, output longint unsigned value);
    @(negedge clk);
    wide_read_valid = 1'b1;
    wide_read_id    = STAT_ID_W'(id);
    do @(posedge clk); while (!wide_read_ready);
    @(negedge clk);
    wide_read_valid = 1'b0;
    do @(posedge clk); while (!wide_read_done);
    value = wide_read_data;
  endtask

  task automatic wide_stream(input int cycles, input bit moving);
    int unsigned current[WIDE];
    for (int source = 0; source < int'(WIDE); source++) current[source] = 200 + source;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      for (int source = 0; source < int'(WIDE); source++) begin
        int unsigned id;
        if (moving) begin
          if (cycle % int'(4 * (WIDE + 2)) == source) begin
            current[source] = 200 + $urandom_range(SHARED - 201);
          end
          id = current[source];
        end else begin
          unique case ($urandom_range(3))
            0: id = 16 * (source % 64) + 128;
            1: id = source;
            2: id = SHARED;
            default: id = SHARED + 1 + source % 3;
          endcase
        end
        wide_inc[source].valid = 1'b1;
        wide_inc[source].id    = STAT_ID_W'(id);
        wide_counts[id]++;
      end
    end
    @(negedge clk);
    for (int source = 0; source < int'(WIDE); source++) wide_inc[source].valid = 1'b0;
  endtask

  task automatic wide_check(string name);
    for (int id = 0; id < int'(STAT_COUNTERS); id++) begin
      longint unsigned value;
      longint unsigned want;
      want = wide_counts.exists(id) ? wide_counts[id] : 0;
      wide_read(id, value);
      if (value != want) begin
        $error("%s: counter %0d got %0d want %0d", name, id, value, want);
        errors++;
      end
    end
  endtask

  initial begin
    wide_rst_n = 1'b0;
    wide_read_valid = 1'b0;
    wide_read_id = '0;
    for (int source = 0; source < int'(WIDE); source++) wide_inc[source] = '0;
    repeat (3) @(negedge clk);
    wide_rst_n = 1'b1;
    @(negedge clk);
    while (wide_clearing) @(negedge clk);
    wide_stream(30000, 1'b0);
    wide_check("forty sources, held counters");
    wide_stream(30000, 1'b1);
    wide_check("forty sources, moving counters");
    wide_finished = 1'b1;
  end

  // ENGINE WITH CHANNEL BANKS AT PEAK RATE
  // A third engine has the top's sources and banks. Every source pulses at the highest rate the
  // specification allows, live reads are checked against the counts at their request and answer,
  // and every counter is compared exactly once the sources stop.
  localparam int unsigned PEAK_SOURCES = hfh_stats_pkg::TOP_SOURCES;
  localparam int unsigned PEAK_ARB = hfh_stats_pkg::ARB_BASE;
  localparam int unsigned PEAK_ARB_LANES = hfh_stats_pkg::ARB_LANES;
  localparam int unsigned PEAK_CHAN = hfh_stats_pkg::CHAN_LANE;
  localparam int unsigned PEAK_GAP = hfh_stats_pkg::GAP_LANE;
  localparam int unsigned PEAK_FLD = hfh_stats_pkg::FLD_LANE;
  localparam int unsigned PEAK_SYM = hfh_stats_pkg::SYM_LANE;
  localparam int unsigned PEAK_STALE = hfh_stats_pkg::STALE_LANE;
  localparam int unsigned PEAK_RECORD = hfh_stats_pkg::RECORD_LANE;
  localparam int unsigned PEAK_CONFLATED = hfh_stats_pkg::CONFLATED_LANE;
  localparam int unsigned PEAK_MESSAGE = hfh_stats_pkg::MESSAGE_LANE;
  localparam int unsigned PEAK_EVENT = hfh_stats_pkg::EVENT_LANE;
  localparam int unsigned FLD_RUN = 8;
  // Narrow bank rows, so that their carries into the SRAM are exercised
  localparam int unsigned PEAK_LOW_W = 6;

  logic                 peak_rst_n;
  stat_inc_t            peak_inc          [PEAK_SOURCES];
  logic                 peak_read_valid;
  logic                 peak_read_ready;
  logic [STAT_ID_W-1:0] peak_read_id;
  logic                 peak_read_done;
  logic [         63:0] peak_read_data;
  logic                 peak_clearing;
  longint unsigned      peak_counts       [int unsigned];
  longint unsigned      peak_history      [longint unsigned];
  int unsigned          peak_watched;
  longint unsigned      peak_cycle = 0;
  longint unsigned      peak_request;
  longint unsigned      peak_answer;
  bit                   peak_streaming = 1'b0;
  bit                   peak_finished = 1'b0;
  int unsigned          peak_reads;

  hfh_csr_stats #(
      .SOURCES  (PEAK_SOURCES),
      .CHANNELS (CFG.channels),
      .BANK_MAP (hfh_stats_pkg::TOP_BANKS),
      .FIXED_MAP(hfh_stats_pkg::TOP_FIXED),
      .DEEP     (hfh_stats_pkg::TOP_DEEP),
      .NO_QUEUE (hfh_stats_pkg::TOP_NO_QUEUE),
      .BANK_LOW_W(PEAK_LOW_W)
  ) u_peak (
      .clk       (clk),
      .rst_n     (peak_rst_n),
      .increments(peak_inc),
      .read_valid(peak_read_valid),
      .read_ready(peak_read_ready),
      .read_id   (peak_read_id),
      .read_done (peak_read_done),
      .read_data (peak_read_data),
      .clearing  (peak_clearing)
  );

  always @(posedge clk) peak_cycle <= peak_cycle + 1;

  function automatic int unsigned chan_id(input int unsigned channel, input int unsigned index);
    return CHAN_STAT_BASE + 16 * channel + index;
  endfunction

  function automatic int unsigned port_id(input int unsigned port, input int unsigned index);
    return PORT_STAT_BASE + 16 * port + index;
  endfunction

  // A channel other than the last one the source named
  function automatic int unsigned next_channel(input int unsigned last);
    int unsigned channel;
    channel = (last + 1 + $urandom_range(CFG.channels - 2)) % CFG.channels;
    return channel;
  endfunction

  task automatic peak_pulse(input int unsigned source, input int unsigned id);
    peak_inc[source].valid = 1'b1;
    peak_inc[source].id    = STAT_ID_W'(id);
    peak_counts[id]++;
  endtask

  task automatic peak_stream(input int cycles);
    int unsigned last[PEAK_SOURCES];
    int unsigned fld_run = 0;
    int unsigned phase = 0;
    for (int source = 0; source < int'(PEAK_SOURCES); source++) last[source] = 0;
    peak_streaming = 1'b1;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      for (int source = 0; source < int'(PEAK_SOURCES); source++) peak_inc[source] = '0;

      // Fixed counters in every cycle
      for (int port = 0; port < int'(PORTS); port++) begin
        for (int lane = 0; lane < 4; lane++) peak_pulse(5 * port + lane, port_id(port, lane));
        peak_pulse(5 * port + 4, GLOBAL_STAT_BASE + STAT_INIT_DROP);
        peak_pulse(20 + 2 * port, port_id(port, STAT_PORT_HDR_DROP));
        peak_pulse(20 + 2 * port + 1, port_id(port, STAT_PORT_MISS));
      end
      peak_pulse(PEAK_CHAN, GLOBAL_STAT_BASE + STAT_MATCH_FULL);
      peak_pulse(PEAK_RECORD, GLOBAL_STAT_BASE + STAT_RECORDS);
      peak_pulse(PEAK_CONFLATED, GLOBAL_STAT_BASE + STAT_CONFLATED);
      peak_pulse(PEAK_EVENT, GLOBAL_STAT_BASE + STAT_EVENTS);

      // Channel sources every other cycle, a rare skip shifting their phase
      if (phase == 1 && $urandom_range(63) == 0) phase = 1;
      else phase = (phase + 1) % 2;
      if (phase == 0) begin
        int unsigned channel;
        int unsigned lanes;
        channel = next_channel(last[PEAK_ARB]);
        last[PEAK_ARB] = channel;
        lanes = 1 + $urandom_range(PEAK_ARB_LANES - 1);
        for (int lane = 0; lane < int'(lanes); lane++) begin
          if ($urandom_range(15) == 0) begin
            peak_pulse(PEAK_ARB + lane, port_id($urandom_range(PORTS - 1), STAT_PORT_DISABLED));
          end else begin
            peak_pulse(PEAK_ARB + lane, chan_id(channel,
                                                hfh_stats_pkg::ARB_INDEX[$urandom_range(
                                                    hfh_stats_pkg::ARB_INDICES - 1
                                                )]));
          end
        end
        last[PEAK_GAP] = next_channel(last[PEAK_GAP]);
        if ($urandom_range(15) == 0) begin
          peak_pulse(PEAK_GAP, GLOBAL_STAT_BASE + STAT_REPLAY_NO_CHAN);
        end else begin
          peak_pulse(PEAK_GAP, chan_id(last[PEAK_GAP], STAT_CHAN_REPLAY_DROP));
        end
        last[PEAK_SYM] = next_channel(last[PEAK_SYM]);
        peak_pulse(PEAK_SYM, chan_id(last[PEAK_SYM], STAT_CHAN_SKIPPED));
        last[PEAK_STALE] = next_channel(last[PEAK_STALE]);
        peak_pulse(PEAK_STALE, chan_id(last[PEAK_STALE], STAT_CHAN_REPLAY_STALE));
        last[PEAK_MESSAGE] = next_channel(last[PEAK_MESSAGE]);
        peak_pulse(PEAK_MESSAGE, chan_id(last[PEAK_MESSAGE], STAT_CHAN_MESSAGES));
      end

      // Skips of hfh_fld in runs of eight cycles with one idle cycle between
      if (fld_run < FLD_RUN) begin
        last[PEAK_FLD] = next_channel(last[PEAK_FLD]);
        peak_pulse(PEAK_FLD, chan_id(last[PEAK_FLD], STAT_CHAN_SKIPPED));
        fld_run++;
      end else begin
        fld_run = 0;
      end

      peak_history[peak_cycle] = peak_counts.exists(peak_watched) ? peak_counts[peak_watched] : 0;
    end
    @(negedge clk);
    for (int source = 0; source < int'(PEAK_SOURCES); source++) peak_inc[source] = '0;
    peak_streaming = 1'b0;
  endtask

  task automatic peak_read(input int unsigned id, output longint unsigned value);
    @(negedge clk);
    peak_read_valid = 1'b1;
    peak_read_id    = STAT_ID_W'(id);
    peak_request    = peak_cycle;
    do @(posedge clk); while (!peak_read_ready);
    @(negedge clk);
    peak_read_valid = 1'b0;
    do @(posedge clk); while (!peak_read_done);
    peak_answer = peak_cycle;
    value = peak_read_data;
  endtask

  // Reads back to back while the sources run. The value must hold every pulse presented up to
  // the cycle that raised the request and none presented after the cycle of the answer.
  task automatic peak_read_live();
    while (peak_streaming) begin
      longint unsigned value;
      longint unsigned floor_count;
      longint unsigned ceiling_count;
      unique case ($urandom_range(3))
        0: peak_watched = chan_id($urandom_range(CFG.channels - 1), STAT_CHAN_SKIPPED);
        1: peak_watched = chan_id($urandom_range(CFG.channels - 1), STAT_CHAN_MESSAGES);
        2: peak_watched = chan_id($urandom_range(CFG.channels - 1), $urandom_range(15));
        default: peak_watched = $urandom_range(CHAN_STAT_BASE - 1);
      endcase
      peak_history.delete();
      repeat (3) @(negedge clk);
      peak_read(peak_watched, value);
      if (!peak_history.exists(peak_request) || !peak_history.exists(peak_answer)) break;
      floor_count   = peak_history[peak_request];
      ceiling_count = peak_history[peak_answer];
      peak_reads++;
      if (value < floor_count || value > ceiling_count) begin
        $error("peak: live read of counter %0d got %0d outside %0d to %0d", peak_watched, value,
               floor_count, ceiling_count);
        errors++;
      end
    end
  endtask

  task automatic peak_check(string name, bit zero);
    for (int id = 0; id < int'(STAT_COUNTERS); id++) begin
      longint unsigned value;
      longint unsigned want;
      want = (!zero && peak_counts.exists(id)) ? peak_counts[id] : 0;
      peak_read(id, value);
      if (value != want) begin
        $error("%s: counter %0d got %0d want %0d", name, id, value, want);
        errors++;
      end
    end
  endtask

  initial begin
    peak_rst_n = 1'b0;
    peak_read_valid = 1'b0;
    peak_read_id = '0;
    peak_reads = 0;
    for (int source = 0; source < int'(PEAK_SOURCES); source++) peak_inc[source] = '0;
    repeat (3) @(negedge clk);
    peak_rst_n = 1'b1;
    @(negedge clk);
    while (peak_clearing) @(negedge clk);
    fork
      peak_stream(180000);
      peak_read_live();
    join
    peak_check("peak rate with banks", 1'b0);

    // Core reset under traffic, then the banks must read zero
    fork
      peak_stream(200);
      begin
        repeat (100) @(negedge clk);
        peak_rst_n = 1'b0;
      end
    join
    peak_counts.delete();
    @(negedge clk);
    peak_rst_n = 1'b1;
    @(negedge clk);
    while (peak_clearing) @(negedge clk);
    peak_check("zero after reset", 1'b1);
    fork
      peak_stream(120000);
      peak_read_live();
    join
    peak_check("peak rate after reset", 1'b0);
    $display("peak: %0d live reads compared", peak_reads);
    if (peak_reads < 1000) begin
      $error("peak: only %0d live reads", peak_reads);
      errors++;
    end
    peak_finished = 1'b1;
  end

  // SEQUENCE
  initial begin
    logic [31:0] value;
    logic [ 1:0] response;
    logic [31:0] status;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    {awvalid, wvalid, bready, arvalid, rready} = '0;
    awaddr = '0;
    araddr = '0;
    wdata = '0;
    wstrb = '0;
    ptp_time = 64'h0123_4567_89AB_CDEF;
    {chan_host_ready, fld_host_ready, sym_host_ready} = '0;
    {chan_host_done, fld_host_done, sym_host_done} = '0;
    chan_host_rsp = '0;
    fld_host_rsp = '0;
    sym_host_rsp = '0;
    book_read_ready = 1'b0;
    book_read_done = 1'b0;
    book_read_rsp = '0;
    init_done = 1'b0;
    event_pending = 1'b0;
    stat_is_drop = '0;
    stat_is_drop[0] = 1'b1;
    for (int source = 0; source < int'(SOURCES); source++) stat_inc[source] = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // First access in the cycle after reset
    fork
      expect_read(REG_ID, HFH_ID, 2'b00, 1'b1);
      check_wake();
    join
    expect_read(REG_VERSION, HFH_VERSION);
    expect_read(REG_CTRL, 32'h1);

    fork
      serve(0);
      serve(1);
      serve(2);
      serve_book();
    join_none

    // Channel registers and the configuration they drive
    for (int round = 0; round < 40; round++) begin
      int unsigned channel;
      logic [31:0] config_word;
      logic [31:0] window_word;
      logic [31:0] recovery_word;
      channel = $urandom_range(CFG.channels - 1);
      config_word = $urandom & 32'h7FFF;
      window_word = $urandom;
      recovery_word = $urandom;
      write_chan(channel, 0, config_word);
      write_chan(channel, 1, window_word);
      write_chan(channel, 2, recovery_word);
      @(negedge clk);
      if (chan_cfg[channel].enable != config_word[CHAN_CFG_ENABLE]
          || chan_cfg[channel].arb_mode != config_word[CHAN_CFG_MODE+:2]
          || chan_cfg[channel].template_id != config_word[CHAN_CFG_TEMPLATE+:3]
          || chan_cfg[channel].venue != config_word[CHAN_CFG_VENUE+:3]
          || chan_cfg[channel].key_kind != config_word[CHAN_CFG_KEY]
          || chan_cfg[channel].replay_on != config_word[CHAN_CFG_REPLAY]
          || chan_cfg[channel].every_change != config_word[CHAN_CFG_EVERY]
          || chan_cfg[channel].wait_window != window_word[15:0]
          || chan_cfg[channel].ahead_cap != window_word[31:16]
          || chan_cfg[channel].recovery_timeout != recovery_word) begin
        $error("channel %0d configuration mismatch", channel);
        errors++;
      end
      expect_read(CHAN_BASE + 20'(CHAN_STRIDE * channel) + CHAN_CFG, config_word & 32'h7777);
      expect_read(CHAN_BASE + 20'(CHAN_STRIDE * channel) + CHAN_WINDOW, window_word);
    end

    // Byte strobes on channel words, read back from the configuration RAM
    for (int round = 0; round < 60; round++) begin
      int unsigned channel;
      int          word;
      channel = $urandom_range(CFG.channels - 1);
      word = $urandom_range(2);
      write_chan(channel, word, $urandom, 4'($urandom_range(15)));
      channel = $urandom_range(CFG.channels - 1);
      word = $urandom_range(2);
      expect_read(CHAN_BASE + 20'(CHAN_STRIDE * channel + 4 * word), cfg_model[channel][word]);
    end
    if (cfg_expected.size() != 0 || walk_next != CFG.channels) begin
      $error("%0d broadcasts missing, reset walk at %0d", cfg_expected.size(), walk_next);
      errors++;
    end

    // Byte strobes on a template word
    write_ok(TMPL_BASE + 20'(TMPL_STRIDE * 3), 32'hAABB_CCDD);
    write32(TMPL_BASE + 20'(TMPL_STRIDE * 3), 32'h1122_3344, 4'b0101, response);
    expect_read(TMPL_BASE + 20'(TMPL_STRIDE * 3), 32'hAA22_CC44);
    if (templates[3][31:0] !== 32'hAA22_CC44) begin
      $error("template word not driven");
      errors++;
    end

    // Reserved template bits read zero
    for (int word = 0; word < 6; word++) begin
      write_ok(TMPL_BASE + 20'(TMPL_STRIDE * 5 + 4 * word), 32'hFFFF_FFFF);
    end
    for (int word = 0; word < 6; word++) begin
      expect_read(TMPL_BASE + 20'(TMPL_STRIDE * 5 + 4 * word),
                  (word == 5) ? 32'h0000_0FFF : 32'hFFFF_FFFF);
      write_ok(TMPL_BASE + 20'(TMPL_STRIDE * 5 + 4 * word), 32'h0);
    end

    // Random template words with byte strobes, read back and seen at the template outputs
    begin
      logic [TEMPLATE_WORDS_TB*32-1:0] tmpl_model[MAX_TEMPLATES];
      for (int index = 0; index < int'(MAX_TEMPLATES); index++) begin
        tmpl_model[index] = '0;
        for (int word = 0; word < int'(TEMPLATE_WORDS_TB); word++) begin
          logic [31:0] current;
          read32(TMPL_BASE + 20'(TMPL_STRIDE * index + 4 * word), current, response);
          tmpl_model[index][word*32+:32] = current;
        end
      end
      for (int round = 0; round < 80; round++) begin
        int unsigned index;
        int unsigned word;
        logic [31:0] value;
        logic [ 3:0] strobe;
        index  = $urandom_range(MAX_TEMPLATES - 1);
        word   = $urandom_range(TEMPLATE_WORDS_TB - 1);
        value  = $urandom;
        strobe = 4'($urandom_range(15));
        write32(TMPL_BASE + 20'(TMPL_STRIDE * index + 4 * word), value, strobe, response);
        for (int lane = 0; lane < 4; lane++) begin
          if (strobe[lane]) tmpl_model[index][word*32+lane*8+:8] = value[lane*8+:8];
        end
        tmpl_model[index][TEMPLATE_WORDS_TB*32-1:$bits(template_t)] = '0;
        if (tmpl_copy[index] !== tmpl_model[index][$bits(template_t)-1:0]) begin
          $error("template %0d broadcast copy %h at the write response, want %h", index,
                 tmpl_copy[index], tmpl_model[index][$bits(template_t)-1:0]);
          errors++;
        end
        index = $urandom_range(MAX_TEMPLATES - 1);
        word  = $urandom_range(TEMPLATE_WORDS_TB - 1);
        expect_read(TMPL_BASE + 20'(TMPL_STRIDE * index + 4 * word), tmpl_model[index][word*32+:32]);
      end
      for (int index = 0; index < int'(MAX_TEMPLATES); index++) begin
        if (templates[index] !== tmpl_model[index][$bits(template_t)-1:0]) begin
          $error("template %0d output %h, want %h", index, templates[index],
                 tmpl_model[index][$bits(template_t)-1:0]);
          errors++;
        end
        if (tmpl_copy[index] !== tmpl_model[index][$bits(template_t)-1:0]) begin
          $error("template %0d broadcast copy %h, want %h", index, tmpl_copy[index],
                 tmpl_model[index][$bits(template_t)-1:0]);
          errors++;
        end
      end
    end

    // Unmapped addresses answer SLVERR
    expect_read(20'h0_0020, 32'h0, 2'b10);
    expect_read(20'h0_0002, 32'h0, 2'b10);
    write32(20'h0_3000, 32'h1, 4'hF, response);
    if (response !== 2'b10) begin
      $error("unmapped write not refused");
      errors++;
    end

    // Table commands to each unit
    for (int round = 0; round < 12; round++) begin
      host_op_e op;
      logic [23:0] address;
      logic [95:0] data;
      op = (round % 3 == 0) ? HOST_MATCH_READ : (round % 3 == 1) ? HOST_TYPE_READ : HOST_MAP_READ;
      address = 24'($urandom);
      data = {$urandom, $urandom, $urandom};
      run_command(op, address, data, status);
      if (status[2:1] !== address[1:0] || seen_req.op != op || seen_req.data != data) begin
        $error("table command %0d: status %h", round, status);
        errors++;
      end
      expect_read(REG_TABLE_DATA0, ~data[31:0] ^ 32'(round % 3));
    end
    // A match insert answers with its slot in the data words
    run_command(HOST_MATCH_INSERT, 24'h0, 96'h0123_4567_89AB_CDEF_0F1E_2D3C, status);
    expect_read(REG_TABLE_DATA0, ~32'h0F1E_2D3C);
    run_command(host_op_e'(4'd15), 24'h0, 96'h0, status);
    if (status[2:1] !== 2'(HOST_ERROR)) begin
      $error("unknown command not refused");
      errors++;
    end

    // Book read window
    run_command(HOST_BOOK_READ, {10'd0, 1'b1, 3'(5 % CFG.venues), 13'd100}, 96'h0, status);
    begin
      book_read_rsp_t want = '0;
      want.entry.bid.price = 36'd300;
      want.entry.channel = 6'(5 % CFG.venues);
      want.cons.dirty = 1'b1;
      for (int word = 0; word < 14; word++) begin
        expect_read(BOOK_WINDOW_BASE + 20'(4 * word), 32'($bits(book_read_rsp_t
                    )'(want) >> (32 * word)));
      end
    end

    // Statistics after the clear walk
    repeat (3000) @(negedge clk);
    pulse_stats(400);
    repeat (200) @(negedge clk);
    foreach (counts[id]) begin
      logic [31:0] high;
      read32(STAT_BASE + 20'(8 * id), value, response);
      read32(STAT_BASE + 20'(8 * id) + 4, high, response);
      if ({high, value} != counts[id]) begin
        $error("counter %0d: got %0d want %0d", id, {high, value}, counts[id]);
        errors++;
      end
    end
    expect_read(REG_STATUS, 32'h0);

    // Peak rate on every source, read live and then exactly without waiting
    fork
      stream_stats(20000, 1'b0);
      read_live(1'b0);
    join
    check_counters();
    fork
      stream_stats(20000, 1'b1);
      read_live(1'b1);
    join
    check_counters();

    // Remaining global and table registers
    expect_read(REG_IRQ_STATUS, 32'hA);
    write_ok(REG_IRQ_STATUS, 32'hF);
    expect_read(REG_IRQ_STATUS, 32'h0);
    write_ok(REG_IRQ_ENABLE, 32'h5);
    expect_read(REG_IRQ_ENABLE, 32'h5);
    write_ok(REG_IRQ_ENABLE, 32'h0);
    ptp_time = 64'hFEDC_BA98_7654_3210;
    expect_read(REG_TIME_LO, 32'h7654_3210);
    ptp_time = 64'h0;
    expect_read(REG_TIME_HI, 32'hFEDC_BA98);
    write_ok(REG_TABLE_ADDR, 32'h00AB_CDEF);
    write_ok(REG_TABLE_DATA1, 32'h1111_2222);
    write_ok(REG_TABLE_DATA2, 32'h3333_4444);
    expect_read(REG_TABLE_ADDR, 32'h00AB_CDEF);
    expect_read(REG_TABLE_DATA1, 32'h1111_2222);
    expect_read(REG_TABLE_DATA2, 32'h3333_4444);
    expect_read(REG_TABLE_CMD, 32'(HOST_BOOK_READ));
    write32(REG_TABLE_DATA0, 32'hAAAA_0000, 4'b1100, response);
    expect_read(REG_TABLE_DATA0, 32'hAAAA_0000);

    // Refused writes
    write32(REG_ID, 32'h1, 4'hF, response);
    if (response !== 2'b10) begin
      $error("write to a read-only register not refused");
      errors++;
    end
    write32(CHAN_BASE + 20'h0C, 32'h1, 4'hF, response);
    if (response !== 2'b10) begin
      $error("write to a reserved channel word not refused");
      errors++;
    end
    write32(TMPL_BASE + 20'h3C, 32'h1, 4'hF, response);
    if (response !== 2'b10) begin
      $error("write past the template words not refused");
      errors++;
    end

    // Writes while a command runs
    chan_busy_hold = 1'b1;
    write_ok(REG_TABLE_CMD, 32'(HOST_MATCH_INSERT));
    write32(REG_TABLE_DATA0, 32'h1, 4'hF, response);
    if (response !== 2'b10) begin
      $error("data write while busy not refused");
      errors++;
    end
    write32(REG_TABLE_CMD, 32'(HOST_MATCH_INSERT), 4'hF, response);
    if (response !== 2'b10) begin
      $error("command while busy not refused");
      errors++;
    end
    chan_busy_hold = 1'b0;
    do read32(REG_TABLE_STATUS, status, response); while (status[0]);

    // Interrupt
    write_ok(REG_IRQ_STATUS, 32'hF);
    write_ok(REG_IRQ_ENABLE, 32'h4);
    init_done = 1'b1;
    repeat (3) @(negedge clk);
    if (!irq || !accept) begin
      $error("init interrupt or accept missing");
      errors++;
    end
    write_ok(REG_IRQ_STATUS, 32'h4);
    repeat (3) @(negedge clk);
    if (irq) begin
      $error("interrupt not cleared");
      errors++;
    end
    write_ok(REG_CTRL, 32'h0);
    if (accept) begin
      $error("accept not cleared");
      errors++;
    end

    // Unknown operations
    write_ok(REG_IRQ_ENABLE, 32'h2);
    expect_refused(host_op_e'(4'd0), 24'h0, "operation 0");
    for (int code = 11; code < 16; code++) begin
      expect_refused(host_op_e'(code), 24'h0, $sformatf("operation %0d", code));
    end

    // Book reads at the edge of the build and outside it
    begin
      int unsigned reads;
      reads = book_reads;
      write_ok(REG_IRQ_STATUS, 32'hF);
      run_command(HOST_BOOK_READ, {8'd0, 3'(CFG.venues - 1), 13'(CFG.instruments - 1)}, 96'h0,
                  status);
      read32(REG_IRQ_STATUS, value, response);
      if (status[2:1] !== 2'(HOST_OK) || book_reads != reads + 1 || !value[IRQ_TABLE_DONE]) begin
        $error("book read of the last venue and instrument: status %h, irq status %h", status,
               value);
        errors++;
      end
    end
    for (int venue = CFG.venues; venue < 2 ** VENUE_W; venue++) begin
      expect_refused(HOST_BOOK_READ, {8'd0, 3'(venue), 13'd0}, $sformatf("book read venue %0d",
                                                                          venue));
    end
    if (CFG.instruments < 2 ** INST_W) begin
      expect_refused(HOST_BOOK_READ, {8'd0, 3'd0, 13'(CFG.instruments)},
                     $sformatf("book read instrument %0d", CFG.instruments));
      expect_refused(HOST_BOOK_READ, {8'd0, 3'd1, 13'd1500}, "book read instrument 1500");
      expect_refused(HOST_BOOK_READ, {8'd0, 3'd0, 13'h1FFF}, "book read instrument 8191");
    end
    write_ok(REG_IRQ_STATUS, 32'hF);
    write_ok(REG_IRQ_ENABLE, 32'h0);

    // Reset in mid-traffic, then an access in the first cycle after it
    fork
      pulse_stats(50);
      begin
        repeat (20) @(negedge clk);
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
        fork
          expect_read(REG_CTRL, 32'h1, 2'b00, 1'b1);
          check_wake();
        join
      end
    join
    expect_read(CHAN_BASE + CHAN_CFG, 32'h0);
    if (walk_next != CFG.channels || !chan_cfg_done) begin
      $error("reset walk not finished after the first channel read: %0d", walk_next);
      errors++;
    end

    wait (wide_finished);
    wait (peak_finished);
    if (errors == 0) $display("PASS tb_hfh_csr seed %0d", seed);
    else $fatal(1, "FAIL tb_hfh_csr seed %0d errors %0d", seed, errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "FAIL tb_hfh_csr watchdog");
  end

endmodule
