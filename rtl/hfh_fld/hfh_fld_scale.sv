// One decimal scaling stage: multiplies a 36-bit price by a fixed power of ten when enabled.
module hfh_fld_scale #(
    parameter int unsigned FACTOR = 10
) (
    input  logic            enable,
    input  hfh_pkg::price_t price_in,
    input  logic            overflow_in,
    output hfh_pkg::price_t price_out,
    output logic            overflow_out
);

  import hfh_pkg::*;

  localparam int unsigned FACTOR_W = $clog2(FACTOR + 1);
  localparam longint unsigned PRICE_MAX = (64'd1 << PRICE_W) - 1;
  localparam price_t LIMIT = price_t'(PRICE_MAX / longint'(FACTOR));

  price_t product;

  // SHIFT AND ADD
  // Only the low 36 bits are summed. Anything above LIMIT is flagged instead.
  always_comb begin
    product = '0;
    for (int unsigned bit_index = 0; bit_index < FACTOR_W; bit_index++) begin
      if (FACTOR[bit_index]) begin
        product = product + (price_in << bit_index);
      end
    end
  end

  assign price_out    = enable ? product : price_in;
  assign overflow_out = overflow_in || (enable && (price_in > LIMIT));

endmodule
