// Record queue on a register file, whose read data or input register presents the head.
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
  logic                head_valid;  // the item taken last cycle is the head, in the input register
  item_t               head;
  logic                spare_valid;  // the register file output holds the head
  item_t               spare;
  logic  [COUNT_W-1:0] stored;  // items in the register file not yet read, other than the head
  logic                head_free;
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
  assign out_valid  = head_valid || spare_valid;
  assign pop        = out_valid && out_ready;
  assign out_item   = spare_valid ? spare : head;

  // ROUTING
  // Every item is written to the register file. One that arrives with nothing queued ahead of
  // it is also the head in the next cycle, from the input register, which is loaded every cycle
  // and so needs no hold select. If the sink does not take it then, its own word is read back
  // and the read data is the head from the cycle after, with the same value. The read data is
  // held until the next read, and the next item is read in the cycle the head is taken.
  assign head_free  = !out_valid || pop;
  assign bypass     = push && head_free && (stored == '0);
  assign store      = push && !bypass;
  assign fetch      = (head_valid && !pop) || ((stored != '0) && head_free);

  hfh_ram_rf #(
      .DEPTH(DEPTH),
      .WIDTH($bits(item_t))
  ) u_ram (
      .write_clk (clk),
      .write     (push),
      .write_addr(write_ptr),
      .wdata     (in_item),
      .read_clk  (clk),
      .read      (fetch),
      .read_addr (read_ptr),
      .rdata     (spare)
  );

  always_ff @(posedge clk) begin
    head <= in_item;
  end

  // POINTERS
  // The word of a head taken from the input register is passed over without a read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr   <= '0;
      read_ptr    <= '0;
      stored      <= '0;
      head_valid  <= 1'b0;
      spare_valid <= 1'b0;
      count       <= '0;
    end else begin
      if (push) begin
        write_ptr <= advance(write_ptr);
      end
      if (fetch || head_valid) begin
        read_ptr <= advance(read_ptr);
      end
      stored      <= stored + COUNT_W'(store) - COUNT_W'(fetch && !head_valid);
      head_valid  <= bypass;
      spare_valid <= fetch || (spare_valid && !pop);
      count       <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n)
                   count == stored + COUNT_W'(head_valid) + COUNT_W'(spare_valid))
  else $error("hfh_out_records: count disagrees with the stored items");
  assert property (@(posedge clk) disable iff (!rst_n) !(head_valid && spare_valid))
  else $error("hfh_out_records: two heads");
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> stored == '0)
  else $error("hfh_out_records: item queued ahead of the input register");
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid
                   && $stable(
      out_item
  ))
  else $error("hfh_out_records: head changed while stalled");
`endif

endmodule
