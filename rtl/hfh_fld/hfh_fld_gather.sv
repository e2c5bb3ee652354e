// Up to eight bytes of a message window starting at a field's offset.
module hfh_fld_gather #(
    parameter int unsigned BYTES = 8
) (
    input  logic            [hfh_pkg::WINDOW_W-1:0] window,
    input  hfh_pkg::field_t                         field,
    output logic            [          8*BYTES-1:0] bytes
);

  import hfh_pkg::*;

  localparam int unsigned LEVELS = $clog2(WINDOW_BYTES);

  logic [WINDOW_W-1:0] shifted;

  // BYTE SHIFT
  // The largest step goes first, so each later step only carries the bytes still needed and
  // synthesis keeps about a sixth of a full 512-bit shifter. Offset bits above the window are not
  // looked at, because the caller clips the byte count of such a field to zero.
  always_comb begin
    shifted = window;
    for (int level = LEVELS - 1; level >= 0; level--) begin
      if (field.offset[level]) begin
        shifted = shifted >> (8 << level);
      end
    end
  end

  // Bytes past the field's count read as zero
  always_comb begin
    for (int unsigned byte_index = 0; byte_index < BYTES; byte_index++) begin
      bytes[8*byte_index+:8] = (4'(byte_index) < field.bytes) ? shifted[8*byte_index+:8] : 8'h00;
    end
  end

endmodule
