// Rows and columns of one macro kind forming a DEPTH x WIDTH single-port array.
module hfh_ram_grid #(
    parameter  int unsigned KIND   = 0,
    parameter  int unsigned DEPTH  = 2048,
    parameter  int unsigned WIDTH  = 39,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  localparam int unsigned MACRO_DEPTH = hfh_ram_pkg::MACROS[KIND].depth;
  localparam int unsigned MACRO_WIDTH = hfh_ram_pkg::MACROS[KIND].width;
  localparam int unsigned MACRO_ADDR_W = hfh_ram_pkg::macro_addr_w(KIND);
  localparam int unsigned ROWS = hfh_ram_pkg::div_up(DEPTH, MACRO_DEPTH);
  localparam int unsigned COLS = hfh_ram_pkg::div_up(WIDTH, MACRO_WIDTH);
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_W = COLS * MACRO_WIDTH;

  logic [       PAD_W-1:0] wdata_padded;
  logic [       PAD_W-1:0] rdata_padded;
  logic [       PAD_W-1:0] row_data     [ROWS];
  logic [       ROW_W-1:0] row_select;
  logic [        ROWS-1:0] row_hot_q;
  logic [MACRO_ADDR_W-1:0] macro_addr;

  assign wdata_padded = PAD_W'(wdata);

  // ADDRESS SPLIT
  if (ROWS > 1) begin : g_rows
    assign row_select = addr[ADDR_W-1:MACRO_ADDR_W];
    assign macro_addr = addr[MACRO_ADDR_W-1:0];
  end else begin : g_one_row
    assign row_select = '0;
    assign macro_addr = MACRO_ADDR_W'(addr);
  end

  // MACRO ARRAY
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    for (genvar col = 0; col < COLS; col++) begin : g_col
      hfh_ram_macro #(
          .KIND(KIND)
      ) u_macro (
          .clk   (clk),
          .enable(enable && (row_select == ROW_W'(row))),
          .write (write),
          .addr  (macro_addr),
          .wdata (wdata_padded[col*MACRO_WIDTH+:MACRO_WIDTH]),
          .rdata (row_data[row][col*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  end

  // READ MUX
  // The row select is held from the last read so the output stays stable like a macro's. It is
  // kept one-hot, so the mux is an and-or of the rows with no decode in front of every bit.
  always_ff @(posedge clk) begin
    if (enable && !write) begin
      for (int row = 0; row < ROWS; row++) begin
        row_hot_q[row] <= (row_select == ROW_W'(row));
      end
    end
  end

  always_comb begin
    rdata_padded = '0;
    for (int row = 0; row < ROWS; row++) begin
      rdata_padded |= row_data[row] & {PAD_W{row_hot_q[row]}};
    end
  end

  assign rdata = WIDTH'(rdata_padded);

endmodule
