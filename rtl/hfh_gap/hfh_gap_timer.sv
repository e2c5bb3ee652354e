// Per-channel wait timers against a free-running cycle count, and the declare command.
module hfh_gap_timer #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    parameter type declare_cmd_t = hfh_pkg::declare_cmd_t
) (
    input logic clk,
    input logic rst_n,

    input logic hole_arms,  // a hole event starts the channel's window
    input logic hole_stops,  // a hole event ends the channel's hole
    input logic [hfh_pkg::clog2_min1(CFG.channels)-1:0] hole_channel_id,
    input logic [15:0] hole_window,  // wait window of that channel
    input hfh_pkg::hole_id_t hole_id,  // the hole an arming event opens

    input  logic         declare_room,
    output logic         declare_cmd_valid,
    input  logic         declare_cmd_ready,
    output declare_cmd_t declare_cmd
);

  import hfh_pkg::*;

  localparam int unsigned CHANNELS = CFG.channels;
  localparam int unsigned CHAN_IDX_W = clog2_min1(CHANNELS);

  typedef logic [15:0] tick_t;

  tick_t                  tick_next;  // current cycle plus one
  tick_t                  deadline                                      [CHANNELS];
  hole_id_t               armed_hole                                    [CHANNELS];
  logic  [  CHANNELS-1:0] armed;
  logic  [  CHANNELS-1:0] due;
  logic  [  CHANNELS-1:0] hit;
  logic  [  CHANNELS-1:0] ready_now;  // may be offered at the next edge
  logic                   hole_short;  // window of 0 or 1
  logic  [CHAN_IDX_W-1:0] hole_channel;
  logic  [CHAN_IDX_W-1:0] rotate;
  logic  [CHAN_IDX_W-1:0] pick;
  logic                   any_ready;
  logic                   taken;
  logic                   load;
  logic  [CHAN_IDX_W-1:0] offer_channel;

  assign hole_channel = hole_channel_id;
  assign hole_short   = (hole_window <= 16'd1);

  // EXPIRY
  // A channel armed in cycle t0 hits in cycle t0 + W - 1, so its command is offered from t0 + W.
  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      hit[channel] = armed[channel] && (deadline[channel] == tick_next);
      ready_now[channel] = due[channel] || hit[channel];
    end
    if (hole_arms) begin
      ready_now[hole_channel] = hole_short;
    end else if (hole_stops) begin
      ready_now[hole_channel] = 1'b0;
    end
  end

  // Ready channels are offered in channel order from a start that moves past each one offered
  always_comb begin
    logic found;
    found = 1'b0;
    pick  = rotate;
    for (int offset = 0; offset < CHANNELS; offset++) begin
      if (!found && ready_now[CHAN_IDX_W'(unsigned'(int'(rotate) + offset))]) begin
        found = 1'b1;
        pick  = CHAN_IDX_W'(unsigned'(int'(rotate) + offset));
      end
    end
    any_ready = found;
  end

  assign taken = declare_cmd_valid && declare_cmd_ready;
  assign load  = (!declare_cmd_valid || taken) && any_ready && declare_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_next <= 16'd1;
      armed     <= '0;
      due       <= '0;
    end else begin
      tick_next <= tick_next + 1'b1;
      due       <= ready_now;
      armed     <= armed & ~hit;
      if (hole_arms) begin
        armed[hole_channel] <= !hole_short;
      end else if (hole_stops) begin
        armed[hole_channel] <= 1'b0;
      end
      if (load) begin
        due[pick] <= 1'b0;
      end
    end
  end

  // Deadlines and hole names are reloaded on every arm, so they need no reset
  always_ff @(posedge clk) begin
    if (hole_arms) begin
      deadline[hole_channel]   <= tick_next - 1'b1 + hole_window;
      armed_hole[hole_channel] <= hole_id;
    end
  end

  // COMMAND
  // An offer is withdrawn when a hole event ends or restarts the offered channel's hole, so it
  // can never declare a newer hole early.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      declare_cmd_valid <= 1'b0;
      offer_channel     <= '0;
      rotate            <= '0;
    end else if (load) begin
      declare_cmd_valid <= 1'b1;
      offer_channel     <= pick;
      rotate            <= pick + 1'b1;
    end else if (taken) begin
      declare_cmd_valid <= 1'b0;
    end else if ((hole_arms || hole_stops) && hole_channel == offer_channel) begin
      declare_cmd_valid <= 1'b0;
    end
  end

  assign declare_cmd.channel = chan_t'(offer_channel);
  assign declare_cmd.hole_id = armed_hole[offer_channel];

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n) (armed & due) == '0)
  else $error("hfh_gap_timer: channel both armed and due");
  assert property (@(posedge clk) disable iff (!rst_n)
      declare_cmd_valid && !declare_cmd_ready |=> declare_cmd_valid && $stable(
      declare_cmd
  ) || !declare_cmd_valid)
  else $error("hfh_gap_timer: offered channel changed");
  assert property (@(posedge clk) disable iff (!rst_n)
      declare_cmd_valid |-> !due[offer_channel] && !armed[offer_channel])
  else $error("hfh_gap_timer: offered channel still timed");
`endif

endmodule
