// Message windows per source, filled from framer steps by byte rotation and lane masks.
module hfh_split_pack (
    input logic clk,
    input logic rst_n,

    // Window fetch for the step the framer takes in this cycle
    input logic                               fetch,
    input logic [hfh_split_pkg::SOURCE_W-1:0] fetch_source,

    input logic                       step_valid,
    input hfh_split_pkg::place_t      step,
    input hfh_split_pkg::window_pos_t window_bytes, // of the message ending here

    output logic [hfh_pkg::WINDOW_W-1:0] window
);

  import hfh_pkg::*;
  import hfh_split_pkg::*;

  localparam int unsigned MASK_POS_W = WINDOW_POS_W + 1;

  logic  [    WINDOW_W-1:0] fetched;
  logic  [    WINDOW_W-1:0] written;
  logic  [    WINDOW_W-1:0] stored;
  logic  [    WINDOW_W-1:0] previous;
  logic  [    SOURCE_W-1:0] written_source;
  logic                     written_valid;
  logic                     store;
  logic  [  MRG_DATA_W-1:0] head_rotated;
  logic  [  MRG_DATA_W-1:0] tail_rotated;
  logic  [WINDOW_BYTES-1:0] head_mask;
  logic  [    WINDOW_W-1:0] merged;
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
  // Stored windows are never cleared. Bytes a message has not written yet hold whatever the
  // source's earlier messages left, and the window is cut to the message length on the way out.
  always_comb begin
    for (int index = 0; index < WINDOW_BYTES; index++) begin
      head_mask[index] = step.head_en && (MASK_POS_W'(index) >= MASK_POS_W'(step.head_offset)) &&
          (MASK_POS_W'(index) < head_end);
      merged[8*index+:8] = head_mask[index] ? head_rotated[8*(index%LANES)+:8] :
          previous[8*index+:8];
      window[8*index+:8] = (WINDOW_POS_W'(index) < window_bytes) ? merged[8*index+:8] : 8'h00;
    end
  end

  // WINDOW REGISTER FILE
  // A new message that starts in the beat takes the low lanes, and the rest of the word stays.
  assign store = step_valid && (step.head_en || step.tail_en);
  assign stored = {
    merged[WINDOW_W-1:MRG_DATA_W], step.tail_en ? tail_rotated : merged[MRG_DATA_W-1:0]
  };

  hfh_ram_rf #(
      .DEPTH(SOURCES),
      .WIDTH(WINDOW_W)
  ) u_windows (
      .write_clk (clk),
      .write     (store),
      .write_addr(step.source),
      .wdata     (stored),
      .read_clk  (clk),
      .read      (fetch),
      .read_addr (fetch_source),
      .rdata     (fetched)
  );

  // Back-to-back steps of one source: the fetch was made on the edge that wrote the word and
  // returned the old one, so the window comes from the copy of the last write instead.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_valid  <= 1'b0;
      written_source <= '0;
    end else begin
      written_valid  <= store;
      written_source <= step.source;
    end
  end

  always_ff @(posedge clk) begin
    if (store) begin
      written <= stored;
    end
  end

  assign previous = (written_valid && written_source == step.source) ? written : fetched;

endmodule
