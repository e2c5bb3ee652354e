// Fine gather of one numeric field, least significant byte first.
module hfh_fld_assemble #(
    parameter int unsigned BYTES = 8,
    parameter int unsigned FINE_W = 2,
    localparam int unsigned RUN_BYTES = BYTES + (1 << FINE_W) - 1
) (
    input  logic [8*RUN_BYTES-1:0] run,
    input  logic [     FINE_W-1:0] fine,
    input  logic [      BYTES-1:0] keep,
    input  logic                   little_endian,
    output logic [    8*BYTES-1:0] value
);

  logic [8*BYTES-1:0] bytes;

  hfh_fld_gather #(
      .ELEMENT_W(8),
      .ELEMENTS (RUN_BYTES),
      .COUNT    (BYTES),
      .SHIFT_W  (FINE_W)
  ) u_fine (
      .source  (run),
      .shift   (fine),
      .elements(bytes)
  );

  // A big-endian field was gathered from its low value byte's far end
  always_comb begin
    for (int unsigned index = 0; index < BYTES; index++) begin
      if (!keep[index]) begin
        value[8*index+:8] = 8'h00;
      end else if (little_endian) begin
        value[8*index+:8] = bytes[8*index+:8];
      end else begin
        value[8*index+:8] = bytes[8*(BYTES-1-index)+:8];
      end
    end
  end

endmodule
