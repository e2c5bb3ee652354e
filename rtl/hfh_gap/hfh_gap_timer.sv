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
    output declare_cmd_t declare_cmd,

    output logic [31:0] cycle  // core cycles since reset, also used by the record engine
);

  import hfh_pkg::*;

  localparam int unsigned CHANNELS = CFG.channels;
  localparam int unsigned CHAN_IDX_W = clog2_min1(CHANNELS);

  // Wide enough that a channel held back by a busy command never sees its deadline wrap
  typedef logic [31:0] tick_t;
  typedef logic [CHAN_IDX_W-1:0] index_t;

  tick_t                   tick;  // current cycle
  logic     [CHANNELS-1:0] armed;  // waiting for a direct offer or for the scan
  index_t                  hole_channel;
  logic                    hole_event;  // the hole event of this cycle touches hole_channel

  logic                    late;  // deadline of last cycle's arm is written this cycle
  logic                    late_direct;  // that arm goes by the short-window path
  logic                    late_loaded;  // and was offered in its arm cycle
  index_t                  late_channel;
  logic                    late_kept;  // no hole event of the channel in this cycle
  logic                    late_soon;  // window of 3 or less
  logic                    deadline_write;

  logic                    two_valid;  // window of 2, offered in the cycle after its arm
  index_t                  two_channel;
  logic                    soon_valid;  // window of 3, offered two cycles after its arm
  index_t                  soon_channel;

  index_t                  scan_channel;  // deadline read this cycle
  index_t                  scan_seen;  // deadline returned this cycle
  logic                    scan_fresh;  // not written in the cycle of its read
  logic                    scan_kill;  // the returned deadline belongs to an abandoned pass
  tick_t                   scan_deadline;
  tick_t                   scan_left;
  logic                    scan_due;  // at most three cycles short of the deadline
  logic                    found_set;
  logic                    found_valid;  // the scan found an expired channel, still armed
  logic                    seen_cleared;  // the channel returned by the scan is disarmed now
  index_t                  found_channel;
  logic                    found;  // that channel is still waiting

  logic                    offer_free;
  logic                    taken;
  logic                    short_now;
  logic                    short_ok;
  logic                    two_ok;
  logic                    soon_ok;
  logic                    found_ok;
  logic                    load;
  index_t                  offer_pick;
  logic                    offer_fresh;  // offered in its arm cycle, before its name is stored
  hole_id_t                fresh_hole;
  hole_id_t                stored_hole;
  index_t                  offer_channel;

  assign hole_channel = hole_channel_id;
  assign hole_event = hole_arms || hole_stops;

  // LATE DEADLINE
  // The window comes from the configuration register file a cycle after the arm, and every
  // deadline is written then. Windows of 0, 1 and 2 are known from flags in the arm cycle and
  // are offered directly. A window of 3 read here is offered directly in the next cycle, and so
  // is one read as 2 or less, which can only follow a flag that was not yet written. A direct
  // offer that finds the command busy leaves its channel armed for the scan.
  assign late_kept = late && !(hole_event && hole_channel == late_channel);
  assign late_soon = (window_late <= 16'd3);
  assign deadline_write = late_kept;

  // The arm's channel and flags load only with an arm, because the hole event carries unknown
  // fields in other cycles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late         <= 1'b0;
      late_direct  <= 1'b0;
      late_loaded  <= 1'b0;
      late_channel <= '0;
    end else begin
      late        <= hole_arms;
      late_loaded <= short_ok;
      if (hole_arms) begin
        late_direct  <= hole_short || hole_two;
        late_channel <= hole_channel;
      end
    end
  end

  // DEADLINE SCAN
  // Deadlines sit in a register file that is read for one channel a cycle in turn. A channel armed
  // in cycle t0 is found no earlier than cycle t0 + W - 1, so its command is offered from t0 + W.
  // A read in the cycle its channel is written returns either word, so its result is dropped and
  // the channel waits for the next visit.
  // The deadline is stored as the write cycle plus W, one cycle past the arm, and the value read
  // back is compared a cycle after its read. The channel is therefore due once the count is no
  // more than three cycles short of it, which saves a second count and the cycle of each arm.
  hfh_ram_rf #(
      .DEPTH(CHANNELS),
      .WIDTH($bits(tick_t))
  ) u_deadlines (
      .write_clk (clk),
      .write     (deadline_write),
      .write_addr(late_channel),
      .wdata     (tick + tick_t'(window_late)),
      .read_clk  (clk),
      .read      (1'b1),
      .read_addr (scan_channel),
      .rdata     (scan_deadline)
  );

  assign scan_left = tick - scan_deadline;
  assign scan_due = !scan_left[$bits(tick_t)-1] ||
      ((&scan_left[$bits(tick_t)-1:2]) && scan_left[1:0] != 2'b00);
  assign found_set = !scan_kill && scan_fresh && armed[scan_seen] && scan_due;
  assign found = found_valid && !(hole_event && hole_channel == found_channel);

  // A found channel is registered only if no clear of this cycle disarms it, so the found
  // register needs no second read of the armed flags
  assign seen_cleared = (soon_ok && soon_channel == scan_seen) ||
      (found_ok && found_channel == scan_seen) || (hole_event && hole_channel == scan_seen);

  // A found channel that cannot be offered is read again at once, so the scan waits on it
  // rather than leaving it for a whole pass.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_channel  <= '0;
      scan_seen     <= '0;
      scan_fresh    <= 1'b0;
      scan_kill     <= 1'b1;
      found_valid   <= 1'b0;
      found_channel <= '0;
    end else begin
      if (found && !found_ok) begin
        scan_channel <= found_channel;
      end else begin
        scan_channel <= (32'(scan_channel) == CHANNELS - 1) ? '0 : scan_channel + 1'b1;
      end
      scan_seen     <= scan_channel;
      scan_fresh    <= !(deadline_write && late_channel == scan_channel);
      scan_kill     <= found && !found_ok;
      found_valid   <= found_set && !seen_cleared;
      found_channel <= scan_seen;
    end
  end

  // OFFER CHOICE
  // Short windows keep their exact cycle when nothing is ahead of them, then the scan.
  assign offer_free = !declare_cmd_valid || taken;
  assign taken = declare_cmd_valid && declare_cmd_ready;
  assign short_now = hole_arms && hole_short;
  assign short_ok = short_now && offer_free && declare_room;
  assign two_ok = two_valid && !(hole_event && hole_channel == two_channel) && offer_free &&
      declare_room && !short_now;
  assign soon_ok = soon_valid && !(hole_event && hole_channel == soon_channel) && offer_free &&
      declare_room && !short_now && !two_ok;
  assign found_ok = found && offer_free && declare_room && !short_now && !two_ok && !soon_ok;
  assign load = short_ok || two_ok || soon_ok || found_ok;

  always_comb begin
    if (short_now) begin
      offer_pick = hole_channel;
    end else if (two_ok) begin
      offer_pick = two_channel;
    end else if (soon_ok) begin
      offer_pick = soon_channel;
    end else begin
      offer_pick = found_channel;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      two_valid    <= 1'b0;
      two_channel  <= '0;
      soon_valid   <= 1'b0;
      soon_channel <= '0;
    end else begin
      two_valid    <= hole_arms && hole_two;
      soon_valid   <= late_kept && !late_direct && late_soon;
      soon_channel <= late_channel;
      if (hole_arms) begin
        two_channel <= hole_channel;
      end
    end
  end

  // ARMED CHANNELS
  // A channel is armed from the cycle after its arm until it is offered or its hole event ends
  // it. One offered in its arm cycle, or by the window-2 path in the next, is never armed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick       <= '0;
      armed      <= '0;
    end else begin
      tick       <= tick + 1'b1;
      if (late_kept && !late_loaded && !two_ok) begin
        armed[late_channel] <= 1'b1;
      end
      if (soon_ok) begin
        armed[soon_channel] <= 1'b0;
      end
      if (found_ok) begin
        armed[found_channel] <= 1'b0;
      end
      if (hole_event) begin
        armed[hole_channel] <= 1'b0;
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
      .read      (load && !short_ok),
      .read_addr (offer_pick),
      .rdata     (stored_hole)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_fresh <= 1'b0;
    end else if (load) begin
      offer_fresh <= short_ok;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      fresh_hole <= hole_id;
    end
  end

  // COMMAND
  // An offer is withdrawn when a hole event ends or restarts the offered channel's hole, so it
  // can never declare a newer hole early.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      declare_cmd_valid <= 1'b0;
      offer_channel     <= '0;
    end else if (load) begin
      declare_cmd_valid <= 1'b1;
      offer_channel     <= offer_pick;
    end else if (taken) begin
      declare_cmd_valid <= 1'b0;
    end else if (hole_event && hole_channel == offer_channel) begin
      declare_cmd_valid <= 1'b0;
    end
  end

  assign cycle = tick;

  assign declare_cmd.channel = chan_t'(offer_channel);
  assign declare_cmd.hole_id = offer_fresh ? fresh_hole : stored_hole;

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n)
      declare_cmd_valid && !declare_cmd_ready |=> declare_cmd_valid && $stable(
      declare_cmd
  ) || !declare_cmd_valid)
  else $error("hfh_gap_timer: offered channel changed");
  assert property (@(posedge clk) disable iff (!rst_n) declare_cmd_valid |-> !armed[offer_channel])
  else $error("hfh_gap_timer: offered channel still armed");
  assert property (@(posedge clk) disable iff (!rst_n) found_valid |-> armed[found_channel])
  else $error("hfh_gap_timer: found channel no longer armed");
`endif

endmodule
