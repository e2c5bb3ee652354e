// Length field, end and remainder of a message starting at each lane of one beat.
module hfh_split_scan (
    input  logic                      [hfh_pkg::MRG_DATA_W-1:0] data,
    input  hfh_split_pkg::beat_pos_t                            bytes,
    input  hfh_split_pkg::length_layout_t                       layout,
    output hfh_split_pkg::lane_scan_t [ hfh_split_pkg::LANES-1:0] lanes
);

  import hfh_pkg::*;
  import hfh_split_pkg::*;

  localparam int unsigned FIELD_END_W = 10;

  logic [MRG_DATA_W-1:0] shifted;
  logic [           7:0] offset;
  logic [           3:0] width;
  logic [           7:0] adjust;
  total_t                shortest;

  assign offset   = layout.msg_len.offset;
  assign width    = layout.msg_len.bytes;
  assign adjust   = layout.adjust;
  assign shortest = TOTAL_W'(offset) + TOTAL_W'(width);

  // Lane j then sees its own length field at lanes j and j + 1
  assign shifted  = data >> {offset[LANE_W-1:0], 3'b000};

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [7:0] first_byte;
      logic [7:0] second_byte;
      logic [MSG_LEN_W-1:0] value;
      total_t total;
      logic [FIELD_END_W-1:0] field_end;
      beat_pos_t room;

      // FIELD VALUE
      first_byte = shifted[8*lane+:8];
      second_byte = (lane + 1 < LANES) ? shifted[8*((lane+1)%LANES)+:8] : 8'h00;
      unique case (width)
        4'd0: value = '0;
        4'd1: value = {8'h00, first_byte};
        default: value = layout.little_endian ? {second_byte, first_byte} : {first_byte, second_byte};
      endcase
      total = TOTAL_W'(value) + TOTAL_W'(adjust);
      field_end = FIELD_END_W'(lane) + FIELD_END_W'(offset) + FIELD_END_W'(width);

      // END OF MESSAGE
      room = bytes - BEAT_POS_W'(lane);
      lanes[lane].field_in = (width == '0) || (field_end <= FIELD_END_W'(bytes));
      lanes[lane].bad = (width > 4'd2) || (lanes[lane].field_in &&
          ((total == '0) || ((width != '0) && (total < shortest))));
      lanes[lane].ends = (BEAT_POS_W'(lane) < bytes) && (total <= TOTAL_W'(room));
      lanes[lane].end_pos = BEAT_POS_W'(lane) + total[BEAT_POS_W-1:0];
      lanes[lane].rest = TOTAL_W'(lane) + total - TOTAL_W'(LANES);
      lanes[lane].window_bytes = (total >= TOTAL_W'(WINDOW_BYTES)) ?
          WINDOW_POS_W'(WINDOW_BYTES) : total[WINDOW_POS_W-1:0];
    end
  end

endmodule
