module tb_axil_master (
    input  logic        clk,
    input  logic        rst_n,
    output logic [19:0] awaddr,
    output logic        awvalid,
    input  logic        awready,
    output logic [31:0] wdata,
    output logic [ 3:0] wstrb,
    output logic        wvalid,
    input  logic        wready,
    input  logic [ 1:0] bresp,
    input  logic        bvalid,
    output logic        bready,
    output logic [19:0] araddr,
    output logic        arvalid,
    input  logic        arready,
    input  logic [31:0] rdata,
    input  logic [ 1:0] rresp,
    input  logic        rvalid,
    output logic        rready
);

  import tb_top_pkg::*;

  int  timeout_cycles = 20000;
  int  errors;
  bit  busy;

  initial begin
    awvalid = 0;
    wvalid = 0;
    bready = 0;
    arvalid = 0;
    rready = 0;
    awaddr = '0;
    wdata = '0;
    wstrb = '0;
    araddr = '0;
  end

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Address and data are offered together; either may be taken first
  task automatic write32(input logic [19:0] address, input logic [31:0] data,
                         output logic [1:0] response);
    bit address_done = 0;
    bit data_done = 0;
    int waited = 0;
    while (busy) @(posedge clk);
    busy = 1;
    awaddr  <= address;
    awvalid <= 1'b1;
    wdata   <= data;
    wstrb   <= 4'hF;
    wvalid  <= 1'b1;
    bready  <= 1'b1;
    do begin
      @(posedge clk);
      if (awvalid && awready) begin
        address_done = 1;
        awvalid <= 1'b0;
      end
      if (wvalid && wready) begin
        data_done = 1;
        wvalid <= 1'b0;
      end
      waited++;
    end while (!(address_done && data_done) && waited < timeout_cycles);
    while (!bvalid && waited < timeout_cycles) begin
      @(posedge clk);
      waited++;
    end
    response = bresp;
    bready <= 1'b0;
    if (waited >= timeout_cycles) begin
      errors++;
      $error("axil: write to %05h timed out", address);
    end
    busy = 0;
  endtask

  task automatic read32(input logic [19:0] address, output logic [31:0] data,
                        output logic [1:0] response);
    int waited = 0;
    while (busy) @(posedge clk);
    busy = 1;
    araddr  <= address;
    arvalid <= 1'b1;
    rready  <= 1'b1;
    do begin
      @(posedge clk);
      waited++;
    end while (!(arvalid && arready) && waited < timeout_cycles);
    arvalid <= 1'b0;
    while (!rvalid && waited < timeout_cycles) begin
      @(posedge clk);
      waited++;
    end
    data = rdata;
    response = rresp;
    rready <= 1'b0;
    if (waited >= timeout_cycles) begin
      errors++;
      $error("axil: read of %05h timed out", address);
    end
    busy = 0;
  endtask

  task automatic write(input logic [19:0] address, input logic [31:0] data);
    logic [1:0] response;
    write32(address, data, response);
    if (response != 2'b00) begin
      errors++;
      $error("axil: write to %05h answered %0d", address, response);
    end
  endtask

  task automatic read(input logic [19:0] address, output logic [31:0] data);
    logic [1:0] response;
    read32(address, data, response);
    if (response != 2'b00) begin
      errors++;
      $error("axil: read of %05h answered %0d", address, response);
    end
  endtask

endmodule
