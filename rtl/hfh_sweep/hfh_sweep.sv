// Book initialization walk and stale passes, one step in each slot the book leaves free.
module hfh_sweep #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    parameter type sweep_t = hfh_pkg::sweep_req_t,
    parameter type pass_start_t = hfh_pkg::pass_start_t,
    localparam int unsigned CHANNELS = hfh_pkg::MAX_CHANNELS
) (
    input logic clk,
    input logic rst_n,

    // Steps to the book
    output logic   sweep_valid,
    input  logic   sweep_ready,
    output sweep_t sweep,

    // Pass control with the book
    input  logic           pass_start_valid,
    input  pass_start_t    pass_start,
    output logic           pass_end_valid,
    input  logic           pass_end_ready,
    output hfh_pkg::chan_t pass_end
);

  import hfh_pkg::*;

  localparam inst_t LAST_INSTRUMENT = inst_t'(CFG.instruments - 1);

  logic                 initializing;
  inst_t                pointer;
  inst_t                pointer_next;
  logic                 step;
  logic  [CHANNELS-1:0] sweeping;
  logic  [CHANNELS-1:0] ending;
  // Channels past CFG.channels keep no pass state
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [CHANNELS-1:0] starting;
  logic  [CHANNELS-1:0] finishing;
  logic  [CHANNELS-1:0] end_taken;
  /* verilator lint_on UNUSEDSIGNAL */
  inst_t                start         [CHANNELS];
  chan_t                lowest_ending;
  logic                 end_held;
  chan_t                end_channel;

  // STEP
  assign sweep_valid = initializing || (sweeping != '0);
  assign sweep = '{init: initializing, instrument: pointer, channels: sweeping};
  assign step = sweep_valid && sweep_ready;
  assign pointer_next = (pointer == LAST_INSTRUMENT) ? '0 : pointer + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      initializing <= 1'b1;
      pointer      <= '0;
    end else if (step) begin
      pointer <= pointer_next;
      if (pointer == LAST_INSTRUMENT) begin
        initializing <= 1'b0;
      end
    end
  end

  // PASSES
  // A pass starts at the next step to be issued and ends when the pointer comes back to it,
  // after exactly one step per instrument carrying the channel.
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    if (channel < CFG.channels) begin : g_used
      assign starting[channel] = pass_start_valid && (pass_start.channel == chan_t'(channel));
      assign finishing[channel] = step && sweeping[channel] && (start[channel] == pointer_next);
      assign end_taken[channel] = pass_end_valid && pass_end_ready &&
          (pass_end == chan_t'(channel));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sweeping[channel] <= 1'b0;
          ending[channel]   <= 1'b0;
          start[channel]    <= '0;
        end else begin
          sweeping[channel] <= (sweeping[channel] && !finishing[channel]) || starting[channel];
          ending[channel]   <= (ending[channel] && !end_taken[channel]) || finishing[channel];
          if (starting[channel]) begin
            start[channel] <= step ? pointer_next : pointer;
          end
        end
      end
    end else begin : g_unused
      assign starting[channel]  = 1'b0;
      assign finishing[channel] = 1'b0;
      assign end_taken[channel] = 1'b0;
      assign sweeping[channel]  = 1'b0;
      assign ending[channel]    = 1'b0;
      assign start[channel]     = '0;
    end
  end

  // PASS END
  // The lowest ending channel is offered, and held until taken so the offer stays stable.
  assign pass_end_valid = (ending != '0);

  always_comb begin
    lowest_ending = '0;
    for (int channel = CHANNELS - 1; channel >= 0; channel--) begin
      if (ending[channel]) begin
        lowest_ending = chan_t'(channel);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_held    <= 1'b0;
      end_channel <= '0;
    end else begin
      end_held    <= pass_end_valid && !pass_end_ready;
      end_channel <= pass_end;
    end
  end

  assign pass_end = end_held ? end_channel : lowest_ending;

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n) pass_start_valid |-> !initializing)
  else $error("hfh_sweep: pass start during initialization");
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_start_valid |-> 32'(pass_start.channel) < CFG.channels)
  else $error("hfh_sweep: pass start channel out of range");
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_start_valid |-> !sweeping[pass_start.channel] && !ending[pass_start.channel])
  else $error("hfh_sweep: pass start for a channel still in a pass");
  assert property (@(posedge clk) disable iff (!rst_n) (sweeping & ending) == '0)
  else $error("hfh_sweep: channel both sweeping and ending");
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_valid && !sweep_ready |=> sweep_valid && $stable(
      sweep.instrument
  ) && $stable(
      sweep.init
  ) && (($past(
      sweep.channels
  ) & ~sweep.channels) == '0))
  else $error("hfh_sweep: waiting step changed");
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_end_valid && !pass_end_ready |=> pass_end_valid && $stable(
      pass_end
  ))
  else $error("hfh_sweep: pass end changed while waiting");
`endif

endmodule
