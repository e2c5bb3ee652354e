`timescale 1ps / 1ps

module tb_top;

  import hfh_pkg::*;
  import tb_top_pkg::*;
  import tb_model_pkg::*;

  localparam longint INIT_LIMIT = 80000;

  // Receive clock phases, even picoseconds so that no receive edge meets a core edge
  localparam int RX_PHASE_PS[PORTS] = '{212, 1018, 1730, 2444};

  // CLOCKS AND RESETS

  logic        clk = 1'b0;
  logic        rst_n = 1'b1;
  logic        rx_clk       [PORTS];
  logic        rx_rst_n     [PORTS];
  int          rx_stretch_ps[PORTS];
  logic [63:0] ptp_time;

  initial forever #(CORE_HALF_PS) clk = ~clk;

  // Power-on reset
  // Both resets start high and fall at 1 ps, ahead of the first edge of any clock. The reset
  // synchronizers clear on that falling edge. A reset that is low from time 0 has no edge, and
  // their outputs keep a random start value through the first clock edge.
  initial #1 rst_n = 1'b0;

  for (genvar port = 0; port < PORTS; port++) begin : g_rx_clock
    initial begin
      rx_clk[port]   = 1'b0;
      rx_rst_n[port] = 1'b1;
      #1 rx_rst_n[port] = 1'b0;
      #(RX_PHASE_PS[port] - 1);
      forever begin
        rx_clk[port] = 1'b1;
        #(RX_HALF_PS);
        rx_clk[port] = 1'b0;
        #(RX_HALF_PS + rx_stretch_ps[port]);
        rx_stretch_ps[port] = 0;
      end
    end
  end

  always @(posedge clk) core_cycle <= core_cycle + 1;

  // PTP time: the value sampled at core edge n is ptp_at(n)
  initial ptp_time = ptp_at(0);
  always @(posedge clk) ptp_time <= ptp_at(core_cycle + 1);

  // DEVICE UNDER TEST

  logic [        63:0] rx_tdata       [PORTS];
  logic [         7:0] rx_tkeep       [PORTS];
  logic                rx_tlast       [PORTS];
  logic                rx_tuser       [PORTS];
  logic                rx_tvalid      [PORTS];
  logic                rx_tready      [PORTS];

  logic [        63:0] replay_tdata;
  logic [         7:0] replay_tkeep;
  logic                replay_tlast;
  logic [         5:0] replay_tdest;
  logic                replay_tvalid;
  logic                replay_tready;

  logic [        19:0] s_axil_awaddr;
  logic                s_axil_awvalid;
  logic                s_axil_awready;
  logic [        31:0] s_axil_wdata;
  logic [         3:0] s_axil_wstrb;
  logic                s_axil_wvalid;
  logic                s_axil_wready;
  logic [         1:0] s_axil_bresp;
  logic                s_axil_bvalid;
  logic                s_axil_bready;
  logic [        19:0] s_axil_araddr;
  logic                s_axil_arvalid;
  logic                s_axil_arready;
  logic [        31:0] s_axil_rdata;
  logic [         1:0] s_axil_rresp;
  logic                s_axil_rvalid;
  logic                s_axil_rready;

  logic [RECORD_W-1:0] rec_tdata;
  logic                rec_tvalid;
  logic                rec_tready;
  logic [ EVENT_W-1:0] evt_tdata;
  logic                evt_tvalid;
  logic                evt_tready;
  logic                irq;

  hfh_top #(
      .CFG(HFH_CFG)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .rx_clk        (rx_clk),
      .rx_rst_n      (rx_rst_n),
      .rx_tdata      (rx_tdata),
      .rx_tkeep      (rx_tkeep),
      .rx_tlast      (rx_tlast),
      .rx_tuser      (rx_tuser),
      .rx_tvalid     (rx_tvalid),
      .rx_tready     (rx_tready),
      .ptp_time      (ptp_time),
      .replay_tdata  (replay_tdata),
      .replay_tkeep  (replay_tkeep),
      .replay_tlast  (replay_tlast),
      .replay_tdest  (replay_tdest),
      .replay_tvalid (replay_tvalid),
      .replay_tready (replay_tready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
`ifdef HFH_TOP_SHORT_NAMES
      .rec_tdata     (rec_tdata),
      .rec_tvalid    (rec_tvalid),
      .rec_tready    (rec_tready),
      .evt_tdata     (evt_tdata),
      .evt_tvalid    (evt_tvalid),
      .evt_tready    (evt_tready),
`else
      .m_rec_tdata   (rec_tdata),
      .m_rec_tvalid  (rec_tvalid),
      .m_rec_tready  (rec_tready),
      .m_evt_tdata   (evt_tdata),
      .m_evt_tvalid  (evt_tvalid),
      .m_evt_tready  (evt_tready),
`endif
      .irq           (irq)
  );

  // BUS-FUNCTIONAL MODELS

  for (genvar port = 0; port < PORTS; port++) begin : g_mac
    tb_mac #(
        .PORT(port)
    ) mac (
        .rx_clk  (rx_clk[port]),
        .rx_rst_n(rx_rst_n[port]),
        .tdata   (rx_tdata[port]),
        .tkeep   (rx_tkeep[port]),
        .tlast   (rx_tlast[port]),
        .tuser   (rx_tuser[port]),
        .tvalid  (rx_tvalid[port]),
        .tready  (rx_tready[port])
    );
  end

  tb_axil_master axil (
      .clk    (clk),
      .rst_n  (rst_n),
      .awaddr (s_axil_awaddr),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .bresp  (s_axil_bresp),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .araddr (s_axil_araddr),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready)
  );

  tb_replay_source replay (
      .clk   (clk),
      .rst_n (rst_n),
      .tdata (replay_tdata),
      .tkeep (replay_tkeep),
      .tlast (replay_tlast),
      .tdest (replay_tdest),
      .tvalid(replay_tvalid),
      .tready(replay_tready)
  );

  tb_sink #(
      .WIDTH(RECORD_W),
      .NAME ("record sink")
  ) record_sink (
      .clk   (clk),
      .rst_n (rst_n),
      .tdata (rec_tdata),
      .tvalid(rec_tvalid),
      .tready(rec_tready)
  );

  tb_sink #(
      .WIDTH(EVENT_W),
      .NAME ("event sink")
  ) event_sink (
      .clk   (clk),
      .rst_n (rst_n),
      .tdata (evt_tdata),
      .tvalid(evt_tvalid),
      .tready(evt_tready)
  );

  tb_reference_model model = new();

  // WATCHDOG

  longint watchdog_limit = 2_000_000;

  always @(posedge clk) begin
    if (core_cycle > watchdog_limit) begin
      $display("FAIL %s: watchdog expired at cycle %0d", test_name, core_cycle);
      $fatal(1, "watchdog");
    end
  end

  // TEST STATE

  string  test_name;
  int     seed;
  string  case_directory;
  string  load_directory;
  int     test_errors;
  longint era_start;
  string  figure;

  function automatic void error(string text);
    test_errors++;
    if (test_errors <= 40) $display("TEST ERROR: %s", text);
  endfunction

  function automatic void note(string text);
    $display("[%0d] %s", core_cycle, text);
  endfunction

  task automatic wait_cycles(longint cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // REGISTERS

  task automatic reg_write(logic [19:0] address, logic [31:0] data);
    logic [1:0] response;
    axil.write32(address, data, response);
    if (response != 2'b00) error($sformatf("write to %05h answered %0d", address, response));
  endtask

  task automatic reg_read(logic [19:0] address, output logic [31:0] data);
    logic [1:0] response;
    axil.read32(address, data, response);
    if (response != 2'b00) error($sformatf("read of %05h answered %0d", address, response));
  endtask

  task automatic read_counter(int id, output longint unsigned value);
    logic [31:0] low, high;
    reg_read(STAT_BASE + 20'(8 * id), low);
    reg_read(STAT_BASE + 20'(8 * id + 4), high);
    value = {high, low};
  endtask

  task automatic port_counter(int port, int index, output longint unsigned value);
    read_counter(PORT_STAT_BASE + 16 * port + index, value);
  endtask

  task automatic channel_counter(int channel, int index, output longint unsigned value);
    read_counter(CHAN_STAT_BASE + 16 * channel + index, value);
  endtask

  function automatic logic [19:0] channel_register(int channel, int offset);
    return CHAN_BASE + 20'(CHAN_STRIDE * channel + offset);
  endfunction

  // Indirect table command: address and data, then the operation, then BUSY polled until clear.
  // Every command waits for its own completion, so BUSY is clear when the next one starts.
  task automatic table_command(host_op_e op, logic [23:0] address, logic [31:0] data0,
                               logic [31:0] data1, logic [31:0] data2, output host_status_e result);
    logic [31:0] status;
    int polls = 0;
    reg_write(REG_TABLE_ADDR, 32'(address));
    reg_write(REG_TABLE_DATA0, data0);
    reg_write(REG_TABLE_DATA1, data1);
    reg_write(REG_TABLE_DATA2, data2);
    reg_write(REG_TABLE_CMD, 32'(op));
    do begin
      reg_read(REG_TABLE_STATUS, status);
      polls++;
    end while (status[0] && polls < 100000);
    if (status[0]) error($sformatf("table command %s never finished", op.name()));
    result = host_status_e'(status[2:1]);
  endtask

  longint init_low_cycle;  // last cycle a status read still showed INIT_DONE low

  task automatic wait_init_done(longint limit = INIT_LIMIT);
    logic [31:0] status;
    longint start = core_cycle;
    do begin
      reg_read(REG_STATUS, status);
      if (!status[0]) init_low_cycle = core_cycle;
    end while (!status[0] && core_cycle - start < limit);
    if (!status[0]) begin
      $display("FAIL %s: INIT_DONE not seen within %0d cycles", test_name, limit);
      $fatal(1, "init");
    end
    note($sformatf("initialization took %0d cycles", core_cycle - start));
  endtask

  // MATCH TABLE PREDICTION
  // Each key has one candidate row in each half of the table and goes to the one with more free
  // slots, else to the stash. Keys never move, so every slot index is known in advance.

  localparam logic [47:0] MATCH_MASK[2][6] = '{
      '{
          48'hb4f05bf05b25,
          48'heef589167314,
          48'he124dce825d7,
          48'h9c1e6f1eb3a5,
          48'h25eaefb5f6b8,
          48'hc17367ccb7cc
      },
      '{
          48'hb5c641026483,
          48'h783b0c7def51,
          48'h5350dd8a2a7b,
          48'h4ee789b77a30,
          48'h1b73d526005b,
          48'hd7ec3544fb14
      }
  };
  localparam int MATCH_ROWS = int'(HFH_CFG.match_entries);
  localparam int MATCH_STASH = 8;

  int match_used  [int];
  int match_stash;

  function automatic int match_row(logic [47:0] key, int table_half);
    int row = 0;
    for (int bit_index = 0; bit_index < $clog2(MATCH_ROWS / 2); bit_index++)
    row |= int'(^(key & MATCH_MASK[table_half][bit_index])) << bit_index;
    return table_half * MATCH_ROWS / 2 + row;
  endfunction

  // Slot index the insert will answer, or -1 for FULL
  function automatic int predict_match_slot(logic [31:0] address, int udp_port);
    logic [47:0] key = {address, 16'(udp_port)};
    int rows[2];
    int free[2];
    int row;
    foreach (rows[half]) begin
      rows[half] = match_row(key, half);
      free[half] = 2 - (match_used.exists(rows[half]) ? match_used[rows[half]] : 0);
    end
    if (free[0] == 0 && free[1] == 0) begin
      if (match_stash == MATCH_STASH) return -1;
      match_stash++;
      return 2 * MATCH_ROWS + match_stash - 1;
    end
    row = free[0] >= free[1] ? rows[0] : rows[1];
    match_used[row] = 2 - (row == rows[0] ? free[0] : free[1]) + 1;
    return 2 * row + match_used[row] - 1;
  endfunction

  // CASE PROGRAMMING

  function automatic template_t template_of(layout_t layout);
    template_t value = '0;
    value.little_endian = layout.little;
    value.header_bytes = 8'(layout.header);
    value.seq = '{offset: 8'(layout.seq_offset), bytes: 4'(layout.seq_bytes)};
    value.count = '{offset: 8'(layout.count_offset), bytes: 4'(layout.count_bytes)};
    value.session = '{offset: 8'(layout.session_offset), bytes: 4'(layout.session_bytes)};
    value.msg_len = '{offset: 8'(layout.length_offset), bytes: 4'(layout.length_bytes)};
    value.msg_len_adjust = 8'(layout.length_adjust);
    value.msg_type = '{offset: 8'(layout.type_offset), bytes: 4'd1};
    value.key = '{offset: 8'(layout.key_offset), bytes: 4'(layout.key_bytes)};
    value.side = '{offset: 8'(layout.side_offset), bytes: 4'd1};
    value.side_bid_code = 8'(layout.bid_code);
    value.bid_price = '{offset: 8'(layout.bid_price_offset), bytes: 4'(layout.bid_price_bytes)};
    value.bid_size = '{offset: 8'(layout.bid_size_offset), bytes: 4'(layout.bid_size_bytes)};
    value.ask_price = '{offset: 8'(layout.ask_price_offset), bytes: 4'(layout.ask_price_bytes)};
    value.ask_size = '{offset: 8'(layout.ask_size_offset), bytes: 4'(layout.ask_size_bytes)};
    value.halt = '{offset: 8'(layout.halt_offset), bytes: 4'(layout.halt_bytes)};
    value.price_scale = 3'(layout.scale);
    return value;
  endfunction

  function automatic logic [31:0] channel_config_word(channel_info_t info);
    logic [31:0] word = '0;
    word[0] = info.enable;
    word[2:1] = 2'(info.mode);
    word[6:4] = 3'(info.template_id);
    word[10:8] = 3'(info.venue);
    word[12] = info.ticker;
    word[13] = info.replay;
    word[14] = info.every;
    return word;
  endfunction

  // Loads templates, type table, match keys, maps and channels; channels are enabled last
  task automatic control_program(bit enable);
    host_status_e result;
    int wrong_slots = 0;
    string wrong_slot_text;
    match_used.delete();
    match_stash = 0;
    foreach (model.layouts[t]) begin
      logic [191:0] words;
      if (!model.layouts[t].used) continue;
      words = 192'(template_of(model.layouts[t]));
      for (int w = 0; w < 6; w++)
      reg_write(TMPL_BASE + 20'(TMPL_STRIDE * t + 4 * w), words[32*w+:32]);
    end
    foreach (model.type_template[i]) begin
      int template_id = model.type_template[i];
      int code = model.type_code[i];
      table_command(HOST_TYPE_WRITE, 24'({template_id[2:0], code[7:0]}),
                    32'(model.type_action[template_id][code]), 0, 0, result);
      if (result != HOST_OK)
        error($sformatf("type write %0d/%0d answered %s", template_id, code, result.name()));
    end
    for (int channel = 0; channel < MAX_CASE_CHANNELS; channel++) begin
      if (!model.channels[channel].used) continue;
      for (int line = 0; line < 2; line++) begin
        logic [31:0] address = model.channels[channel].address[line];
        int udp_port = model.channels[channel].udp_port[line];
        int slot = predict_match_slot(address, udp_port);
        logic [31:0] reply;
        table_command(HOST_MATCH_INSERT, 0, {address[15:0], 16'(udp_port)}, {
                      9'd0, line[0], 6'(channel), address[31:16]}, 0, result);
        reg_read(REG_TABLE_DATA0, reply);
        if (slot < 0 ? result != HOST_FULL : result != HOST_OK || int'(reply[8:0]) != slot) begin
          if (wrong_slots == 0) begin
            wrong_slot_text = $sformatf(
                "channel %0d line %0d answered %s in slot %0d, not %0d",
                channel,
                line,
                result.name(),
                reply[8:0],
                slot
            );
          end
          wrong_slots++;
        end
      end
    end
    if (wrong_slots > 0)
      error($sformatf(
            "%0d match inserts differ from the hash, first %s", wrong_slots, wrong_slot_text));
    foreach (model.map_venue[i]) begin
      table_command(HOST_MAP_WRITE, 24'({model.map_venue[i][2:0], model.map_locate[i][12:0]}),
                    32'h0000_2000 | 32'(model.map_instrument[longint'(model.map_venue[i]) << 32 |
                                                              longint'(model.map_locate[i])]),
                    0, 0, result);
      if (result != HOST_OK) error($sformatf("map write answered %s", result.name()));
    end
    // One ticker table serves every venue
    foreach (model.ticker_key[i]) begin
      bit repeated = 0;
      for (int earlier = 0; earlier < i; earlier++)
      if (model.ticker_key[earlier] == model.ticker_key[i]) repeated = 1;
      if (repeated) continue;
      table_command(HOST_TICKER_INSERT, 0, model.ticker_key[i][31:0], model.ticker_key[i][63:32],
                    32'(model.ticker_target[i]), result);
      if (result != HOST_OK) error($sformatf("ticker insert answered %s", result.name()));
    end
    for (int channel = 0; channel < MAX_CASE_CHANNELS; channel++) begin
      channel_info_t info = model.channels[channel];
      if (!info.used) continue;
      reg_write(channel_register(channel, CHAN_WINDOW), {16'(info.cap), 16'(info.window)});
      reg_write(channel_register(channel, CHAN_RECOVERY), 32'(info.timeout));
    end
    if (enable) enable_channels();
  endtask

  task automatic enable_channels();
    for (int channel = 0; channel < MAX_CASE_CHANNELS; channel++) begin
      if (!model.channels[channel].used) continue;
      reg_write(channel_register(channel, CHAN_CFG), channel_config_word(model.channels[channel]));
    end
  endtask

  // RESETS

  task automatic core_reset(int cycles = 20);
    rst_n = 1'b0;
    wait_cycles(cycles);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic rx_reset(int port, bit asserted);
    rx_rst_n[port] = !asserted;
  endtask

  // Brings the block up from reset with the case loaded and programmed
  task automatic control_bring_up(string directory, string name);
    if (model.load_case(directory, name) != 0) begin
      $display("FAIL %s: case %s/%s not loaded", test_name, directory, name);
      $fatal(1, "case");
    end
    for (int port = 0; port < PORTS; port++) rx_reset(port, 1);
    rst_n = 1'b0;
    wait_cycles(10);
    for (int port = 0; port < PORTS; port++) rx_reset(port, 0);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(4);
    wait_init_done();
    control_program(1);
    era_start = core_cycle;
    note($sformatf("case %s programmed", name));
  endtask

  // TRAFFIC

  task automatic start_macs(bit timed = 1, int gap_percent = 0);
    longint origin = $time + 20000;
    for (int port = 0; port < PORTS; port++) begin
      case (port)
        0: g_mac[0].mac.start(origin, timed, gap_percent);
        1: g_mac[1].mac.start(origin, timed, gap_percent);
        2: g_mac[2].mac.start(origin, timed, gap_percent);
        3: g_mac[3].mac.start(origin, timed, gap_percent);
        default: ;
      endcase
    end
  endtask

  function automatic bit macs_done();
    return g_mac[0].mac.done() && g_mac[1].mac.done() && g_mac[2].mac.done() && g_mac[3].mac.done();
  endfunction

  function automatic longint mac_stalls();
    return g_mac[0].mac.stall_cycles + g_mac[1].mac.stall_cycles + g_mac[2].mac.stall_cycles +
        g_mac[3].mac.stall_cycles;
  endfunction

  task automatic count_mac_stalls(bit enable);
    g_mac[0].mac.count_stalls = enable;
    g_mac[1].mac.count_stalls = enable;
    g_mac[2].mac.count_stalls = enable;
    g_mac[3].mac.count_stalls = enable;
  endtask

  task automatic stop_macs();
    g_mac[0].mac.stop();
    g_mac[1].mac.stop();
    g_mac[2].mac.stop();
    g_mac[3].mac.stop();
  endtask

  // Waits for every frame to leave its MAC, then for the outputs to stay quiet
  task automatic wait_traffic_done(longint limit, int quiet_cycles = 3000);
    longint start = core_cycle;
    while (!macs_done() && core_cycle - start < limit) wait_cycles(100);
    if (!macs_done()) error("traffic did not finish in time");
    while (!replay.idle() && core_cycle - start < limit) wait_cycles(100);
    wait_quiet(quiet_cycles, limit);
  endtask

  task automatic wait_quiet(int quiet_cycles, longint limit = 400000);
    longint start = core_cycle;
    longint last_output;
    do begin
      wait_cycles(200);
      last_output = record_sink.last_accept() > event_sink.last_accept() ?
          record_sink.last_accept() : event_sink.last_accept();
    end while (core_cycle - last_output < quiet_cycles && core_cycle - start < limit);
  endtask

  // Waits until no channel has a sweep pass running
  task automatic control_passes(longint limit);
    longint start = core_cycle;
    bit sweeping;
    do begin
      logic [31:0] state;
      sweeping = 0;
      wait_cycles(500);
      for (int channel = 0; channel < MAX_CASE_CHANNELS; channel++) begin
        if (!model.channels[channel].used) continue;
        reg_read(channel_register(channel, CHAN_STATE), state);
        if (state[2] || state[1]) sweeping = 1;
      end
    end while (sweeping && core_cycle - start < limit);
    if (sweeping) error("sweep passes still running at the end of the test");
  endtask

  // Frame of a port carrying a mark
  function automatic int marked_frame(int port, string label, int value);
    foreach (port_frames[port][index]) begin
      int found;
      if (port_frames[port][index].has_mark(label, found) && found == value) return index;
    end
    return -1;
  endfunction

  // CHECKS AT THE END OF A TEST

  function automatic void copy_replays();
    model.replays.delete();
    foreach (replay.packets[i]) begin
      if (replay.packets[i].last_cycle < 0) continue;
      model.replays.push_back(
          '{channel: replay.packets[i].channel, first_cycle: replay.packets[i].first_cycle,
          last_cycle: replay.packets[i].last_cycle, payload: replay.packets[i].payload});
    end
  endfunction

  // Model check of one era, then the counters that the ledger predicts
  task automatic control_check(longint from_cycle, longint to_cycle, bit final_views, bit counters,
                               bit completeness, bit views);
    copy_replays();
    model.clear_results();
    model.check_era(record_sink.beats, event_sink.beats, from_cycle, to_cycle, views, completeness);
    if (final_views) void'(model.check_final_views());
    model.summary(test_name);
    if (counters) check_channel_counters();
    test_errors += model.errors;
    if (record_sink.protocol_errors + event_sink.protocol_errors > 0)
      error("stream protocol errors on the record or event stream");
    if (axil.errors > 0) error($sformatf("%0d AXI4-Lite errors", axil.errors));
  endtask

  task automatic check_channel_counters();
    int wrong_applied = 0;
    int wrong_gaps = 0;
    string first_applied;
    string first_gaps;
    wait_cycles(2100);
    for (int channel = 0; channel < MAX_CASE_CHANNELS; channel++) begin
      longint unsigned applied, gaps;
      longint lowest, highest;
      if (!model.channels[channel].used) continue;
      channel_counter(channel, STAT_CHAN_MESSAGES, applied);
      channel_counter(channel, STAT_CHAN_GAPS, gaps);
      model.expected_applied(channel, lowest, highest);
      if ((longint'(applied) < lowest || longint'(applied) > highest) && wrong_applied++ == 0)
        first_applied = lowest == highest ?
            $sformatf("channel %0d counts %0d, the ledger %0d", channel, applied, lowest) :
            $sformatf("channel %0d counts %0d, the ledger %0d to %0d", channel, applied, lowest,
                      highest);
      if (gaps != model.declared_count(channel) && wrong_gaps++ == 0)
        first_gaps = $sformatf(
            "channel %0d counts %0d, events %0d", channel, gaps, model.declared_count(channel)
        );
    end
    if (wrong_applied > 0)
      error($sformatf(
            "STAT_CHAN_MESSAGES wrong on %0d channels, first %s", wrong_applied, first_applied));
    if (wrong_gaps > 0)
      error($sformatf("STAT_CHAN_GAPS wrong on %0d channels, first %s", wrong_gaps, first_gaps));
  endtask

  task automatic expect_events(int kind, int expected, string what);
    int seen = model.event_count(kind);
    if (seen != expected) error($sformatf("%0d %s events, expected %0d", seen, what, expected));
  endtask

  task automatic finish();
    if (test_errors == 0) begin
      $display("PASS %s seed %0d%s", test_name, seed, figure.len() > 0 ? {": ", figure} : "");
      $finish;
    end else begin
      $display("FAIL %s seed %0d: %0d errors%s", test_name, seed, test_errors,
               figure.len() > 0 ? {": ", figure} : "");
      $fatal(1, "test failed");
    end
  endtask

  // CONTROL PROCESS
  // Long host sequences run in one process that the tests call into. Verilator copies a task into
  // every caller, and with the copies the generated C++ grew too large to build.

  typedef enum int {
    CONTROL_BRING_UP,
    CONTROL_PROGRAM,
    CONTROL_CHECK,
    CONTROL_PASSES
  } control_e;

  control_e control_request;
  string    control_text      [2];
  longint   control_value     [6];
  int       control_posted;
  int       control_completed;

  task automatic control(control_e request);
    control_request = request;
    control_posted++;
    while (control_completed < control_posted) @(posedge clk);
  endtask

  initial begin
    forever begin
      while (control_completed == control_posted) @(posedge clk);
      case (control_request)
        CONTROL_BRING_UP: control_bring_up(control_text[0], control_text[1]);
        CONTROL_PROGRAM: control_program(control_value[0] != 0);
        CONTROL_CHECK:
        control_check(control_value[0], control_value[1], control_value[2] != 0,
                      control_value[3] != 0, control_value[4] != 0, control_value[5] != 0);
        default: control_passes(control_value[0]);
      endcase
      control_completed++;
    end
  end

  task automatic bring_up(string directory, string name);
    control_text[0] = directory;
    control_text[1] = name;
    control(CONTROL_BRING_UP);
  endtask

  task automatic program_case(bit enable = 1);
    control_value[0] = enable;
    control(CONTROL_PROGRAM);
  endtask

  task automatic check_model(longint from_cycle, longint to_cycle, bit final_views = 1,
                             bit counters = 1, bit completeness = 1, bit views = 1);
    control_value = '{from_cycle, to_cycle, final_views, counters, completeness, views};
    control(CONTROL_CHECK);
  endtask

  task automatic wait_passes_done(longint limit = 200000);
    control_value[0] = limit;
    control(CONTROL_PASSES);
  endtask

  `include "tb_top_trace.svh"
  `include "tb_top_tests.svh"
  `include "tb_top_tests_modes.svh"
  `include "tb_top_tests_recovery.svh"
  `include "tb_top_tests_ce.svh"
  `include "tb_top_tests_load.svh"
  `include "tb_top_tests_book.svh"
  `include "tb_top_tests_review.svh"
  `include "tb_top_tests_rules.svh"

  // TEST SELECTION
  // Every group of tests runs from an initial block of its own. Verilator then emits each group
  // as a separate function, which the C++ compiler takes in parallel and far faster than one.

  int test_group = -1;

  initial begin
    longint limit;
    if (!$value$plusargs("test=%s", test_name)) test_name = "top_one_port";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cases=%s", case_directory)) case_directory = "dv/tests/cases";
    if (!$value$plusargs("load_cases=%s", load_directory)) load_directory = "build/top/cases";
    if ($value$plusargs("max_cycles=%d", limit)) watchdog_limit = limit;
    model.debug = $test$plusargs("model_debug");
    model.first_start_cut_through = !$test$plusargs("first_start_provisional");
    if (modes_test_exists(test_name)) test_group = 1;
    else if (recovery_test_exists(test_name)) test_group = 2;
    else if (recovery_late_test_exists(test_name)) test_group = 3;
    else if (late_test_exists(test_name)) test_group = 4;
    else if (modes_late_test_exists(test_name)) test_group = 5;
    else if (ce_test_exists(test_name)) test_group = 6;
    else if (load_test_exists(test_name)) test_group = 7;
    else if (book_test_exists(test_name)) test_group = 8;
    else if (review_test_exists(test_name)) test_group = 9;
    else if (rules_test_exists(test_name)) test_group = 10;
    else test_group = 0;
  end

  initial begin
    wait (test_group == 0);
    void'($urandom(seed));
    run_test(test_name);
    finish();
  end

  initial begin
    wait (test_group == 1);
    void'($urandom(seed));
    run_modes_test(test_name);
    finish();
  end

  initial begin
    wait (test_group == 2);
    void'($urandom(seed));
    run_recovery_test(test_name);
    finish();
  end

  initial begin
    wait (test_group == 3);
    void'($urandom(seed));
    run_recovery_late_test(test_name);
    finish();
  end

  initial begin
    wait (test_group == 4);
    void'($urandom(seed));
    run_late_test(test_name);
    finish();
  end

  initial begin
    wait (test_group == 5);
    void'($urandom(seed));
    run_modes_late_test(test_name);
    finish();
  end

  initial begin
    wait (test_group == 6);
    void'($urandom(seed));
    run_ce_test(test_name);
    finish();
  end

  initial begin
    wait (test_group == 7);
    void'($urandom(seed));
    run_load_test(test_name);
    finish();
  end

  initial begin
    wait (test_group == 8);
    void'($urandom(seed));
    run_book_test(test_name);
    finish();
  end

  initial begin
    wait (test_group == 9);
    void'($urandom(seed));
    run_review_test(test_name);
    finish();
  end

  initial begin
    wait (test_group == 10);
    void'($urandom(seed));
    run_rules_test(test_name);
    finish();
  end

endmodule
