// Unit testbench for the library FIFO in flops and on a register file.
module tb_hfh_fifo;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned DEPTH = 16;
  localparam int unsigned SMALL_W = 8;
  localparam int unsigned WIDE_W = 300;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned PHASES = 12;
  localparam int unsigned PHASE_CYCLES = 4000;

  typedef logic [SMALL_W-1:0] small_t;
  typedef logic [WIDE_W-1:0] wide_t;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // STIMULUS
  logic                      flush;
  logic                      in_valid;
  wide_t                     in_item;
  logic                      out_ready;
  int unsigned               push_percent;
  int unsigned               pop_percent;
  int unsigned               flush_permille;

  // DUTS
  // The wide FIFO is past the flop limit and sits on a register file, the small one in flops.
  logic                      small_in_ready;
  logic                      small_out_valid;
  small_t                    small_out_item;
  logic        [COUNT_W-1:0] small_count;
  logic                      wide_in_ready;
  logic                      wide_out_valid;
  wide_t                     wide_out_item;
  logic        [COUNT_W-1:0] wide_count;

  hfh_fifo #(
      .item_t(small_t),
      .DEPTH (DEPTH)
  ) u_small (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_valid),
      .in_ready (small_in_ready),
      .in_item  (in_item[SMALL_W-1:0]),
      .out_valid(small_out_valid),
      .out_ready(out_ready),
      .out_item (small_out_item),
      .count    (small_count)
  );

  hfh_fifo #(
      .item_t(wide_t),
      .DEPTH (DEPTH)
  ) u_wide (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_valid),
      .in_ready (wide_in_ready),
      .in_item  (in_item),
      .out_valid(wide_out_valid),
      .out_ready(out_ready),
      .out_item (wide_out_item),
      .count    (wide_count)
  );

  // REFERENCE MODEL
  // A first-word-fall-through FIFO shows a pushed item on the next cycle and holds at most DEPTH.
  wide_t       model       [$];
  int unsigned errors;
  int unsigned pushes;
  int unsigned pops;
  int unsigned full_cycles;

  task automatic check(input string name, input logic in_ready, input logic out_valid,
                       input wide_t out_item, input logic [COUNT_W-1:0] count,
                       input int unsigned width);
    wide_t mask;
    mask = (wide_t'(1) << width) - 1'b1;
    if (width == WIDE_W) mask = '1;
    if (in_ready !== (model.size() < DEPTH) || out_valid !== (model.size() != 0) ||
        count !== COUNT_W'(model.size())) begin
      errors++;
      $display("ERROR %s at %0t: ready %b valid %b count %0d, model holds %0d", name, $time,
               in_ready, out_valid, count, model.size());
    end else if (model.size() != 0 && (out_item & mask) !== (model[0] & mask)) begin
      errors++;
      $display("ERROR %s at %0t: head %h, expected %h", name, $time, out_item & mask,
               model[0] & mask);
    end
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      check("flops", small_in_ready, small_out_valid, wide_t'(small_out_item), small_count,
            SMALL_W);
      check("register file", wide_in_ready, wide_out_valid, wide_out_item, wide_count, WIDE_W);
      if (errors > 10) $fatal(1, "FAIL: too many errors");
    end
  end

  always @(posedge clk) begin
    logic accept;
    if (!rst_n) begin
      model.delete();
    end else if (flush) begin
      model.delete();
    end else begin
      // A full FIFO refuses a push even in a cycle that pops
      accept = in_valid && model.size() < DEPTH;
      if (model.size() == DEPTH) full_cycles++;
      if (model.size() != 0 && out_ready) begin
        void'(model.pop_front());
        pops++;
      end
      if (accept) begin
        model.push_back(in_item);
        pushes++;
      end
    end
  end

  // DRIVERS
  function automatic wide_t random_item();
    wide_t item;
    for (int unsigned word = 0; word < (WIDE_W + 31) / 32; word++) begin
      item[word*32+:32] = $urandom();
    end
    return item;
  endfunction

  always @(posedge clk) begin
    in_valid  <= ($urandom_range(99) < push_percent);
    in_item   <= random_item();
    out_ready <= ($urandom_range(99) < pop_percent);
    flush     <= rst_n && ($urandom_range(999) < flush_permille);
  end

  // SEQUENCE
  // Phases sweep the push and pop densities, so the FIFO runs empty, full and streaming, with
  // flushes and a reset in mid-traffic.
  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    push_percent   = 50;
    pop_percent    = 50;
    flush_permille = 0;
    in_valid       = 1'b0;
    out_ready      = 1'b0;
    flush          = 1'b0;
    in_item        = '0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    for (int unsigned phase = 0; phase < PHASES; phase++) begin
      push_percent   = (phase % 4 == 0) ? 100 : $urandom_range(100, 10);
      pop_percent    = (phase % 4 == 1) ? 100 : $urandom_range(100, 10);
      flush_permille = (phase % 3 == 2) ? 5 : 0;
      repeat (PHASE_CYCLES) @(posedge clk);
      if (phase == PHASES / 2) begin
        #0.5 rst_n = 1'b0;
        repeat (2) @(posedge clk);
        #0.5 rst_n = 1'b1;
      end
    end

    if (pushes < PHASES * PHASE_CYCLES / 4 || pops < PHASES * PHASE_CYCLES / 4 || full_cycles == 0)
      $fatal(
          1, "FAIL: weak stimulus, %0d pushes, %0d pops, %0d full cycles", pushes, pops, full_cycles
      );
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS tb_hfh_fifo seed %0d: %0d pushes, %0d pops, %0d full cycles", seed, pushes,
             pops, full_cycles);
    $finish;
  end

endmodule
