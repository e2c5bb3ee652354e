// Up to eight bytes of a message window starting at a field's offset.
module hfh_fld_gather (
    input  logic [hfh_pkg::WINDOW_W-1:0] window,
    input  hfh_pkg::field_t              field,
    output logic [                 63:0] bytes
);

  localparam int unsigned FIELD_BYTES = 8;

  logic [hfh_pkg::WINDOW_W-1:0] shifted;

  // Bytes past the window shift in as zero, and so do bytes past the field's count
  assign shifted = window >> {field.offset, 3'b000};

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < FIELD_BYTES; byte_index++) begin
      bytes[8*byte_index+:8] = (4'(byte_index) < field.bytes) ? shifted[8*byte_index+:8] : 8'h00;
    end
  end

endmodule
