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

  typedef struct {
    bit          write;
    logic [19:0] address;
    logic [31:0] data;
  } request_t;

  int              timeout_cycles = 20000;
  int              errors;
  int              dropped;
  request_t        requests               [$];
  int              posted;
  int              completed;
  logic     [31:0] result_data;
  logic     [ 1:0] result_response;
  bit              busy;
  bit              cut_by_reset;

  initial begin
    awvalid = 0;
    wvalid  = 0;
    bready  = 0;
    arvalid = 0;
    rready  = 0;
    awaddr  = '0;
    wdata   = '0;
    wstrb   = '0;
    araddr  = '0;
  end

  // Requests run one at a time in a single process, so the handshake code exists once
  function automatic int post(bit write, logic [19:0] address, logic [31:0] data);
    requests.push_back('{write: write, address: address, data: data});
    posted++;
    return posted;
  endfunction

  task automatic write32(input logic [19:0] address, input logic [31:0] data,
                         output logic [1:0] response);
    int ticket = post(1, address, data);
    while (completed < ticket) @(posedge clk);
    response = result_response;
  endtask

  task automatic read32(input logic [19:0] address, output logic [31:0] data,
                        output logic [1:0] response);
    int ticket = post(0, address, 0);
    while (completed < ticket) @(posedge clk);
    data = result_data;
    response = result_response;
  endtask

  // DRIVER

  // A core reset ends the request in flight, which then gets no response
  always @(negedge rst_n) if (busy) cut_by_reset = 1;

  initial begin
    forever begin
      request_t request;
      automatic int waited = 0;
      while (requests.size() == 0) @(posedge clk);
      request = requests.pop_front();
      busy = 1;
      cut_by_reset = 0;
      if (request.write) begin
        automatic bit address_done = 0;
        automatic bit data_done = 0;
        awaddr  <= request.address;
        awvalid <= 1'b1;
        wdata   <= request.data;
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
        end while (!(address_done && data_done) && waited < timeout_cycles && !cut_by_reset);
        while (!bvalid && waited < timeout_cycles && !cut_by_reset) begin
          @(posedge clk);
          waited++;
        end
        result_response = bresp;
        bready <= 1'b0;
      end else begin
        araddr  <= request.address;
        arvalid <= 1'b1;
        rready  <= 1'b1;
        do begin
          @(posedge clk);
          waited++;
        end while (!(arvalid && arready) && waited < timeout_cycles && !cut_by_reset);
        arvalid <= 1'b0;
        while (!rvalid && waited < timeout_cycles && !cut_by_reset) begin
          @(posedge clk);
          waited++;
        end
        result_data = rdata;
        result_response = rresp;
        rready <= 1'b0;
      end
      if (cut_by_reset) begin
        dropped++;
        result_data = '0;
        result_response = 2'b10;
        awvalid <= 1'b0;
        wvalid  <= 1'b0;
        arvalid <= 1'b0;
        bready  <= 1'b0;
        rready  <= 1'b0;
      end else if (waited >= timeout_cycles) begin
        errors++;
        $error("axil: %s of %05h timed out", request.write ? "write" : "read", request.address);
        awvalid <= 1'b0;
        wvalid  <= 1'b0;
        arvalid <= 1'b0;
      end
      busy = 0;
      completed++;
    end
  end

endmodule
