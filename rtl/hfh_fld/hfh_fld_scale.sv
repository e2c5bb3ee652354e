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
  localparam int unsigned TERMS = $countones(FACTOR);
  localparam longint unsigned PRICE_MAX = (64'd1 << PRICE_W) - 1;
  localparam price_t LIMIT = price_t'(PRICE_MAX / longint'(FACTOR));

  price_t terms[TERMS];
  price_t sum;
  price_t carry;
  price_t product;

  // SHIFTED TERMS
  always_comb begin
    int unsigned term_index;
    term_index = 0;
    for (int unsigned bit_index = 0; bit_index < FACTOR_W; bit_index++) begin
      if (FACTOR[bit_index]) begin
        terms[term_index] = price_in << bit_index;
        term_index++;
      end
    end
  end

  // CARRY-SAVE COMPRESSION
  // Only the low 36 bits are kept. A price above LIMIT is flagged instead, so the lost carries
  // never matter.
  always_comb begin
    sum   = terms[0];
    carry = (TERMS > 1) ? terms[TERMS-1] : '0;
    for (int unsigned term_index = 1; term_index + 1 < TERMS; term_index++) begin
      price_t next_carry;
      next_carry = ((sum & carry) | (sum & terms[term_index]) | (carry & terms[term_index])) << 1;
      sum        = sum ^ carry ^ terms[term_index];
      carry      = next_carry;
    end
  end

  // CARRY-PROPAGATE ADD
  assign product      = sum + carry;
  assign price_out    = enable ? product : price_in;
  assign overflow_out = overflow_in || (enable && (price_in > LIMIT));

endmodule
