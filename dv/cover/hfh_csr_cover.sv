module hfh_csr_cover (
    input logic                            clk,
    input logic                            rst_n,
    input logic [hfh_pkg::AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic                            s_axil_awvalid,
    input logic [hfh_pkg::AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic                            s_axil_arvalid,
    input logic                            s_axil_arready,
    input logic [                     1:0] s_axil_bresp,
    input logic                            s_axil_bvalid,
    input logic                            s_axil_bready,
    input logic [                     1:0] s_axil_rresp,
    input logic                            s_axil_rvalid,
    input logic                            s_axil_rready,
    input logic                            write_fire,
    input logic                            table_busy,
    input logic                            set_and_clear,
    input logic                            irq
);

  import hfh_pkg::*;

  localparam logic [1:0] SLVERR = 2'b10;

  csr_write_slverr :
  cover property (@(posedge clk) s_axil_bvalid && s_axil_bready && s_axil_bresp == SLVERR);
  csr_read_slverr :
  cover property (@(posedge clk) s_axil_rvalid && s_axil_rready && s_axil_rresp == SLVERR);
  csr_command_while_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_fire && table_busy && s_axil_awaddr >= REG_TABLE_ADDR &&
      s_axil_awaddr <= REG_TABLE_CMD);
  csr_irq_set_and_clear :
  cover property (@(posedge clk) disable iff (!rst_n) set_and_clear);
  csr_read_meets_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_fire && s_axil_arvalid && s_axil_arready && s_axil_araddr == s_axil_awaddr);
  csr_irq_raised :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(irq));
  csr_access_after_reset :
  cover property (@(posedge clk) rst_n && !$past(rst_n) && (s_axil_awvalid || s_axil_arvalid));

endmodule

bind hfh_csr hfh_csr_cover u_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .write_fire    (write_fire),
    .table_busy    (table_busy),
    .set_and_clear ((irq_set & irq_clear) != '0),
    .irq           (irq)
);
