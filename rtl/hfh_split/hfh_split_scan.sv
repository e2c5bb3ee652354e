// Length field and end of a message starting at each lane of one beat.
module hfh_split_scan (
    input  logic                          [ hfh_pkg::MRG_DATA_W-1:0] data,
    input  hfh_split_pkg::beat_pos_t                                 bytes,
    // The field offset comes resolved in value_lane
    /* verilator lint_off UNUSEDSIGNAL */
    input  hfh_split_pkg::length_layout_t                            layout,
    /* verilator lint_on UNUSEDSIGNAL */
    input  hfh_split_pkg::lane_t                                     value_lane,
    output hfh_split_pkg::lane_scan_t     [hfh_split_pkg::LANES-1:0] lanes
);

  import hfh_pkg::*;
  import hfh_split_pkg::*;

  localparam int unsigned SPARE_W = 11;
  localparam int unsigned END_W = LANE_W + 2;

  logic        [MRG_DATA_W-1:0] shifted;
  logic        [           8:0] least;
  logic signed [   SPARE_W-1:0] spare;

  // Lane j then sees the two low-order bytes of its own length field at lanes j and j + 1
  assign shifted = data >> {value_lane, 3'b000};

  // SHARED BOUNDS
  // A zero length is caught with the short ones by comparing against at least one byte.
  assign least   = (layout.shortest == '0) ? 9'd1 : layout.shortest;
  assign spare   = SPARE_W'(bytes) - SPARE_W'(layout.shortest);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [7:0] first_byte;
      logic [7:0] second_byte;
      length_t value;
      length_t total;
      logic [END_W-1:0] end_pos;

      // FIELD VALUE
      first_byte  = shifted[8*lane+:8];
      second_byte = (lane + 1 < LANES) ? shifted[8*((lane+1)%LANES)+:8] : 8'h00;
      if (layout.width == 4'd0) begin
        value = '0;
      end else if (layout.width == 4'd1) begin
        value = {8'h00, first_byte};
      end else if (layout.little_endian) begin
        value = {second_byte, first_byte};
      end else begin
        value = {first_byte, second_byte};
      end
      total = value + length_t'(layout.adjust);

      // END OF MESSAGE
      end_pos = END_W'(total[LANE_W:0]) + END_W'(lane);
      lanes[lane].field_in = (layout.width == '0) || (spare >= SPARE_W'(lane));
      lanes[lane].bad = lanes[lane].field_in && (total[MSG_LEN_W-1:9] == '0) &&
          (total[8:0] < least);
      lanes[lane].ends = (BEAT_POS_W'(lane) < bytes) && (total[MSG_LEN_W-1:LANE_W+1] == '0) &&
          (end_pos <= END_W'(bytes));
      lanes[lane].end_pos = end_pos[BEAT_POS_W-1:0];
      lanes[lane].total = total;
    end
  end

endmodule
