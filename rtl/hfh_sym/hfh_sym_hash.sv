// Bucket index of a ticker key for one of the two cuckoo tables.
module hfh_sym_hash #(
    parameter int unsigned WHICH = 0,
    parameter int unsigned BUCKETS = 1280,
    localparam int unsigned BUCKET_W = (BUCKETS > 1) ? $clog2(BUCKETS) : 1
) (
    input  hfh_pkg::key_t                key,
    output logic          [BUCKET_W-1:0] bucket
);

  import hfh_pkg::*;

  localparam int unsigned HASH_W = 16;
  localparam int unsigned PRODUCT_W = HASH_W + BUCKET_W;

  typedef logic [HASH_W-1:0][KEY_W-1:0] masks_t;

  // These constant functions run during elaboration only, to build MASKS.
  // verilator coverage_off
  // Splitmix64 of the bit number gives a fixed random matrix per table
  function automatic logic [63:0] mix(input logic [63:0] value);
    logic [63:0] state;
    state = value + 64'h9E37_79B9_7F4A_7C15;
    state = (state ^ (state >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    state = (state ^ (state >> 27)) * 64'h94D0_49BB_1331_11EB;
    return state ^ (state >> 31);
  endfunction

  function automatic masks_t make_masks(input int unsigned which);
    masks_t masks;
    for (int unsigned bit_index = 0; bit_index < HASH_W; bit_index++) begin
      masks[bit_index] = mix(64'(which * HASH_W + bit_index));
    end
    return masks;
  endfunction
  // verilator coverage_on

  localparam masks_t MASKS = make_masks(WHICH);

  logic [HASH_W-1:0] hash;

  always_comb begin
    for (int unsigned bit_index = 0; bit_index < HASH_W; bit_index++) begin
      hash[bit_index] = ^(key & MASKS[bit_index]);
    end
  end

  // Scales the hash onto [0, BUCKETS) without a modulo. The product is written as one shifted
  // copy of the hash per set bit of BUCKETS, because synthesis maps a constant multiply to a
  // multiplier array that is far slower than the single add it needs for 1,280 or 160 buckets.
  logic [PRODUCT_W-1:0] product;

  always_comb begin
    product = '0;
    for (int unsigned bit_index = 0; bit_index <= BUCKET_W; bit_index++) begin
      if (BUCKETS[bit_index]) product = product + (PRODUCT_W'(hash) << bit_index);
    end
  end

  assign bucket = BUCKET_W'(product >> HASH_W);

endmodule
