// Three-level compare tree over the venue sides of one book side, one level per cycle.
module hfh_book_tree #(
    parameter bit ASK = 1'b0,  // 0: highest bid wins, 1: lowest ask wins
    localparam int unsigned VENUES = hfh_book_pkg::VENUES
) (
    input  logic                                  clk,
    input  logic                                  level2_cycle,
    input  logic                     [VENUES-1:0] quoted,        // in the merge cycle
    input  hfh_book_pkg::venue_row_t              entries,       // merged row, one cycle later
    output hfh_book_pkg::node_t                   best
);

  import hfh_book_pkg::node_t;

  // Equal prices merge; otherwise the better price passes with its own size and mask. A side
  // that does not pass adds nothing, so the sum and the mask need no select of their own.
  function automatic node_t combine(input node_t left, input node_t right);
    logic left_better;
    logic same;
    logic take_left;
    logic take_right;
    left_better = ASK ? (left.price < right.price) : (left.price > right.price);
    same = (left.price == right.price);
    take_left = left.valid && (!right.valid || left_better || same);
    take_right = right.valid && (!left.valid || !left_better);
    return
    '{
        valid: left.valid || right.valid,
        price: take_left ? left.price : right.price,
        size: (take_left ? left.size : '0) + (take_right ? right.size : '0),
        venues: (take_left ? left.venues : '0) | (take_right ? right.venues : '0)
    }
    ;
  endfunction

  logic  [VENUES-1:0] quoted_q;
  node_t [VENUES-1:0] leaves;
  node_t [       3:0] level1_q;
  node_t              level3_q;
  node_t [       1:0] left_in;
  node_t [       1:0] right_in;

  // LEAVES
  // Prices and sizes come from the merged row the hazard table already holds for the bank
  // write, so only the quoted bits need a register of their own.
  for (genvar venue = 0; venue < VENUES; venue++) begin : g_leaf
    hfh_pkg::price_t price;
    hfh_pkg::size_t  size;

    assign price = ASK ? entries[venue].ask.price : entries[venue].bid.price;
    assign size = ASK ? entries[venue].ask.size : entries[venue].bid.size;
    assign leaves[venue] = '{
            valid: quoted_q[venue],
            price: price,
            size: hfh_book_pkg::NODE_SUM_W'(size),
            venues: VENUES'(1) << venue
        };
  end

  // LEVELS
  // An operation reaches the tree every other cycle. The first level runs in the cycle after
  // the merge, the second in the cycle after that on two of the first-level combiners, whose
  // registers then hold it, and the third in the next cycle. The registers change every cycle,
  // and the result is taken in the cycle that follows.
  always_comb begin
    for (int node = 0; node < 2; node++) begin
      left_in[node]  = level2_cycle ? level1_q[2*node] : leaves[2*node];
      right_in[node] = level2_cycle ? level1_q[2*node+1] : leaves[2*node+1];
    end
  end

  always_ff @(posedge clk) begin
    quoted_q <= quoted;
    for (int node = 0; node < 2; node++) begin
      level1_q[node] <= combine(left_in[node], right_in[node]);
    end
    for (int node = 2; node < 4; node++) begin
      level1_q[node] <= combine(leaves[2*node], leaves[2*node+1]);
    end
    level3_q <= combine(level1_q[0], level1_q[1]);
  end

  assign best = level3_q;

endmodule
