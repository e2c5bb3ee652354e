// Behavioral single-port macro: one-cycle read, output held on a write or an idle cycle.
module hfh_fakeram_model #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    output logic [ WIDTH-1:0] rd_out,
    input  logic              we_in,
    input  logic              ce_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in
);

  logic [WIDTH-1:0] cells[DEPTH];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        cells[addr_in] <= wd_in;
      end else begin
        rd_out <= cells[addr_in];
      end
    end
`ifdef HFH_RAM_NO_HOLD
    // The output is lost in any cycle without a read, as in the flow's stock model
    if (!ce_in || we_in) begin
      rd_out <= ~rd_out;
    end
`endif
  end

endmodule
