// Lowest set bit of a vector, found by a tree of pairs.
module hfh_gap_first #(
    parameter  int unsigned WIDTH   = 64,
    localparam int unsigned INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic [  WIDTH-1:0] bits,
    output logic               any,
    output logic [INDEX_W-1:0] index
);

  localparam int unsigned SIZE = 1 << INDEX_W;

  logic [   SIZE-1:0] padded;
  logic [   SIZE-1:0] node_any  [INDEX_W+1];
  logic [INDEX_W-1:0] node_index[INDEX_W+1][SIZE];

  assign padded = SIZE'(bits);

  // Each level halves the candidates, and the left one wins a pair
  always_comb begin
    for (int level = 0; level <= INDEX_W; level++) begin
      node_any[level] = '0;
      for (int node = 0; node < SIZE; node++) begin
        node_index[level][node] = '0;
      end
    end
    node_any[0] = padded;

    for (int level = 0; level < INDEX_W; level++) begin
      for (int node = 0; node < (SIZE >> (level + 1)); node++) begin
        node_any[level+1][node] = node_any[level][2*node] || node_any[level][2*node+1];
        if (node_any[level][2*node]) begin
          node_index[level+1][node] = node_index[level][2*node];
        end else begin
          node_index[level+1][node] = node_index[level][2*node+1] | INDEX_W'(1 << level);
        end
      end
    end
  end

  assign any   = node_any[INDEX_W][0];
  assign index = node_index[INDEX_W][0];

endmodule
