module gate_rtl_top (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [  3:0] rx_clk,
    input  logic [  3:0] rx_rst_n,
    input  logic [255:0] rx_tdata,
    input  logic [ 31:0] rx_tkeep,
    input  logic [  3:0] rx_tlast,
    input  logic [  3:0] rx_tuser,
    input  logic [  3:0] rx_tvalid,
    output logic [  3:0] rx_tready,
    input  logic [ 63:0] ptp_time,
    input  logic [ 63:0] replay_tdata,
    input  logic [  7:0] replay_tkeep,
    input  logic         replay_tlast,
    input  logic [  5:0] replay_tdest,
    input  logic         replay_tvalid,
    output logic         replay_tready,
    input  logic [ 19:0] s_axil_awaddr,
    input  logic         s_axil_awvalid,
    output logic         s_axil_awready,
    input  logic [ 31:0] s_axil_wdata,
    input  logic [  3:0] s_axil_wstrb,
    input  logic         s_axil_wvalid,
    output logic         s_axil_wready,
    output logic [  1:0] s_axil_bresp,
    output logic         s_axil_bvalid,
    input  logic         s_axil_bready,
    input  logic [ 19:0] s_axil_araddr,
    input  logic         s_axil_arvalid,
    output logic         s_axil_arready,
    output logic [ 31:0] s_axil_rdata,
    output logic [  1:0] s_axil_rresp,
    output logic         s_axil_rvalid,
    input  logic         s_axil_rready,
    output logic [319:0] m_rec_tdata,
    output logic         m_rec_tvalid,
    input  logic         m_rec_tready,
    output logic [319:0] m_evt_tdata,
    output logic         m_evt_tvalid,
    input  logic         m_evt_tready,
    output logic         irq
);

  // PORT ARRAYS
  // Synthesis flattens an unpacked array with element 0 in the upper slice, so port p sits in
  // slice 3 - p of each receive vector.
  logic        port_clk   [4];
  logic        port_rst_n [4];
  logic [63:0] port_tdata [4];
  logic [ 7:0] port_tkeep [4];
  logic        port_tlast [4];
  logic        port_tuser [4];
  logic        port_tvalid[4];
  logic        port_tready[4];

  for (genvar p = 0; p < 4; p++) begin : g_port
    localparam int unsigned SLICE = 3 - p;
    assign port_clk[p]      = rx_clk[SLICE];
    assign port_rst_n[p]    = rx_rst_n[SLICE];
    assign port_tdata[p]    = rx_tdata[64*SLICE+:64];
    assign port_tkeep[p]    = rx_tkeep[8*SLICE+:8];
    assign port_tlast[p]    = rx_tlast[SLICE];
    assign port_tuser[p]    = rx_tuser[SLICE];
    assign port_tvalid[p]   = rx_tvalid[SLICE];
    assign rx_tready[SLICE] = port_tready[p];
  end

  hfh_top top (
      .clk           (clk),
      .rst_n         (rst_n),
      .rx_clk        (port_clk),
      .rx_rst_n      (port_rst_n),
      .rx_tdata      (port_tdata),
      .rx_tkeep      (port_tkeep),
      .rx_tlast      (port_tlast),
      .rx_tuser      (port_tuser),
      .rx_tvalid     (port_tvalid),
      .rx_tready     (port_tready),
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

endmodule
