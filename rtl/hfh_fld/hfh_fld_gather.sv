// A run of elements from a wider vector, taken from a start position and wrapping past the last.
module hfh_fld_gather #(
    parameter int unsigned ELEMENT_W = 8,
    parameter int unsigned ELEMENTS = hfh_pkg::WINDOW_BYTES,
    parameter int unsigned COUNT = 8,
    parameter int unsigned STEP = 1,  // elements per unit of shift
    parameter int unsigned SHIFT_W = $clog2(ELEMENTS)
) (
    input  logic [ELEMENTS*ELEMENT_W-1:0] source,
    input  logic [           SHIFT_W-1:0] shift,
    output logic [   COUNT*ELEMENT_W-1:0] elements
);

  localparam int unsigned WIDTH = ELEMENTS * ELEMENT_W;

  logic [WIDTH-1:0] rotated;

  // ROTATION
  // The largest step goes first, so each later step only carries the elements still needed and
  // synthesis keeps a small part of a full rotator.
  always_comb begin
    rotated = source;
    for (int level = SHIFT_W - 1; level >= 0; level--) begin
      if (shift[level]) begin
        rotated = WIDTH'({rotated, rotated} >> (ELEMENT_W * STEP << level));
      end
    end
  end

  assign elements = rotated[COUNT*ELEMENT_W-1:0];

endmodule
