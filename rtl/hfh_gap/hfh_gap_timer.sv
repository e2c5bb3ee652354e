// Per-channel wait timers, scanned from a register file, and the declare command.
module hfh_gap_timer #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    parameter type declare_cmd_t = hfh_pkg::declare_cmd_t
) (
    input logic clk,
    input logic rst_n,

    input logic hole_arms,  // a hole event starts the channel's window
    input logic hole_stops,  // a hole event ends the channel's hole
    input logic [hfh_pkg::clog2_min1(CFG.channels)-1:0] hole_channel_id,
    input logic hole_short,  // that channel's window is 0 or 1
    input logic hole_two,  // that channel's window is 2
    input hfh_pkg::hole_id_t hole_id,  // the hole an arming event opens
    input logic [15:0] window_late,  // window of the channel armed in the cycle before

    input  logic         declare_room,
    output logic         declare_cmd_valid,
    input  logic         declare_cmd_ready,
    output declare_cmd_t declare_cmd
);

  import hfh_pkg::*;

  localparam int unsigned CHANNELS = CFG.channels;
  localparam int unsigned CHAN_IDX_W = clog2_min1(CHANNELS);

  typedef logic [16:0] tick_t;  // one bit wider than a window, for the sign of the compare

  tick_t                     tick;  // current cycle
  tick_t                     tick_ahead;  // current cycle plus two
  logic     [  CHANNELS-1:0] armed_next;
  hole_id_t                  stored_hole;  // read for the offered channel
  logic                      offer_fresh;  // offered in its arm cycle, before its name is stored
  hole_id_t                  fresh_hole;
  logic     [  CHANNELS-1:0] armed;
  logic     [  CHANNELS-1:0] due;
  logic     [  CHANNELS-1:0] timed;  // due from earlier cycles or hit by the scan
  logic     [  CHANNELS-1:0] ready_now;  // timed, with this cycle's hole event applied
  logic     [CHAN_IDX_W-1:0] hole_channel;
  logic                      late;  // deadline of last cycle's arm is written this cycle
  logic     [CHAN_IDX_W-1:0] late_channel;
  tick_t                     late_base;  // cycle of that arm
  logic                      late_kept;  // no hole event of the channel in this cycle
  logic                      late_soon;  // window of 3 or less
  logic                      deadline_write;
  logic     [CHAN_IDX_W-1:0] scan_channel;  // deadline read this cycle
  logic     [CHAN_IDX_W-1:0] scan_seen;  // deadline returned this cycle
  logic                      scan_fresh;  // not written in the cycle of its read
  tick_t                     scan_deadline;
  // Only the sign of the difference is used
  /* verilator lint_off UNUSEDSIGNAL */
  tick_t                     scan_left;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      hit_set;
  logic                      hit_valid;
  logic     [CHAN_IDX_W-1:0] hit_channel;
  logic                      hit;  // the scan found an armed channel past its deadline
  logic     [  CHANNELS-1:0] after_last;  // channels after the last one offered
  logic     [  CHANNELS-1:0] timed_after;
  logic     [CHAN_IDX_W-1:0] pick;
  logic                      any_ready;
  logic                      after_any;
  logic     [CHAN_IDX_W-1:0] pick_after;
  logic     [CHAN_IDX_W-1:0] pick_any;
  logic                      taken;
  logic                      load;
  logic                      pick_blocked;  // this cycle's hole event changes the picked channel
  logic                      short_now;  // a window of 0 or 1 starts
  logic     [CHAN_IDX_W-1:0] offer_pick;
  logic     [CHAN_IDX_W-1:0] offer_channel;

  assign hole_channel = hole_channel_id;

  // LATE DEADLINE
  // The window comes from the configuration register file a cycle after the arm. Windows of 0,
  // 1 and 2 are known from flags in the arm cycle. A window of 3 is made due in the cycle it is
  // read, and one read as 2 or less can only follow a flag that was not yet written, so it is
  // made due at once too.
  assign late_kept = late && !((hole_arms || hole_stops) && hole_channel == late_channel);
  assign late_soon = (window_late <= 16'd3);
  assign deadline_write = late_kept && !late_soon;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late <= 1'b0;
    end else begin
      late <= hole_arms && !hole_short && !hole_two;
    end
  end

  always_ff @(posedge clk) begin
    if (hole_arms) begin
      late_channel <= hole_channel;
      late_base    <= tick;
    end
  end

  // DEADLINE SCAN
  // Deadlines sit in a register file that is read for one channel a cycle in turn. A channel armed
  // in cycle t0 is hit no earlier than cycle t0 + W - 1, so its command is offered from t0 + W,
  // and at the latest one full scan later. A read in the cycle its channel is written returns
  // either word, so its result is dropped and the channel waits for the next visit.
  hfh_ram_rf #(
      .DEPTH(CHANNELS),
      .WIDTH($bits(tick_t))
  ) u_deadlines (
      .write_clk (clk),
      .write     (deadline_write),
      .write_addr(late_channel),
      .wdata     (late_base + tick_t'(window_late)),
      .read_clk  (clk),
      .read      (1'b1),
      .read_addr (scan_channel),
      .rdata     (scan_deadline)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_channel <= '0;
      scan_seen    <= '0;
      scan_fresh   <= 1'b0;
    end else begin
      scan_channel <= (32'(scan_channel) == CHANNELS - 1) ? '0 : scan_channel + 1'b1;
      scan_seen    <= scan_channel;
      scan_fresh   <= !(deadline_write && late_channel == scan_channel);
    end
  end

  // The compare is registered before it reaches the offer search. A channel armed in the compare
  // cycle was clear in it, and one stopped by then is clear when the hit is used.
  assign scan_left = tick_ahead - scan_deadline;
  assign hit_set   = scan_fresh && armed[scan_seen] && !scan_left[$bits(tick_t)-1];
  assign hit       = hit_valid && armed[hit_channel];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_valid   <= 1'b0;
      hit_channel <= '0;
    end else begin
      hit_valid   <= hit_set;
      hit_channel <= scan_seen;
    end
  end

  // EXPIRY
  always_comb begin
    armed_next = armed;
    if (hit) begin
      armed_next[hit_channel] = 1'b0;
    end
    if (late_kept) begin
      armed_next[late_channel] = !late_soon;
    end
    if (hole_arms || hole_stops) begin
      armed_next[hole_channel] = 1'b0;
    end
  end

  always_comb begin
    timed = due;
    if (hit) begin
      timed[hit_channel] = 1'b1;
    end
    ready_now = timed;
    if (late_kept && late_soon) begin
      ready_now[late_channel] = 1'b1;
    end
    if (hole_arms) begin
      ready_now[hole_channel] = hole_short || hole_two;
    end else if (hole_stops) begin
      ready_now[hole_channel] = 1'b0;
    end
  end

  // Timed channels are offered in channel order from a start that moves past each one offered.
  // The hole event of the cycle stays out of the search to keep it short. It only holds back a
  // pick of its own channel, and a window of 0 or 1 is offered directly when nothing else is.
  hfh_gap_first #(
      .WIDTH(CHANNELS)
  ) u_first_after (
      .bits (timed_after),
      .any  (after_any),
      .index(pick_after)
  );

  hfh_gap_first #(
      .WIDTH(CHANNELS)
  ) u_first_any (
      .bits (timed),
      .any  (any_ready),
      .index(pick_any)
  );

  assign timed_after = timed & after_last;
  assign pick = after_any ? pick_after : pick_any;

  assign taken = declare_cmd_valid && declare_cmd_ready;
  assign pick_blocked = (hole_arms || hole_stops) && (pick == hole_channel);
  assign short_now = hole_arms && hole_short;
  assign offer_pick = (any_ready && !pick_blocked) ? pick : hole_channel;
  assign load = (!declare_cmd_valid || taken) && declare_room &&
      ((any_ready && !pick_blocked) || short_now);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick       <= '0;
      tick_ahead <= tick_t'(2);
      armed      <= '0;
      due        <= '0;
    end else begin
      tick       <= tick + 1'b1;
      tick_ahead <= tick_ahead + 1'b1;
      due        <= ready_now;
      armed      <= armed_next;
      if (load) begin
        due[offer_pick] <= 1'b0;
      end
    end
  end

  // Hole names sit in a register file, read when a channel is loaded into the offer. The offer's
  // read data stays put until the next load, and an arm of the offered channel withdraws it.
  hfh_ram_rf #(
      .DEPTH(CHANNELS),
      .WIDTH(HOLE_ID_W)
  ) u_holes (
      .write_clk (clk),
      .write     (hole_arms),
      .write_addr(hole_channel),
      .wdata     (hole_id),
      .read_clk  (clk),
      .read      (load),
      .read_addr (offer_pick),
      .rdata     (stored_hole)
  );

  always_ff @(posedge clk) begin
    if (load) begin
      offer_fresh <= hole_arms && (offer_pick == hole_channel);
      fresh_hole  <= hole_id;
    end
  end

  // COMMAND
  // An offer is withdrawn when a hole event ends or restarts the offered channel's hole, so it
  // can never declare a newer hole early.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      declare_cmd_valid <= 1'b0;
      offer_channel     <= '0;
      after_last        <= '1;
    end else if (load) begin
      declare_cmd_valid <= 1'b1;
      offer_channel     <= offer_pick;
      after_last        <= {CHANNELS{1'b1}} << (32'(offer_pick) + 32'd1);
    end else if (taken) begin
      declare_cmd_valid <= 1'b0;
    end else if ((hole_arms || hole_stops) && hole_channel == offer_channel) begin
      declare_cmd_valid <= 1'b0;
    end
  end

  assign declare_cmd.channel = chan_t'(offer_channel);
  assign declare_cmd.hole_id = offer_fresh ? fresh_hole : stored_hole;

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
