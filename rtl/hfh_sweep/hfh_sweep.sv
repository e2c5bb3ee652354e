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
  localparam int unsigned USED = CFG.channels;
  localparam int unsigned GROUP_PTR_W = $clog2(USED);
  localparam int unsigned GROUP_COUNT_W = $clog2(USED + 1);

  typedef struct packed {
    inst_t           start;
    logic [USED-1:0] channels;
  } group_t;

  logic                       initializing;
  inst_t                      pointer;
  inst_t                      pointer_next;
  logic                       step;
  logic   [     CHANNELS-1:0] sweeping;
  logic   [     CHANNELS-1:0] ending;
  // Channels past CFG.channels keep no pass state
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [     CHANNELS-1:0] starting;
  logic   [     CHANNELS-1:0] end_taken;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [     CHANNELS-1:0] finishing;
  logic                       open_valid;
  logic   [         USED-1:0] open_channels;
  logic                       group_push;
  group_t                     group_in;
  logic                       group_valid;
  group_t                     group_head;
  logic                       group_done;
  logic                       group_fetch;
  logic   [  GROUP_PTR_W-1:0] group_write_ptr;
  logic   [  GROUP_PTR_W-1:0] group_read_ptr;
  logic   [GROUP_COUNT_W-1:0] group_count;  // queued behind the head
  logic                       initializing_next;
  logic   [     CHANNELS-1:0] sweeping_next;
  logic   [     CHANNELS-1:0] ending_next;
  chan_t                      lowest_ending;

  // STEP
  // The step valid is a register loaded with the next state of its terms.
  assign sweep = '{init: initializing, instrument: pointer, channels: sweeping};
  assign step = sweep_valid && sweep_ready;
  assign pointer_next = (pointer == LAST_INSTRUMENT) ? '0 : pointer + 1'b1;
  assign initializing_next = initializing && !(step && (pointer == LAST_INSTRUMENT));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      initializing <= 1'b1;
      pointer      <= '0;
      sweep_valid  <= 1'b1;
    end else begin
      initializing <= initializing_next;
      sweep_valid  <= initializing_next || (sweeping_next != '0);
      if (step) begin
        pointer <= pointer_next;
      end
    end
  end

  // PASS GROUPS
  // A pass starts at the next step to be issued and ends when the pointer comes back to it,
  // after exactly one step per instrument carrying the channel. Every step carries every running
  // pass, so passes end in the order they start. Passes that start before the same step share
  // their start and form one open group, which is queued at that step with the pointer as its
  // start. The oldest group ends at the step that brings the pointer back to its start.
  assign starting   = pass_start_valid ? CHANNELS'(1) << pass_start.channel : '0;
  assign group_push = step && open_valid;
  assign group_in   = '{start: pointer, channels: open_channels};
  assign group_done = step && group_valid && (group_head.start == pointer_next);
  assign finishing  = group_done ? CHANNELS'(group_head.channels) : '0;
  assign end_taken  = (pass_end_valid && pass_end_ready) ? CHANNELS'(1) << pass_end : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid    <= 1'b0;
      open_channels <= '0;
    end else if (step) begin
      open_valid    <= pass_start_valid;
      open_channels <= starting[USED-1:0];
    end else if (pass_start_valid) begin
      open_valid    <= 1'b1;
      open_channels <= open_channels | starting[USED-1:0];
    end
  end

  // GROUP QUEUE
  // The register file output is the head. A group is queued at least two steps before it can
  // end, so the head is always fetched in time.
  assign group_fetch = (group_count != '0) && (!group_valid || group_done);

  hfh_ram_rf #(
      .DEPTH(USED),
      .WIDTH($bits(group_t))
  ) u_groups (
      .write_clk (clk),
      .write     (group_push),
      .write_addr(group_write_ptr),
      .wdata     (group_in),
      .read_clk  (clk),
      .read      (group_fetch),
      .read_addr (group_read_ptr),
      .rdata     (group_head)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_write_ptr <= '0;
      group_read_ptr  <= '0;
      group_count     <= '0;
      group_valid     <= 1'b0;
    end else begin
      if (group_push) begin
        group_write_ptr <= (group_write_ptr == GROUP_PTR_W'(USED - 1)) ? '0 : group_write_ptr + 1'b1;
      end
      if (group_fetch) begin
        group_read_ptr <= (group_read_ptr == GROUP_PTR_W'(USED - 1)) ? '0 : group_read_ptr + 1'b1;
      end
      group_count <= group_count + GROUP_COUNT_W'(group_push) - GROUP_COUNT_W'(group_fetch);
      group_valid <= group_fetch || (group_valid && !group_done);
    end
  end

  // CHANNEL FLAGS
  assign sweeping_next = (sweeping & ~finishing) | starting;
  assign ending_next   = (ending & ~end_taken) | finishing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweeping <= '0;
      ending   <= '0;
    end else begin
      sweeping <= sweeping_next;
      ending   <= ending_next;
    end
  end

  // PASS END
  // The lowest ending channel is offered, and held until taken so the offer stays stable. Both
  // outputs are registers loaded from the next ending flags.
  always_comb begin
    lowest_ending = '0;
    for (int channel = CHANNELS - 1; channel >= 0; channel--) begin
      if (ending_next[channel]) begin
        lowest_ending = chan_t'(channel);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_end_valid <= 1'b0;
      pass_end       <= '0;
    end else begin
      pass_end_valid <= (ending_next != '0);
      if (!(pass_end_valid && !pass_end_ready)) begin
        pass_end <= lowest_ending;
      end
    end
  end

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
      group_push |-> 32'(group_count) + 32'(group_valid) < USED)
  else $error("hfh_sweep: pass group queue overrun");
  assert property (@(posedge clk) disable iff (!rst_n) (finishing & ~sweeping) == '0)
  else $error("hfh_sweep: pass group ends a channel that is not sweeping");
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(group_count) + 32'(open_valid) <= 32'($countones(
      sweeping
  )))
  else $error("hfh_sweep: more pass groups than sweeping channels");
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
