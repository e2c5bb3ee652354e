// One decimal scaling step on a price kept as a sum and a carry vector.
module hfh_fld_scale #(
    parameter int unsigned FACTOR = 10
) (
    input  logic            enable,
    input  hfh_pkg::price_t sum_in,
    input  hfh_pkg::price_t carry_in,
    output hfh_pkg::price_t sum_out,
    output hfh_pkg::price_t carry_out
);

  import hfh_pkg::*;

  localparam int unsigned FACTOR_W = $clog2(FACTOR + 1);
  localparam int unsigned TERMS = 2 * $countones(FACTOR);
  localparam int unsigned POOL = 3 * TERMS;

  // SHIFTED TERMS AND 3:2 TREE
  // Each step takes the three oldest rows of the pool and appends a sum and a carry, so the rows
  // reduce as a tree. Only the low 36 bits are kept, because the caller flags any price that
  // would not fit.
  price_t pool[POOL];

  always_comb begin
    int unsigned term_index;
    term_index = 0;
    for (int unsigned index = 0; index < POOL; index++) begin
      pool[index] = '0;
    end
    for (int unsigned bit_index = 0; bit_index < FACTOR_W; bit_index++) begin
      if (FACTOR[bit_index]) begin
        pool[term_index]   = sum_in << bit_index;
        pool[term_index+1] = carry_in << bit_index;
        term_index += 2;
      end
    end
    for (int unsigned step = 0; step + 2 < TERMS; step++) begin
      pool[TERMS+2*step] = pool[3*step] ^ pool[3*step+1] ^ pool[3*step+2];
      pool[TERMS+2*step+1] = ((pool[3*step] & pool[3*step+1]) | (pool[3*step] & pool[3*step+2]) |
                              (pool[3*step+1] & pool[3*step+2])) << 1;
    end
  end

  assign sum_out   = enable ? pool[3*TERMS-6] : sum_in;
  assign carry_out = enable ? pool[3*TERMS-5] : carry_in;

endmodule
