// Simulation model of the ASAP7 fakeram7_256x256 macro.
module fakeram7_256x256 (
    input  logic             clk,
    output logic [255:0] rd_out,
    input  logic             we_in,
    input  logic             ce_in,
    input  logic [7:0]  addr_in,
    input  logic [255:0] wd_in
);

  hfh_fakeram_model #(
      .DEPTH(256),
      .WIDTH(256)
  ) u_model (
      .clk   (clk),
      .rd_out(rd_out),
      .we_in (we_in),
      .ce_in (ce_in),
      .addr_in(addr_in),
      .wd_in (wd_in)
  );

endmodule
