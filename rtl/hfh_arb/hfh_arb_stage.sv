// Port staging: a flop queue of walker items that overflows into buffer pages, in order.
module hfh_arb_stage #(
    parameter int unsigned DEPTH = hfh_arb_pkg::STAGE_DEPTH
) (
    input logic clk,
    input logic rst_n,

    input  logic               in_valid,
    output logic               in_ready,
    input  hfh_arb_pkg::item_t in_item,

    output logic               out_valid,
    input  logic               out_ready,
    output hfh_arb_pkg::item_t out_item,
    output logic               next_valid,  // the item behind the head, taken with it
    input  logic               next_ready,
    output hfh_arb_pkg::item_t next_item,

    // Overflow rows of two items in the buffer
    output logic                               spill_valid,
    input  logic                               spill_ready,
    output logic [hfh_arb_pkg::ROW_DATA_W-1:0] spill_row,
    output logic                               fetch_valid,
    input  logic                               fetch_ready,
    input  logic                               fetch_done,   // row data, a cycle after the grant
    // Two items fill less than a row, the top bits are spare
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [hfh_arb_pkg::ROW_DATA_W-1:0] fetch_row
    /* verilator lint_on UNUSEDSIGNAL */
);

  import hfh_pkg::*;
  import hfh_arb_pkg::*;

  localparam int unsigned ITEM_W = $bits(item_t);
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned FILL_W = $clog2(DEPTH + 1);
  localparam int unsigned ROWS_W = 10;

  item_t              cells                                                             [DEPTH];
  logic  [ PTR_W-1:0] read_ptr;
  logic  [ PTR_W-1:0] write_ptr;
  logic  [FILL_W-1:0] count;
  logic               pair_valid;  // an item waiting for its partner in an overflow row
  item_t              pair_item;
  logic  [ROWS_W-1:0] rows;  // rows in the buffer, fetches in flight included
  logic  [       1:0] fetches;  // row fetches in flight, answered in order
  logic               overflow;  // newer items must follow the ones in the buffer
  logic  [       1:0] pushes;
  item_t              push_item                                                         [    2];
  logic               to_pair;
  logic               pair_to_queue;
  logic               row_out;
  logic               pop;
  logic               pop_next;

  assign pop        = out_valid && out_ready;
  assign pop_next   = pop && next_valid && next_ready;
  assign out_valid  = (count != '0);
  assign out_item   = cells[read_ptr];
  assign next_valid = (count > FILL_W'(1));
  assign next_item  = cells[PTR_W'((32'(read_ptr)+1)%DEPTH)];
  assign overflow   = (rows != '0) || (fetches != '0);

  // ENQUEUE
  // Order is kept as queue, then rows in the buffer, then the pair register, then the input. The
  // queue takes items directly while nothing is in the buffer; otherwise items are paired into
  // rows, and a lone item moves to the queue once the buffer has drained.
  always_comb begin
    logic room;
    room          = (count != FILL_W'(DEPTH));
    pushes        = '0;
    push_item[0]  = in_item;
    push_item[1]  = in_item;
    to_pair       = 1'b0;
    pair_to_queue = 1'b0;
    row_out       = 1'b0;
    in_ready      = 1'b0;
    if (fetch_done) begin
      pushes       = 2'd2;
      push_item[0] = fetch_row[ITEM_W-1:0];
      push_item[1] = fetch_row[2*ITEM_W-1:ITEM_W];
    end
    if (!overflow && !pair_valid && room) begin
      in_ready     = 1'b1;
      pushes       = {1'b0, in_valid};
      push_item[0] = in_item;
    end else if (!overflow && pair_valid && room) begin
      pair_to_queue = 1'b1;
      pushes        = 2'd1;
      push_item[0]  = pair_item;
      in_ready      = 1'b1;
      to_pair       = in_valid;
    end else if (!pair_valid) begin
      in_ready = 1'b1;
      to_pair  = in_valid;
    end else begin
      in_ready = spill_ready;
      row_out  = in_valid && spill_ready;
    end
  end

  assign spill_valid = pair_valid && in_valid && (overflow || count == FILL_W'(DEPTH));
  assign spill_row = ROW_DATA_W'({in_item, pair_item});

  // FETCH
  // Two rows may be in flight, each fetched once the queue has room for its two items.
  assign fetch_valid = (rows != '0) && (fetches != 2'd2) &&
      (32'(count) + 2 * (32'(fetches) + 1) <= DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr   <= '0;
      write_ptr  <= '0;
      count      <= '0;
      pair_valid <= 1'b0;
      rows       <= '0;
      fetches    <= '0;
    end else begin
      read_ptr  <= PTR_W'((32'(read_ptr) + 32'(pop) + 32'(pop_next)) % DEPTH);
      write_ptr <= PTR_W'((32'(write_ptr) + 32'(pushes)) % DEPTH);
      count     <= count + FILL_W'(pushes) - FILL_W'(pop) - FILL_W'(pop_next);
      if (row_out) begin
        pair_valid <= 1'b0;
      end else if (pair_to_queue) begin
        pair_valid <= to_pair;
      end else if (to_pair) begin
        pair_valid <= 1'b1;
      end
      rows    <= rows + ROWS_W'(row_out) - ROWS_W'(fetch_valid && fetch_ready);
      fetches <= fetches + 2'(fetch_valid && fetch_ready) - 2'(fetch_done);
    end
  end

  always_ff @(posedge clk) begin
    if (to_pair) begin
      pair_item <= in_item;
    end
    for (int i = 0; i < 2; i++) begin
      if (pushes > 2'(i)) begin
        cells[PTR_W'((32'(write_ptr)+i)%DEPTH)] <= push_item[i];
      end
    end
  end

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n) count <= FILL_W'(DEPTH))
  else $error("hfh_arb_stage: queue past its depth");
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid &&
                   $stable(
      out_item
  ))
  else $error("hfh_arb_stage: head changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) fetch_done |-> fetches != '0)
  else $error("hfh_arb_stage: row data without a fetch");
  assert property (@(posedge clk) disable iff (!rst_n) rows != '1)
  else $error("hfh_arb_stage: overflow row count wrapped");
  // A page freed under a pending write shows up here as a malformed item
  assert property (@(posedge clk) disable iff (!rst_n) fetch_done |->
                   {1'b0, push_item[0].from} < push_item[0].to &&
                   {1'b0, push_item[1].from} < push_item[1].to)
  else $error("hfh_arb_stage: overflow row read back malformed");
`endif

endmodule
