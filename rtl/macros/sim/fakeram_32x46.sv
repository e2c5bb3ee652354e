// Simulation model of the ASAP7 fakeram_32x46 macro.
module fakeram_32x46 (
    input  logic             clk,
    output logic [45:0] rd_out,
    input  logic             we_in,
    input  logic             ce_in,
    input  logic [4:0]  addr_in,
    input  logic [45:0] wd_in
);

  hfh_fakeram_model #(
      .DEPTH(32),
      .WIDTH(46)
  ) u_model (
      .clk   (clk),
      .rd_out(rd_out),
      .we_in (we_in),
      .ce_in (ce_in),
      .addr_in(addr_in),
      .wd_in (wd_in)
  );

endmodule
