// Gate-level check that every handshake output and irq is known once reset is released.
`timescale 1ps / 1ps

module gate_tb;

  localparam integer CORE_HALF = 833;
  localparam integer RX_HALF = 1280;
  localparam integer RESET_CYCLES = 20;
  localparam integer RUN_CYCLES = 3000;  // the reduced book finishes its init walk well inside this
  localparam integer PORTS = 4;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg [PORTS-1:0] rx_clk = {PORTS{1'b0}};
  reg [PORTS-1:0] rx_rst_n = {PORTS{1'b0}};

  // Receive ports, flattened with port p in slice p
  reg [64*PORTS-1:0] rx_tdata = {64 * PORTS{1'b0}};
  reg [8*PORTS-1:0] rx_tkeep = {8 * PORTS{1'b0}};
  reg [PORTS-1:0] rx_tlast = {PORTS{1'b0}};
  reg [PORTS-1:0] rx_tuser = {PORTS{1'b0}};
  reg [PORTS-1:0] rx_tvalid = {PORTS{1'b0}};
  wire [PORTS-1:0] rx_tready;

  reg [63:0] ptp_time = 64'd0;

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

  hfh_top dut (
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

  always @(posedge clk) ptp_time <= ptp_time + 64'd2;

  // CONTROL OUTPUTS
  reg checking = 1'b0;
  integer errors = 0;
  integer cycle = 0;

  task check_known(input [8*16-1:0] name, input value);
    begin
      if (value !== 1'b0 && value !== 1'b1) begin
        errors = errors + 1;
        if (errors <= 20) $display("cycle %0d: %0s is %b", cycle, name, value);
      end
    end
  endtask

  always @(negedge clk) begin
    if (checking) begin
      cycle = cycle + 1;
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
    end
  end

  // RESET SEQUENCE
  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    #1 rx_rst_n = {PORTS{1'b1}};
    rst_n = 1'b1;
    checking = 1'b1;
    repeat (RUN_CYCLES) @(posedge clk);
    if (errors == 0) begin
      $display("PASS: control outputs known for %0d cycles after reset", RUN_CYCLES);
      $finish;
    end
    $display("FAIL: %0d unknown control output samples", errors);
    $fatal(1);
  end

endmodule
