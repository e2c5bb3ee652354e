// Coarse gather of one numeric field, in the cycle the message is taken.
module hfh_fld_locate #(
    parameter hfh_fld_pkg::field_e FIELD = hfh_fld_pkg::FIELD_KEY,
    parameter int unsigned BYTES = 8,
    parameter int unsigned FINE_W = 2,
    localparam int unsigned RUN_BYTES = BYTES + (1 << FINE_W) - 1
) (
    input hfh_pkg::template_t templates[hfh_pkg::MAX_TEMPLATES],
    input hfh_pkg::tmpl_t template_id,
    input logic absent,
    input logic order_free,  // follows the template's order
    input logic [hfh_pkg::WINDOW_W-1:0] window,
    input logic [hfh_pkg::WINDOW_BYTES-1:0] nonzero,  // per window byte
    input logic [6:0] window_bytes,
    output logic [8*RUN_BYTES-1:0] run,
    output logic [FINE_W-1:0] fine,  // bytes still to skip
    output logic [BYTES-1:0] keep,  // value bytes in the field
    output logic little_endian,
    output logic high  // a byte above them is nonzero
);

  import hfh_pkg::*;

  localparam int unsigned POSITION_W = $clog2(WINDOW_BYTES);
  localparam int unsigned FIELD_BYTES = 8;

  typedef logic [POSITION_W-1:0] position_t;
  typedef logic [3:0] count_t;

  function automatic count_t wire_bytes(input logic [3:0] bytes);
    return (bytes > 4'd8) ? 4'd8 : bytes;
  endfunction

  // START OF EVERY TEMPLATE
  // A big-endian field is read back from its last byte, so its low value bytes are the last ones.
  // That start is formed for every template ahead of the select, which keeps the adder off the
  // path from the template number.
  typedef struct packed {
    field_t    field;
    position_t start_big;
    logic      little_endian;
  } choice_t;

  choice_t choices[MAX_TEMPLATES];
  choice_t choice;

  always_comb begin
    for (int unsigned index = 0; index < MAX_TEMPLATES; index++) begin
      choices[index].field = hfh_fld_pkg::template_field(templates[index], FIELD);
      choices[index].start_big = choices[index].field.offset[POSITION_W-1:0] +
          position_t'(wire_bytes(choices[index].field.bytes)) - position_t'(BYTES);
      choices[index].little_endian = templates[index].little_endian;
    end
  end

  assign choice = choices[template_id];

  // FIELD BOUNDS
  // Bytes at or past window_bytes read as zero but keep their place in the field.
  logic      [7:0] offset;
  logic      [7:0] room;
  count_t          wire_count;
  logic            present;
  count_t          count;
  count_t          cut;
  position_t       start;

  assign offset = choice.field.offset;
  assign little_endian = choice.little_endian && order_free;
  assign wire_count = absent ? '0 : wire_bytes(choice.field.bytes);
  assign room = 8'(window_bytes) - offset;
  assign present = offset < 8'(window_bytes);
  assign count = !present ? '0 : ((room < 8'(wire_count)) ? room[3:0] : wire_count);
  assign cut = wire_count - count;
  assign start = little_endian ? offset[POSITION_W-1:0] : choice.start_big;
  assign fine = start[FINE_W-1:0];

  always_comb begin
    for (int unsigned index = 0; index < BYTES; index++) begin
      if (little_endian) begin
        keep[index] = 4'(index) < count;
      end else begin
        keep[index] = (4'(index) >= cut) && (4'(index) < wire_count);
      end
    end
  end

  // COARSE RUN
  hfh_fld_gather #(
      .ELEMENT_W(8),
      .ELEMENTS (WINDOW_BYTES),
      .COUNT    (RUN_BYTES),
      .STEP     (1 << FINE_W),
      .SHIFT_W  (POSITION_W - FINE_W)
  ) u_run (
      .source  (window),
      .shift   (start[POSITION_W-1:FINE_W]),
      .elements(run)
  );

  // HIGH BYTES
  // Only the nonzero flags of the bytes above the value are gathered, from the field's first byte.
  if (BYTES < FIELD_BYTES) begin : g_high
    logic [FIELD_BYTES-1:0] flags;
    logic [FIELD_BYTES-1:0] above;

    hfh_fld_gather #(
        .ELEMENT_W(1),
        .ELEMENTS (WINDOW_BYTES),
        .COUNT    (FIELD_BYTES)
    ) u_flags (
        .source  (nonzero),
        .shift   (offset[POSITION_W-1:0]),
        .elements(flags)
    );

    always_comb begin
      for (int unsigned position = 0; position < FIELD_BYTES; position++) begin
        if (little_endian) begin
          above[position] = (4'(position) >= 4'(BYTES)) && (4'(position) < count);
        end else begin
          above[position] = (4'(position + BYTES) < wire_count) && (4'(position) < count);
        end
      end
    end

    assign high = |(flags & above);
  end else begin : g_whole
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_nonzero;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_nonzero = ^nonzero;
    assign high = 1'b0;
  end

endmodule
