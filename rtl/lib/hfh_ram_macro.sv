// One single-port ASAP7 fakeram macro, chosen by index.
module hfh_ram_macro #(
    parameter int unsigned KIND = 0
) (
    input  logic                                       clk,
    input  logic                                       enable,
    input  logic                                       write,
    input  logic [hfh_ram_pkg::macro_addr_w(KIND)-1:0] addr,
    input  logic [    hfh_ram_pkg::MACROS[KIND].width-1:0] wdata,
    output logic [    hfh_ram_pkg::MACROS[KIND].width-1:0] rdata
);

  // MACRO SELECT
  // The platform macro names are fixed by the LEF and Liberty views, so each one is spelled out.
  if (KIND == 0) begin : g_2048x39
    fakeram7_2048x39 u_macro (
        .clk    (clk),
        .rd_out (rdata),
        .we_in  (write),
        .ce_in  (enable),
        .addr_in(addr),
        .wd_in  (wdata)
    );
  end else if (KIND == 1) begin : g_256x256
    fakeram7_256x256 u_macro (
        .clk    (clk),
        .rd_out (rdata),
        .we_in  (write),
        .ce_in  (enable),
        .addr_in(addr),
        .wd_in  (wdata)
    );
  end else if (KIND == 2) begin : g_64x256
    fakeram7_64x256 u_macro (
        .clk    (clk),
        .rd_out (rdata),
        .we_in  (write),
        .ce_in  (enable),
        .addr_in(addr),
        .wd_in  (wdata)
    );
  end else if (KIND == 3) begin : g_128x64
    fakeram7_128x64 u_macro (
        .clk    (clk),
        .rd_out (rdata),
        .we_in  (write),
        .ce_in  (enable),
        .addr_in(addr),
        .wd_in  (wdata)
    );
  end else if (KIND == 4) begin : g_256x32
    fakeram7_256x32 u_macro (
        .clk    (clk),
        .rd_out (rdata),
        .we_in  (write),
        .ce_in  (enable),
        .addr_in(addr),
        .wd_in  (wdata)
    );
  end else if (KIND == 5) begin : g_256x34
    fakeram7_256x34 u_macro (
        .clk    (clk),
        .rd_out (rdata),
        .we_in  (write),
        .ce_in  (enable),
        .addr_in(addr),
        .wd_in  (wdata)
    );
  end else if (KIND == 6) begin : g_64x21
    fakeram7_64x21 u_macro (
        .clk    (clk),
        .rd_out (rdata),
        .we_in  (write),
        .ce_in  (enable),
        .addr_in(addr),
        .wd_in  (wdata)
    );
  end else if (KIND == 7) begin : g_64x25
    fakeram7_64x25 u_macro (
        .clk    (clk),
        .rd_out (rdata),
        .we_in  (write),
        .ce_in  (enable),
        .addr_in(addr),
        .wd_in  (wdata)
    );
  end else if (KIND == 8) begin : g_64x28
    fakeram7_64x28 u_macro (
        .clk    (clk),
        .rd_out (rdata),
        .we_in  (write),
        .ce_in  (enable),
        .addr_in(addr),
        .wd_in  (wdata)
    );
  end else if (KIND == 9) begin : g_256x128
    fakeram_256x128 u_macro (
        .clk    (clk),
        .rd_out (rdata),
        .we_in  (write),
        .ce_in  (enable),
        .addr_in(addr),
        .wd_in  (wdata)
    );
  end else if (KIND == 10) begin : g_256x64
    fakeram_256x64 u_macro (
        .clk    (clk),
        .rd_out (rdata),
        .we_in  (write),
        .ce_in  (enable),
        .addr_in(addr),
        .wd_in  (wdata)
    );
  end else if (KIND == 11) begin : g_32x46
    fakeram_32x46 u_macro (
        .clk    (clk),
        .rd_out (rdata),
        .we_in  (write),
        .ce_in  (enable),
        .addr_in(addr),
        .wd_in  (wdata)
    );
  end else if (KIND == 12) begin : g_512x8
    fakeram_512x8 u_macro (
        .clk    (clk),
        .rd_out (rdata),
        .we_in  (write),
        .ce_in  (enable),
        .addr_in(addr),
        .wd_in  (wdata)
    );
  end else if (KIND == 13) begin : g_64x20
    fakeram_64x20 u_macro (
        .clk    (clk),
        .rd_out (rdata),
        .we_in  (write),
        .ce_in  (enable),
        .addr_in(addr),
        .wd_in  (wdata)
    );
  end else begin : g_64x22
    fakeram_64x22 u_macro (
        .clk    (clk),
        .rd_out (rdata),
        .we_in  (write),
        .ce_in  (enable),
        .addr_in(addr),
        .wd_in  (wdata)
    );
  end

endmodule
