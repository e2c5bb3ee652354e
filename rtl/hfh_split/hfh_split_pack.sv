// Message windows per source, filled from framer steps by byte rotation and lane masks.
module hfh_split_pack (
    input logic clk,

    input logic                  step_valid,
    input hfh_split_pkg::place_t step,

    output logic [hfh_pkg::WINDOW_W-1:0] window  // message ending with this step
);

  import hfh_pkg::*;
  import hfh_split_pkg::*;

  localparam int unsigned MASK_POS_W = WINDOW_POS_W + 1;

  logic  [    WINDOW_W-1:0] windows      [SOURCES];
  logic  [  MRG_DATA_W-1:0] head_rotated;
  logic  [  MRG_DATA_W-1:0] tail_rotated;
  logic  [WINDOW_BYTES-1:0] head_mask;
  logic  [WINDOW_BYTES-1:0] tail_mask;
  logic  [    WINDOW_W-1:0] merged;
  logic  [    WINDOW_W-1:0] started;
  lane_t                    head_amount;
  lane_t                    tail_amount;
  logic  [  MASK_POS_W-1:0] head_end;

  // Beat byte j lands on lane (j + amount) mod 16
  function automatic logic [MRG_DATA_W-1:0] rotate(input logic [MRG_DATA_W-1:0] data,
                                                   input lane_t amount);
    logic [2*MRG_DATA_W-1:0] doubled;
    doubled = {data, data};
    return doubled[8*(LANES-32'(amount))+:MRG_DATA_W];
  endfunction

  // ROTATION
  assign head_amount  = lane_t'(step.head_offset) - step.head_lane;
  assign tail_amount  = lane_t'(0) - step.tail_lane;
  assign head_rotated = rotate(step.data, head_amount);
  assign tail_rotated = rotate(step.data, tail_amount);
  assign head_end     = MASK_POS_W'(step.head_offset) + MASK_POS_W'(step.head_bytes);

  // MASKS AND MERGE
  always_comb begin
    for (int index = 0; index < WINDOW_BYTES; index++) begin
      head_mask[index] = step.head_en && (MASK_POS_W'(index) >= MASK_POS_W'(step.head_offset)) &&
          (MASK_POS_W'(index) < head_end);
      tail_mask[index] = step.tail_en && (MASK_POS_W'(index) < MASK_POS_W'(step.tail_bytes));
      merged[8*index+:8] = head_mask[index] ? head_rotated[8*(index%LANES)+:8] :
          (step.head_first ? 8'h00 : windows[step.source][8*index+:8]);
      started[8*index+:8] = tail_mask[index] ? tail_rotated[8*(index%LANES)+:8] : 8'h00;
    end
  end

  assign window = merged;

  // WINDOW REGISTERS
  // Contents are not reset because the first step of every message clears them.
  always_ff @(posedge clk) begin
    if (step_valid && (step.head_en || step.tail_en)) begin
      windows[step.source] <= step.tail_en ? started : merged;
    end
  end

endmodule
