// Single-port RAM: flops for small arrays, ASAP7 fakeram macros above the flow's limit.
module hfh_ram_sp #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned MUX_BITS = 0,  // weight of a read-mux cell in the macro choice, in bits
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  localparam longint unsigned BITS = longint'(DEPTH) * longint'(WIDTH);
  localparam hfh_ram_pkg::plan_t PLAN = hfh_ram_pkg::plan(DEPTH, WIDTH, MUX_BITS);
  localparam int unsigned PRIMARY_W = (PLAN.secondary_cols == 0) ? WIDTH :
      PLAN.primary_cols * hfh_ram_pkg::MACROS[PLAN.primary].width;
  localparam int unsigned SECONDARY_W = WIDTH - PRIMARY_W;

  if (BITS <= hfh_ram_pkg::FLOP_LIMIT_BITS) begin : g_flops
    logic [WIDTH-1:0] cells[DEPTH];

    // Storage has no reset, like the macros it stands in for
    always_ff @(posedge clk) begin
      if (enable) begin
        if (write) begin
          cells[addr] <= wdata;
        end else begin
          rdata <= cells[addr];
        end
      end
`ifdef HFH_RAM_NO_HOLD
      // Simulation only: the output is lost in any cycle without a read, as in the flow's stock
      // macro models, to show that a reader takes it in the cycle after its read
      if (!enable || write) begin
        rdata <= ~rdata;
      end
`endif
    end
  end else begin : g_macros
    hfh_ram_grid #(
        .KIND (PLAN.primary),
        .DEPTH(DEPTH),
        .WIDTH(PRIMARY_W)
    ) u_primary (
        .clk   (clk),
        .enable(enable),
        .write (write),
        .addr  (addr),
        .wdata (wdata[PRIMARY_W-1:0]),
        .rdata (rdata[PRIMARY_W-1:0])
    );

    if (SECONDARY_W > 0) begin : g_secondary
      hfh_ram_grid #(
          .KIND (PLAN.secondary),
          .DEPTH(DEPTH),
          .WIDTH(SECONDARY_W)
      ) u_secondary (
          .clk   (clk),
          .enable(enable),
          .write (write),
          .addr  (addr),
          .wdata (wdata[WIDTH-1:PRIMARY_W]),
          .rdata (rdata[WIDTH-1:PRIMARY_W])
      );
    end
  end

endmodule
