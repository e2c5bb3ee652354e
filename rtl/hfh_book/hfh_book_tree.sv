// Three-level compare tree over the venue sides of one book side, one level per cycle.
module hfh_book_tree #(
    parameter bit ASK = 1'b0,  // 0: highest bid wins, 1: lowest ask wins
    localparam int unsigned VENUES = hfh_book_pkg::VENUES
) (
    input  logic                             clk,
    input  hfh_book_pkg::node_t [VENUES-1:0] leaves,
    output hfh_book_pkg::node_t              best
);

  import hfh_book_pkg::node_t;

  // Equal prices merge; otherwise the better price passes with its own size and mask
  function automatic node_t combine(input node_t left, input node_t right);
    logic left_better;
    if (!left.valid) return right;
    if (!right.valid) return left;
    if (left.price == right.price) begin
      return
      '{
          valid: 1'b1,
          price: left.price,
          size: left.size + right.size,
          venues: left.venues | right.venues
      }
      ;
    end
    left_better = ASK ? (left.price < right.price) : (left.price > right.price);
    return left_better ? left : right;
  endfunction

  node_t [VENUES-1:0] leaf_q;
  node_t [       3:0] level1_q;
  node_t [       1:0] level2_q;
  node_t              level3_q;

  // The levels run every cycle; an operation's result is taken three cycles after its leaves.
  always_ff @(posedge clk) begin
    leaf_q <= leaves;
    for (int node = 0; node < 4; node++) begin
      level1_q[node] <= combine(leaf_q[2*node], leaf_q[2*node+1]);
    end
    for (int node = 0; node < 2; node++) begin
      level2_q[node] <= combine(level1_q[2*node], level1_q[2*node+1]);
    end
    level3_q <= combine(level2_q[0], level2_q[1]);
  end

  assign best = level3_q;

endmodule
