// Channel flags of one venue entry's owner, looked up by the channel it holds.
module hfh_book_owner #(
    localparam int unsigned CHANNELS = hfh_pkg::MAX_CHANNELS,
    localparam int unsigned GROUP_W  = hfh_pkg::CHAN_W / 2,
    localparam int unsigned GROUPS   = 2 ** GROUP_W
) (
    input  hfh_pkg::chan_t                channel,
    input  logic           [CHANNELS-1:0] epoch,
    input  logic           [CHANNELS-1:0] merge_stale,
    input  logic           [CHANNELS-1:0] sweep_channels,
    output logic                          owner_epoch,
    output logic                          owner_merge,
    output logic                          owner_sweep
);

  logic [GROUPS-1:0] low_hot;
  logic [GROUPS-1:0] high_hot;

  // The channel is decoded in two halves, and each flag is selected within its group and then
  // across the groups. One decode of all channels per venue came out about twice as large.
  function automatic logic select(input logic [CHANNELS-1:0] flags, input logic [GROUPS-1:0] low,
                                  input logic [GROUPS-1:0] high);
    logic [GROUPS-1:0] group;
    for (int index = 0; index < GROUPS; index++) begin
      group[index] = |(low & flags[GROUPS*index+:GROUPS]);
    end
    return |(high & group);
  endfunction

  always_comb begin
    for (int index = 0; index < GROUPS; index++) begin
      low_hot[index]  = (channel[GROUP_W-1:0] == GROUP_W'(index));
      high_hot[index] = (channel[2*GROUP_W-1:GROUP_W] == GROUP_W'(index));
    end
  end

  assign owner_epoch = select(epoch, low_hot, high_hot);
  assign owner_merge = select(merge_stale, low_hot, high_hot);
  assign owner_sweep = select(sweep_channels, low_hot, high_hot);

endmodule
