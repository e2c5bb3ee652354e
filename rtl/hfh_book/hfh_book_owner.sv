// Channel flags of the owner of each venue entry, looked up by the channel the entry holds.
module hfh_book_owner #(
    localparam int unsigned VENUES   = hfh_book_pkg::VENUES,
    localparam int unsigned CHANNELS = hfh_pkg::MAX_CHANNELS,
    localparam int unsigned GROUP_W  = hfh_pkg::CHAN_W / 2,
    localparam int unsigned GROUPS   = 2 ** GROUP_W
) (
    input  hfh_pkg::chan_t [  VENUES-1:0] channels,
    input  logic           [CHANNELS-1:0] epoch,
    input  logic           [CHANNELS-1:0] merge_stale,
    input  logic           [CHANNELS-1:0] sweep_channels,
    output logic           [  VENUES-1:0] owner_epoch,
    output logic           [  VENUES-1:0] owner_merge,
    output logic           [  VENUES-1:0] owner_sweep
);

  // Each channel is decoded in two halves, and each flag is selected within its group and then
  // across the groups. A full decode per venue came out about twice as large. The lookups of
  // all venues sit in one module, so that synthesis keeps them apart from the merge logic,
  // which it otherwise folds them into.
  function automatic logic select(input logic [CHANNELS-1:0] flags, input logic [GROUPS-1:0] low,
                                  input logic [GROUPS-1:0] high);
    logic [GROUPS-1:0] group;
    for (int index = 0; index < GROUPS; index++) begin
      group[index] = |(low & flags[GROUPS*index+:GROUPS]);
    end
    return |(high & group);
  endfunction

  for (genvar venue = 0; venue < VENUES; venue++) begin : g_venue
    logic [GROUPS-1:0] low_hot;
    logic [GROUPS-1:0] high_hot;

    always_comb begin
      for (int index = 0; index < GROUPS; index++) begin
        low_hot[index]  = (channels[venue][GROUP_W-1:0] == GROUP_W'(index));
        high_hot[index] = (channels[venue][2*GROUP_W-1:GROUP_W] == GROUP_W'(index));
      end
    end

    assign owner_epoch[venue] = select(epoch, low_hot, high_hot);
    assign owner_merge[venue] = select(merge_stale, low_hot, high_hot);
    assign owner_sweep[venue] = select(sweep_channels, low_hot, high_hot);
  end

endmodule
