// Compare tree shared by the two book sides, bid in the read cycle and ask in the write cycle.
module hfh_book_tree #(
    localparam int unsigned VENUES = hfh_book_pkg::VENUES
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                     [VENUES-1:0] bid_quoted,  // in the merge cycle
    input  logic                     [VENUES-1:0] ask_quoted,
    input  hfh_book_pkg::venue_row_t              entries,     // merged row, two cycles after
    output hfh_book_pkg::node_t                   bid_best,
    output hfh_book_pkg::node_t                   ask_best
);

  import hfh_book_pkg::*;

  typedef struct packed {
    logic              valid;
    hfh_pkg::price_t   price;
    logic [VENUES-1:0] venues;
  } rank_t;

  typedef logic [NODE_SUM_W-1:0] term_t;

  // Equal prices merge, otherwise the better price passes with its own mask
  function automatic rank_t combine(input rank_t left, input rank_t right, input logic ask);
    logic greater;
    logic same;
    logic left_better;
    logic take_left;
    logic take_right;
    greater = left.price > right.price;
    same = left.price == right.price;
    left_better = ask ? !(greater || same) : greater;
    take_left = left.valid && (!right.valid || left_better || same);
    take_right = right.valid && (!left.valid || !left_better);
    return
    '{
        valid: left.valid || right.valid,
        price: take_left ? left.price : right.price,
        venues: (take_left ? left.venues : '0) | (take_right ? right.venues : '0)
    }
    ;
  endfunction

  logic           [VENUES-1:0] leaf_phase;
  logic           [VENUES-1:0] size_phase;
  logic                        rank_phase;
  logic                        last_phase;
  logic                        hold_phase;
  logic           [VENUES-1:0] bid_quoted_q;
  logic           [VENUES-1:0] ask_quoted_q;
  logic           [VENUES-1:0] ask_quoted_held;
  rank_t          [VENUES-1:0] leaves;
  rank_t          [       3:0] level1;
  rank_t          [       1:0] level2;
  rank_t          [       1:0] level2_q;
  rank_t                       level3;
  hfh_pkg::size_t [VENUES-1:0] sizes_q;
  term_t          [VENUES-1:0] terms;
  term_t                       sum;
  node_t                       best;

  // LEAVES
  // The row register holds an operation in the read and write cycles after its merge. The bid
  // leaves are ranked in the read cycle and the ask leaves in the write cycle. The tree keeps
  // copies of the slot phase, set in write cycles, because one register reached the leaf
  // selects only at the end of a long buffer chain.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leaf_phase <= '1;
      size_phase <= '1;
      rank_phase <= 1'b1;
      last_phase <= 1'b1;
      hold_phase <= 1'b1;
    end else begin
      leaf_phase <= ~leaf_phase;
      size_phase <= ~size_phase;
      rank_phase <= !rank_phase;
      last_phase <= !last_phase;
      hold_phase <= !hold_phase;
    end
  end

  always_ff @(posedge clk) begin
    bid_quoted_q    <= bid_quoted;
    ask_quoted_q    <= ask_quoted;
    ask_quoted_held <= ask_quoted_q;
  end

  for (genvar venue = 0; venue < VENUES; venue++) begin : g_leaf
    assign leaves[venue] = '{
            valid: leaf_phase[venue] ? ask_quoted_held[venue] : bid_quoted_q[venue],
            price: leaf_phase[venue] ? entries[venue].ask.price : entries[venue].bid.price,
            venues: VENUES'(1) << venue
        };
  end

  // FIRST TWO LEVELS
  always_comb begin
    for (int node = 0; node < 4; node++) begin
      level1[node] = combine(leaves[2*node], leaves[2*node+1], rank_phase);
    end
    for (int node = 0; node < 2; node++) begin
      level2[node] = combine(level1[2*node], level1[2*node+1], rank_phase);
    end
  end

  always_ff @(posedge clk) begin
    level2_q <= level2;
  end

  // LAST LEVEL AND SUM
  // One cycle behind the first levels, so the bid finishes in the write cycle and the ask in
  // the next read cycle. The row register has moved on by then, so the sizes of each side are
  // taken into a register of their own in the cycle before.
  assign level3 = combine(level2_q[0], level2_q[1], !last_phase);

  always_ff @(posedge clk) begin
    for (int venue = 0; venue < VENUES; venue++) begin
      sizes_q[venue] <= size_phase[venue] ? entries[venue].ask.size : entries[venue].bid.size;
    end
  end

  for (genvar venue = 0; venue < VENUES; venue++) begin : g_term
    assign terms[venue] = {NODE_SUM_W{level3.venues[venue]}} & term_t'(sizes_q[venue]);
  end

  // One sum of eight terms, so that synthesis builds a carry-save tree with one carry chain
  assign sum = terms[0] + terms[1] + terms[2] + terms[3] + terms[4] + terms[5] + terms[6] +
      terms[7];

  assign best = '{valid: level3.valid, price: level3.price, size: sum, venues: level3.venues};

  // Both results are read in the write cycle after the ask finishes
  always_ff @(posedge clk) begin
    if (hold_phase) begin
      bid_best <= best;
    end
    ask_best <= best;
  end

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n)
      {leaf_phase, size_phase, last_phase, hold_phase} == {(2 * VENUES + 2){rank_phase}})
  else $error("hfh_book_tree: phase copies disagree");
`endif

endmodule
