`timescale 1ps / 1ps

`ifndef GATE_DUT
`define GATE_DUT hfh_top
`endif

module gate_tb;

  localparam integer CORE_HALF = 833;
  localparam integer RX_HALF = 1280;
  localparam integer SAMPLE_LEAD = 50;  // inputs are driven at the falling edge, outputs sampled this early
  localparam integer RESET_CYCLES = 20;
  localparam integer PORTS = 4;
  localparam integer QUIET_CYCLES = 200;
  localparam integer OUTPUT_LIMIT = 2000;
`ifdef HFH_REDUCED
  localparam integer INIT_LIMIT = 5000;
  localparam [7:0] VENUE_MASK = 8'h0f;
  localparam integer MATCH_HASH_BITS = 4;
`else
  localparam integer INIT_LIMIT = 70000;
  localparam [7:0] VENUE_MASK = 8'hff;
  localparam integer MATCH_HASH_BITS = 6;
`endif
  localparam integer TIMEOUT_CYCLES = INIT_LIMIT + 20000;

  // REGISTERS
  localparam [19:0] REG_ID = 20'h00000;
  localparam [19:0] REG_STATUS = 20'h0000c;
  localparam [19:0] REG_TABLE_ADDR = 20'h00040;
  localparam [19:0] REG_TABLE_DATA0 = 20'h00044;
  localparam [19:0] REG_TABLE_DATA1 = 20'h00048;
  localparam [19:0] REG_TABLE_DATA2 = 20'h0004c;
  localparam [19:0] REG_TABLE_CMD = 20'h00050;
  localparam [19:0] REG_TABLE_STATUS = 20'h00054;
  localparam [19:0] CHAN_BASE = 20'h01000;
  localparam [19:0] TMPL_BASE = 20'h02000;
  localparam [19:0] CHAN_CFG = 20'h00;
  localparam [19:0] CHAN_NEXT_LO = 20'h10;
  localparam [19:0] CHAN_NEXT_HI = 20'h14;
  localparam [31:0] ID_VALUE = 32'h48464831;

  localparam [3:0] HOST_MATCH_INSERT = 4'd1;
  localparam [3:0] HOST_TYPE_WRITE = 4'd4;
  localparam [3:0] HOST_MAP_WRITE = 4'd6;
  localparam [1:0] HOST_OK = 2'd0;
  localparam [1:0] RESP_OKAY = 2'd0;

  localparam [2:0] ACT_QUOTE2 = 3'd1;
  localparam [1:0] REASON_UPDATE = 2'd0;
  localparam [3:0] EVENT_SESSION = 4'd6;
  localparam [1:0] OUTCOME_REUSE = 2'd2;  // hfh_pkg::outcome_e

  // FEED UNDER TEST
  localparam integer RX_PORT = 1;
  localparam integer RX_SLICE = PORTS - 1 - RX_PORT;
  localparam integer CHANNEL = 5;
  localparam integer TEMPLATE = 3;
  localparam integer VENUE = 2;
  localparam [12:0] LOCATE = 13'd300;
  localparam [12:0] INSTRUMENT = 13'd777;
  localparam [7:0] MSG_TYPE = 8'h51;
  localparam [31:0] DEST_ADDRESS = 32'hef010203;
  localparam [15:0] DEST_PORT = 16'd30001;
  localparam [63:0] SEQUENCE = 64'h0000_0002_0000_0100;
  localparam [31:0] SESSION = 32'hc0de_0001;
  localparam [31:0] BID_WIRE = 32'h1234_5678;
  localparam [31:0] ASK_WIRE = 32'h1234_5700;
  localparam [31:0] BID_SIZE = 32'd100000;
  localparam [23:0] ASK_SIZE = 24'd800000;
  localparam integer PRICE_SCALE = 2;
  localparam integer HEADER_BYTES = 16;
  localparam integer MESSAGE_BYTES = 32;
  localparam [63:0] PTP_BASE = 64'h0000_0123_4567_0000;
  localparam [63:0] PTP_STEP = 64'd2;

  reg clk = 1'b0;
  reg rst_n = 1'b1;
  reg [PORTS-1:0] rx_clk = {PORTS{1'b0}};
  reg [PORTS-1:0] rx_rst_n = {PORTS{1'b1}};

  // Receive ports, flattened as synthesis does with port p in slice PORTS - 1 - p
  reg [64*PORTS-1:0] rx_tdata = {64 * PORTS{1'b0}};
  reg [8*PORTS-1:0] rx_tkeep = {8 * PORTS{1'b0}};
  reg [PORTS-1:0] rx_tlast = {PORTS{1'b0}};
  reg [PORTS-1:0] rx_tuser = {PORTS{1'b0}};
  reg [PORTS-1:0] rx_tvalid = {PORTS{1'b0}};
  wire [PORTS-1:0] rx_tready;

  reg [63:0] ptp_time = PTP_BASE;

  reg [63:0] replay_tdata = 64'd0;
  reg [7:0] replay_tkeep = 8'd0;
  reg replay_tlast = 1'b0;
  reg [5:0] replay_tdest = 6'd0;
  reg replay_tvalid = 1'b0;
  wire replay_tready;

  reg [19:0] s_axil_awaddr = 20'd0;
  reg s_axil_awvalid = 1'b0;
  wire s_axil_awready;
  reg [31:0] s_axil_wdata = 32'd0;
  reg [3:0] s_axil_wstrb = 4'd0;
  reg s_axil_wvalid = 1'b0;
  wire s_axil_wready;
  wire [1:0] s_axil_bresp;
  wire s_axil_bvalid;
  reg s_axil_bready = 1'b1;
  reg [19:0] s_axil_araddr = 20'd0;
  reg s_axil_arvalid = 1'b0;
  wire s_axil_arready;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire s_axil_rvalid;
  reg s_axil_rready = 1'b1;

  wire [319:0] m_rec_tdata;
  wire m_rec_tvalid;
  reg m_rec_tready = 1'b1;
  wire [319:0] m_evt_tdata;
  wire m_evt_tvalid;
  reg m_evt_tready = 1'b1;
  wire irq;

  `GATE_DUT dut (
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
      .m_rec_tdata   (m_rec_tdata),
      .m_rec_tvalid  (m_rec_tvalid),
      .m_rec_tready  (m_rec_tready),
      .m_evt_tdata   (m_evt_tdata),
      .m_evt_tvalid  (m_evt_tvalid),
      .m_evt_tready  (m_evt_tready),
      .irq           (irq)
  );

  // CLOCKS
  always #CORE_HALF clk = !clk;

  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_rx_clock
      initial begin
        #(RX_HALF / 2 + 97 * port);
        forever #RX_HALF rx_clk[port] = !rx_clk[port];
      end
    end
  endgenerate

  reg [63:0] core_cycle = 64'd0;

  always @(posedge clk) begin
    core_cycle <= core_cycle + 64'd1;
    ptp_time   <= PTP_BASE + PTP_STEP * (core_cycle + 64'd1);
  end

  function [63:0] ptp_at(input [63:0] cycle);
    ptp_at = PTP_BASE + PTP_STEP * cycle;
  endfunction

  // A zero-delay netlist changes its outputs in the same time step as the clock edge, so every
  // output is read shortly before the rising edge instead of at it.
  event sample_tick;
  always @(negedge clk) begin
    #(CORE_HALF - SAMPLE_LEAD);
    ->sample_tick;
  end

  // FAILURES
  integer errors = 0;
  reg [8*40-1:0] step = "reset";

  task fail(input [8*120-1:0] text);
    begin
      errors = errors + 1;
      if (errors <= 20) $display("FAIL gate_tb at cycle %0d (%0s): %0s", core_cycle, step, text);
    end
  endtask

  always @(posedge clk) begin
    if (core_cycle == TIMEOUT_CYCLES) begin
      $display("FAIL gate_tb: timeout at cycle %0d during %0s", core_cycle, step);
      $finish;
    end
  end

  // CONTROL OUTPUTS
  reg checking = 1'b0;
  integer unknown_samples = 0;

  task check_known(input [8*16-1:0] name, input value);
    begin
      if (value !== 1'b0 && value !== 1'b1) begin
        unknown_samples = unknown_samples + 1;
        if (unknown_samples <= 20) $display("cycle %0d: %0s is %b", core_cycle, name, value);
      end
    end
  endtask

  always @(sample_tick) begin
    if (checking) begin
      check_known("rx_tready[0]", rx_tready[0]);
      check_known("rx_tready[1]", rx_tready[1]);
      check_known("rx_tready[2]", rx_tready[2]);
      check_known("rx_tready[3]", rx_tready[3]);
      check_known("replay_tready", replay_tready);
      check_known("s_axil_awready", s_axil_awready);
      check_known("s_axil_wready", s_axil_wready);
      check_known("s_axil_bvalid", s_axil_bvalid);
      check_known("s_axil_arready", s_axil_arready);
      check_known("s_axil_rvalid", s_axil_rvalid);
      check_known("m_rec_tvalid", m_rec_tvalid);
      check_known("m_evt_tvalid", m_evt_tvalid);
      check_known("irq", irq);
      if (irq === 1'b1) fail("irq is high with no interrupt enabled");
    end
  end

  // OUTPUT STREAMS
  // Both sinks are always ready, so every sample with valid high is one transfer.
  integer records = 0;
  integer events = 0;
  reg [319:0] record_seen;
  reg [319:0] second_record_seen;
  reg [319:0] event_seen;
  reg [63:0] record_cycle;
  reg [63:0] event_cycle;

  always @(sample_tick) begin
    if (checking && m_rec_tvalid === 1'b1) begin
      if (records == 0) begin
        record_seen  = m_rec_tdata;
        record_cycle = core_cycle;
      end
      if (records == 1) second_record_seen = m_rec_tdata;
      records = records + 1;
    end
    if (checking && m_evt_tvalid === 1'b1) begin
      if (events == 0) begin
        event_seen  = m_evt_tdata;
        event_cycle = core_cycle;
      end
      events = events + 1;
    end
  end

  // AXI4-LITE MASTER
  task axil_write(input [19:0] address, input [31:0] data);
    reg address_pending;
    reg data_pending;
    reg address_taken;
    reg data_taken;
    begin
      @(negedge clk);
      s_axil_awaddr   = address;
      s_axil_awvalid  = 1'b1;
      s_axil_wdata    = data;
      s_axil_wstrb    = 4'hf;
      s_axil_wvalid   = 1'b1;
      address_pending = 1'b1;
      data_pending    = 1'b1;
      while (address_pending || data_pending) begin
        @(sample_tick);
        address_taken = address_pending && s_axil_awready === 1'b1;
        data_taken    = data_pending && s_axil_wready === 1'b1;
        @(negedge clk);
        if (address_taken) begin
          address_pending = 1'b0;
          s_axil_awvalid  = 1'b0;
        end
        if (data_taken) begin
          data_pending  = 1'b0;
          s_axil_wvalid = 1'b0;
        end
      end
      @(sample_tick);
      while (s_axil_bvalid !== 1'b1) @(sample_tick);
      if (s_axil_bresp !== RESP_OKAY) begin
        $display("write of 0x%05h answered %b", address, s_axil_bresp);
        fail("write not answered OKAY");
      end
    end
  endtask

  reg [PORTS:0] readies_at_request;  // replay_tready and rx_tready as a read is taken

  task axil_read(input [19:0] address, output [31:0] data);
    begin
      @(negedge clk);
      s_axil_araddr  = address;
      s_axil_arvalid = 1'b1;
      @(sample_tick);
      while (s_axil_arready !== 1'b1) @(sample_tick);
      readies_at_request = {replay_tready, rx_tready};
      @(negedge clk);
      s_axil_arvalid = 1'b0;
      @(sample_tick);
      while (s_axil_rvalid !== 1'b1) @(sample_tick);
      data = s_axil_rdata;
      if (s_axil_rresp !== RESP_OKAY) begin
        $display("read of 0x%05h answered %b", address, s_axil_rresp);
        fail("read not answered OKAY");
      end
    end
  endtask

  task table_command(input [3:0] op, input [23:0] address, input [31:0] data0, input [31:0] data1,
                     input [31:0] data2, output [31:0] reply);
    reg [31:0] status;
    begin
      axil_write(REG_TABLE_ADDR, {8'd0, address});
      axil_write(REG_TABLE_DATA0, data0);
      axil_write(REG_TABLE_DATA1, data1);
      axil_write(REG_TABLE_DATA2, data2);
      axil_write(REG_TABLE_CMD, {28'd0, op});
      status = 32'd1;
      while (status[0] !== 1'b0) axil_read(REG_TABLE_STATUS, status);
      if (status[2:1] !== HOST_OK) begin
        $display("table command %0d answered %b", op, status[2:1]);
        fail("table command not answered HOST_OK");
      end
      axil_read(REG_TABLE_DATA0, reply);
    end
  endtask

  // TEMPLATE
  // Fixed 32-byte messages after a 16-byte header of seq, count and session
  function [191:0] template_bits(input integer unused);
    reg [191:0] bits;
    begin
      bits = 192'd0;
      bits[171] = 1'b0;  // big-endian
      bits[170:163] = HEADER_BYTES;
      bits[162:155] = 8'd0;  // seq
      bits[154:151] = 4'd8;
      bits[150:143] = 8'd8;  // count
      bits[142:139] = 4'd2;
      bits[138:131] = 8'd10;  // session
      bits[130:127] = 4'd4;
      bits[126:119] = 8'd0;  // no msg_len field
      bits[118:115] = 4'd0;
      bits[114:107] = MESSAGE_BYTES;
      bits[106:99] = 8'd0;  // msg_type
      bits[98:95] = 4'd1;
      bits[94:87] = 8'd2;  // key
      bits[86:83] = 4'd4;
      bits[82:75] = 8'd1;  // side
      bits[74:71] = 4'd1;
      bits[70:63] = 8'h42;
      bits[62:55] = 8'd8;  // bid_price
      bits[54:51] = 4'd4;
      bits[50:43] = 8'd12;  // bid_size
      bits[42:39] = 4'd4;
      bits[38:31] = 8'd16;  // ask_price
      bits[30:27] = 4'd4;
      bits[26:19] = 8'd20;  // ask_size
      bits[18:15] = 4'd3;
      bits[14:7] = 8'd0;  // no halt field
      bits[6:3] = 4'd0;
      bits[2:0] = PRICE_SCALE;
      template_bits = bits;
    end
  endfunction

  // FRAME
  reg [7:0] frame[0:255];
  integer frame_bytes;

  task put(input integer at, input integer bytes, input [63:0] value);
    integer index;
    begin
      for (index = 0; index < bytes; index = index + 1)
      frame[at+index] = value[8*(bytes-1-index)+:8];
    end
  endtask

  task build_frame(input [63:0] packet_seq);
    integer index;
    integer ip;
    integer udp;
    integer payload;
    integer message;
    reg [31:0] sum;
    begin
      for (index = 0; index < 256; index = index + 1) frame[index] = 8'h00;
      ip          = 14;
      udp         = ip + 20;
      payload     = udp + 8;
      message     = payload + HEADER_BYTES;
      frame_bytes = message + MESSAGE_BYTES;

      // Ethernet
      put(0, 6, 48'h01005e010203);
      put(6, 6, 48'h020000000001);
      put(12, 2, 16'h0800);

      // IPv4
      put(ip, 1, 8'h45);
      put(ip + 2, 2, frame_bytes - ip);
      put(ip + 4, 2, 16'h1234);
      put(ip + 8, 1, 8'd16);
      put(ip + 9, 1, 8'd17);
      put(ip + 12, 4, 32'h0a000001);
      put(ip + 16, 4, DEST_ADDRESS);
      sum = 32'd0;
      for (index = 0; index < 20; index = index + 2)
      sum = sum + {frame[ip+index], frame[ip+index+1]};
      sum = (sum & 32'hffff) + (sum >> 16);
      sum = (sum & 32'hffff) + (sum >> 16);
      put(ip + 10, 2, ~sum[15:0]);

      // UDP
      put(udp, 2, 16'd40000);
      put(udp + 2, 2, DEST_PORT);
      put(udp + 4, 2, frame_bytes - udp);

      // Packet header
      put(payload, 8, packet_seq);
      put(payload + 8, 2, 16'd1);
      put(payload + 10, 4, SESSION);
      put(payload + 14, 2, 16'hbeef);

      // Two-sided quote, with bytes after the last field that must not be read
      put(message, 1, MSG_TYPE);
      put(message + 1, 1, 8'h53);
      put(message + 2, 4, LOCATE);
      put(message + 8, 4, BID_WIRE);
      put(message + 12, 4, BID_SIZE);
      put(message + 16, 4, ASK_WIRE);
      put(message + 20, 3, ASK_SIZE);
      for (index = message + 23; index < frame_bytes; index = index + 1) frame[index] = 8'hee;
    end
  endtask

  reg [63:0] first_beat_cycle;
  reg [63:0] first_frame_cycle;

  // Beats go out back to back, because a MAC cannot be stalled once rx_tready is high
  task send_frame;
    integer beat;
    integer lane;
    integer beats;
    begin
      beats = (frame_bytes + 7) / 8;
      for (beat = 0; beat < beats; beat = beat + 1) begin
        @(negedge rx_clk[RX_SLICE]);
        for (lane = 0; lane < 8; lane = lane + 1) begin
          if (8 * beat + lane < frame_bytes) begin
            rx_tdata[64*RX_SLICE+8*lane+:8] = frame[8*beat+lane];
            rx_tkeep[8*RX_SLICE+lane] = 1'b1;
          end else begin
            rx_tdata[64*RX_SLICE+8*lane+:8] = 8'h00;
            rx_tkeep[8*RX_SLICE+lane] = 1'b0;
          end
        end
        rx_tlast[RX_SLICE]  = (beat == beats - 1);
        rx_tuser[RX_SLICE]  = 1'b0;
        rx_tvalid[RX_SLICE] = 1'b1;
        #(RX_HALF - SAMPLE_LEAD);
        if (rx_tready[RX_SLICE] !== 1'b1) fail("rx_tready low in the middle of a frame");
        if (beat == 0) begin
          @(posedge rx_clk[RX_SLICE]);
          first_beat_cycle = core_cycle;
        end
      end
      @(negedge rx_clk[RX_SLICE]);
      rx_tvalid[RX_SLICE] = 1'b0;
      rx_tlast[RX_SLICE] = 1'b0;
      rx_tkeep[8*RX_SLICE+:8] = 8'h00;
    end
  endtask

  // EXPECTED VALUES
  function [35:0] normalized(input [31:0] wire_price);
    reg [35:0] scale;
    integer index;
    begin
      scale = 36'd1;
      for (index = 0; index < PRICE_SCALE; index = index + 1) scale = scale * 36'd10;
      normalized = wire_price * scale;
    end
  endfunction

  // Row of h0, where a key goes when the table is empty
  function [5:0] match_row(input [47:0] key);
    reg [47:0] masks[0:5];
    integer index;
    begin
      masks[0]  = 48'hb4f05bf05b25;
      masks[1]  = 48'heef589167314;
      masks[2]  = 48'he124dce825d7;
      masks[3]  = 48'h9c1e6f1eb3a5;
      masks[4]  = 48'h25eaefb5f6b8;
      masks[5]  = 48'hc17367ccb7cc;
      match_row = 6'd0;
      for (index = 0; index < MATCH_HASH_BITS; index = index + 1)
      match_row[index] = ^(key & masks[index]);
    end
  endfunction

  reg [319:0] record_expected;
  reg [319:0] event_expected;

  task expect_outputs;
    reg [35:0] bid;
    reg [35:0] ask;
    begin
      bid = normalized(BID_WIRE);
      ask = normalized(ASK_WIRE);
      record_expected = 320'd0;
      record_expected[255:192] = SEQUENCE;
      record_expected[191:156] = bid;
      record_expected[155:120] = ask;
      record_expected[119:88] = BID_SIZE;
      record_expected[87:56] = ASK_SIZE;
      record_expected[55:48] = 8'd1 << VENUE;
      record_expected[47:40] = 8'd1 << VENUE;
      record_expected[39:32] = VENUE_MASK & ~(8'd1 << VENUE);
      record_expected[31:16] = INSTRUMENT;
      record_expected[15:8] = CHANNEL;
      record_expected[5] = 1'b1;
      record_expected[4] = 1'b1;
      record_expected[3] = (bid == ask);
      record_expected[2] = (bid > ask);
      record_expected[1:0] = REASON_UPDATE;

      // A first session starts cut-through and takes hold at the second packet's header, so its
      // only event is EVENT_SESSION with REUSE, naming the first packet
      event_expected = 320'd0;
      event_expected[255:192] = SESSION;
      event_expected[191:128] = SEQUENCE;
      event_expected[127:64] = SEQUENCE;
      event_expected[20:19] = OUTCOME_REUSE;
      event_expected[15:8] = CHANNEL;
      event_expected[3:0] = EVENT_SESSION;
    end
  endtask

  // TEST
  reg [31:0] value;
  reg [31:0] reply;
  reg [191:0] template_words;
  reg [63:0] next_expected;
  reg [63:0] stamp;
  integer cycle_mark;
  integer word;

  // A record against record_expected, stamped 1 to 6 cycles after its frame's first beat
  task check_record(input [319:0] seen);
    begin
      stamp = seen[319:256];
      if (stamp < ptp_at(first_beat_cycle) || stamp > ptp_at(first_beat_cycle + 5))
        fail("record stamp is not the frame's ingress time");
      if (seen[255:0] !== record_expected[255:0]) begin
        $display("record   %h", seen[255:0]);
        $display("expected %h", record_expected[255:0]);
        fail("record differs from its expected value");
      end
    end
  endtask

  // The resets fall after time 0, so that every asynchronous reset sees an edge
  initial begin
    #1;
    rst_n = 1'b0;
    rx_rst_n = {PORTS{1'b0}};
    repeat (RESET_CYCLES) @(posedge clk);
    #1 rx_rst_n = {PORTS{1'b1}};
    rst_n = 1'b1;
    cycle_mark = core_cycle;
    checking = 1'b1;

    // Initialization
    step = "initialization";
    axil_read(REG_ID, value);
    if (value !== ID_VALUE) fail("REG_ID is not HFH1");
    value = 32'd0;
    while (value[0] !== 1'b1) begin
      axil_read(REG_STATUS, value);
      if (value[0] !== 1'b1) begin
        if (core_cycle - cycle_mark > INIT_LIMIT)
          fail("INIT_DONE low past the initialization bound");
        // INIT_DONE does not fall again, so it was also low when the read was taken
        if (readies_at_request !== {(PORTS + 1) {1'b0}})
          fail("a stream port is ready before INIT_DONE");
      end
    end
    $display("gate_tb: INIT_DONE read %0d cycles after reset", core_cycle - cycle_mark);

    // Template, type table, match key and instrument map
    step = "configuration";
    template_words = template_bits(0);
    for (word = 0; word < 6; word = word + 1)
    axil_write(TMPL_BASE + 64 * TEMPLATE + 4 * word, template_words[32*word+:32]);
    table_command(HOST_TYPE_WRITE, {13'd0, TEMPLATE[2:0], MSG_TYPE}, {29'd0, ACT_QUOTE2}, 32'd0,
                  32'd0, reply);
    table_command(HOST_MATCH_INSERT, 24'd0, {DEST_ADDRESS[15:0], DEST_PORT}, {
                  9'd0, 1'b0, CHANNEL[5:0], DEST_ADDRESS[31:16]}, 32'd0, reply);
    if (reply[8:0] !== {2'd0, match_row({DEST_ADDRESS, DEST_PORT}), 1'b0})
      fail("match insert not in the lower slot of its h0 row");
    table_command(HOST_MAP_WRITE, {8'd0, VENUE[2:0], LOCATE}, {18'd0, 1'b1, INSTRUMENT}, 32'd0,
                  32'd0, reply);

    // Channel enabled last, A line only, every change, locate key, replay off
    axil_write(CHAN_BASE + 32 * CHANNEL + CHAN_CFG, {
               17'd0, 1'b1, 1'b0, 1'b0, 1'b0, VENUE[2:0], 1'b0, TEMPLATE[2:0], 1'b0, 2'd1, 1'b1});

    // Two frames on one port, the second the next packet of the session
    step = "frame";
    build_frame(SEQUENCE);
    expect_outputs;
    @(negedge rx_clk[RX_SLICE]);
    if (rx_tready[RX_SLICE] !== 1'b1) fail("rx_tready low after INIT_DONE and configuration");
    cycle_mark = core_cycle;
    send_frame;

    step = "record";
    while (records == 0 && core_cycle - cycle_mark < OUTPUT_LIMIT) @(posedge clk);
    if (records == 0) fail("no record");
    if (records > 0) begin
      check_record(record_seen);
      $display("gate_tb: record %0d cycles after the first beat", record_cycle - first_beat_cycle);
    end

    // A first packet that ends clean alone is not reported yet
    if (events != 0) fail("an event before the session's second header");

    step = "second record and event";
    first_frame_cycle = first_beat_cycle;
    build_frame(SEQUENCE + 64'd1);
    cycle_mark = core_cycle;
    send_frame;
    while ((records < 2 || events == 0) && core_cycle - cycle_mark < OUTPUT_LIMIT) @(posedge clk);
    if (records < 2) fail("no second record");
    if (events == 0) fail("no event");
    if (records > 1) begin
      record_expected[255:192] = SEQUENCE + 64'd1;
      check_record(second_record_seen);
    end
    if (events > 0) begin
      stamp = event_seen[319:256];
      if (stamp < ptp_at(first_frame_cycle) || stamp > ptp_at(event_cycle))
        fail("event stamp is outside the frames' time");
      if (event_seen[255:0] !== event_expected[255:0]) begin
        $display("event    %h", event_seen[255:0]);
        $display("expected %h", event_expected[255:0]);
        fail("event differs from its expected value");
      end
    end

    // Nothing more may follow
    step = "quiet";
    repeat (QUIET_CYCLES) @(posedge clk);
    if (records != 2) fail("other than two records");
    if (events != 1) fail("other than one event");
    next_expected = SEQUENCE + 64'd2;
    axil_read(CHAN_BASE + 32 * CHANNEL + CHAN_NEXT_LO, value);
    if (value !== next_expected[31:0]) fail("CHAN_NEXT_LO is not the second packet's end");
    axil_read(CHAN_BASE + 32 * CHANNEL + CHAN_NEXT_HI, value);
    if (value !== next_expected[63:32]) fail("CHAN_NEXT_HI is not the second packet's end");

    if (unknown_samples != 0) fail("control outputs unknown after reset");
    if (errors == 0) begin
      $display(
          "PASS gate_tb: two frames to their records and event in %0d cycles, control outputs known",
          core_cycle - RESET_CYCLES);
    end else begin
      $display("FAIL gate_tb: %0d errors, %0d unknown control output samples", errors,
               unknown_samples);
    end
    $finish;
  end

endmodule
