// Record queue on a register file, with one head register and the read port as its second entry.
module hfh_out_records #(
    parameter type item_t = logic [7:0],
    parameter int unsigned DEPTH = 5,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                in_valid,
    output logic                in_ready,
    input  item_t               in_item,
    output logic                out_valid,
    input  logic                out_ready,
    output item_t               out_item,
    output logic  [COUNT_W-1:0] count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic                push;
  logic                pop;
  logic                head_valid;
  item_t               head;
  logic                spare_valid;  // the register file output holds the next item
  item_t               spare;
  logic  [COUNT_W-1:0] stored;  // items in the register file not yet read
  logic                head_free;
  logic                take_spare;
  logic                bypass;
  logic                store;
  logic                fetch;
  logic  [  PTR_W-1:0] write_ptr;
  logic  [  PTR_W-1:0] read_ptr;

  function automatic logic [PTR_W-1:0] advance(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign in_ready   = (count != COUNT_W'(DEPTH));
  assign push       = in_valid && in_ready;
  assign pop        = head_valid && out_ready;
  assign out_valid  = head_valid;
  assign out_item   = head;

  // ROUTING
  // The head is refilled from the read port, or straight from the input while nothing waits
  // behind it. Everything else is written to the register file and read back in order. An
  // item written behind a full head therefore reaches the head two cycles later at the
  // earliest, which costs a cycle only while the sink stalls.
  assign head_free  = !head_valid || pop;
  assign take_spare = head_free && spare_valid;
  assign bypass     = push && head_free && !spare_valid && (stored == '0);
  assign store      = push && !bypass;
  assign fetch      = (stored != '0) && (!spare_valid || take_spare);

  hfh_ram_rf #(
      .DEPTH(DEPTH),
      .WIDTH($bits(item_t))
  ) u_ram (
      .write_clk (clk),
      .write     (store),
      .write_addr(write_ptr),
      .wdata     (in_item),
      .read_clk  (clk),
      .read      (fetch),
      .read_addr (read_ptr),
      .rdata     (spare)
  );

  always_ff @(posedge clk) begin
    if (take_spare) begin
      head <= spare;
    end else if (bypass) begin
      head <= in_item;
    end
  end

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr   <= '0;
      read_ptr    <= '0;
      stored      <= '0;
      head_valid  <= 1'b0;
      spare_valid <= 1'b0;
      count       <= '0;
    end else begin
      if (store) begin
        write_ptr <= advance(write_ptr);
      end
      if (fetch) begin
        read_ptr <= advance(read_ptr);
      end
      stored      <= stored + COUNT_W'(store) - COUNT_W'(fetch);
      head_valid  <= take_spare || bypass || (head_valid && !pop);
      spare_valid <= fetch || (spare_valid && !take_spare);
      count       <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n)
                   count == stored + COUNT_W'(head_valid) + COUNT_W'(spare_valid))
  else $error("hfh_out_records: count disagrees with the stored items");
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid
                   && $stable(
      out_item
  ))
  else $error("hfh_out_records: head changed while stalled");
`endif

endmodule
