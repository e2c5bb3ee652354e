// Two-port RAM with one write and one read port on ASAP7 fakeregfile macros.
module hfh_ram_rf #(
    parameter  int unsigned DEPTH  = 32,
    parameter  int unsigned WIDTH  = 46,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              write_clk,
    input  logic              write,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              read_clk,
    input  logic              read,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] rdata
);

  localparam int unsigned KIND = hfh_ram_pkg::rf_kind(DEPTH, WIDTH);
  localparam int unsigned MACRO_DEPTH = hfh_ram_pkg::RF_MACROS[KIND].depth;
  localparam int unsigned MACRO_WIDTH = hfh_ram_pkg::RF_MACROS[KIND].width;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned COLS = hfh_ram_pkg::div_up(WIDTH, MACRO_WIDTH);
  localparam int unsigned PAD_W = COLS * MACRO_WIDTH;

  logic [       PAD_W-1:0] wdata_padded;
  // The last column is padded past WIDTH, and its spare read bits are left unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [       PAD_W-1:0] rdata_padded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MACRO_ADDR_W-1:0] macro_write_addr;
  logic [MACRO_ADDR_W-1:0] macro_read_addr;

  // The deepest register file has 128 words, and deeper arrays belong on hfh_ram_sp
  if (DEPTH > MACRO_DEPTH) begin : g_too_deep
    $error("hfh_ram_rf: %0d words do not fit one register file", DEPTH);
  end

  assign wdata_padded     = PAD_W'(wdata);
  assign macro_write_addr = MACRO_ADDR_W'(write_addr);
  assign macro_read_addr  = MACRO_ADDR_W'(read_addr);
  assign rdata            = WIDTH'(rdata_padded);

  // MACRO COLUMNS
  // Every column writes its whole word, so the write mask is tied high.
  for (genvar col = 0; col < COLS; col++) begin : g_col
    if (KIND == 0) begin : g_32x46
      fakeregfile_32x46 u_macro (
          .wclk     (write_clk),
          .wen_in   (write),
          .waddr_in (macro_write_addr),
          .wdata_in (wdata_padded[col*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in ('1),
          .rclk     (read_clk),
          .ren_in   (read),
          .raddr_in (macro_read_addr),
          .rdata_out(rdata_padded[col*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end else if (KIND == 1) begin : g_64x64
      fakeregfile_64x64 u_macro (
          .wclk     (write_clk),
          .wen_in   (write),
          .waddr_in (macro_write_addr),
          .wdata_in (wdata_padded[col*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in ('1),
          .rclk     (read_clk),
          .ren_in   (read),
          .raddr_in (macro_read_addr),
          .rdata_out(rdata_padded[col*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end else begin : g_128x64
      fakeregfile_128x64 u_macro (
          .wclk     (write_clk),
          .wen_in   (write),
          .waddr_in (macro_write_addr),
          .wdata_in (wdata_padded[col*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in ('1),
          .rclk     (read_clk),
          .ren_in   (read),
          .raddr_in (macro_read_addr),
          .rdata_out(rdata_padded[col*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  end

endmodule
