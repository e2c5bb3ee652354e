// Per-channel epoch, merge-stale, fresh and pass flags, with the token outcome.
module hfh_book_epoch #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    parameter type pass_start_t = hfh_pkg::pass_start_t,
    localparam int unsigned CHANNELS = hfh_pkg::MAX_CHANNELS
) (
    input logic clk,
    input logic rst_n,

    // Token or message taken in its merge cycle
    input  logic              token_valid,
    input  logic              message_valid,
    input  hfh_pkg::chan_t    op_channel,
    output hfh_pkg::outcome_e outcome,

    // Pass end accepted from hfh_sweep
    input logic           pass_end_valid,
    input hfh_pkg::chan_t pass_end_channel,

    output logic [CHANNELS-1:0] epoch,
    output logic [CHANNELS-1:0] merge_stale,
    output logic [CHANNELS-1:0] fresh,
    output logic [CHANNELS-1:0] pass_running,

    output logic        pass_start_valid,
    output pass_start_t pass_start
);

  // Channels past CFG.channels keep no flags
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [CHANNELS-1:0] epoch_next;
  logic           [CHANNELS-1:0] merge_stale_next;
  logic           [CHANNELS-1:0] pass_running_next;
  logic           [CHANNELS-1:0] fresh_next;
  /* verilator lint_on UNUSEDSIGNAL */
  hfh_pkg::chan_t                event_channel;
  logic           [CHANNELS-1:0] hit;
  logic           [CHANNELS-1:0] token_hit;
  logic           [CHANNELS-1:0] message_hit;
  logic           [CHANNELS-1:0] end_hit;
  logic           [CHANNELS-1:0] flip_hit;
  logic           [CHANNELS-1:0] merge_hit;
  logic           [CHANNELS-1:0] follow_hit;
  logic                          flip;
  logic                          follow_up_flip;

  // CHANNEL DECODE
  // A pass end is taken only in a read cycle and every merge comes in a write cycle, so one
  // decoded channel serves all three events and the flag lookups.
  assign event_channel = pass_end_valid ? pass_end_channel : op_channel;

  always_comb begin
    for (int index = 0; index < CHANNELS; index++) begin
      hit[index] = (event_channel == hfh_pkg::chan_t'(index));
    end
  end

  // TOKEN OUTCOME
  always_comb begin
    if ((hit & fresh) != '0) begin
      outcome = hfh_pkg::OUTCOME_REUSE;
    end else if ((hit & pass_running) != '0) begin
      outcome = hfh_pkg::OUTCOME_MERGE;
    end else begin
      outcome = hfh_pkg::OUTCOME_FLIP;
    end
  end

  assign flip              = token_valid && (outcome == hfh_pkg::OUTCOME_FLIP);
  assign follow_up_flip    = pass_end_valid && (hit & merge_stale) != '0;
  assign token_hit         = token_valid ? hit : '0;
  assign message_hit       = message_valid ? hit : '0;
  assign end_hit           = pass_end_valid ? hit : '0;

  assign flip_hit          = (outcome == hfh_pkg::OUTCOME_FLIP) ? token_hit : '0;
  assign merge_hit         = (outcome == hfh_pkg::OUTCOME_MERGE) ? token_hit : '0;
  assign follow_hit        = end_hit & merge_stale;

  // NEXT STATE
  // A pass end is ordered after the message in the same cycle, so its fresh wins.
  assign epoch_next        = epoch ^ (flip_hit | follow_hit);
  assign merge_stale_next  = (merge_stale | merge_hit) & ~follow_hit;
  assign fresh_next        = ((fresh | flip_hit) & ~message_hit) | follow_hit;
  assign pass_running_next = ((pass_running | flip_hit) & ~end_hit) | follow_hit;

  // CHANNEL FLAGS
  // The flags are kept inverted. The library's flops with an asynchronous reset have only an
  // inverted output, and a flag kept true would need an inverter for each of its port bits.
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    if (channel < CFG.channels) begin : g_used
      logic epoch_n;
      logic merge_stale_n;
      logic pass_running_n;
      logic fresh_n;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          epoch_n        <= 1'b1;
          merge_stale_n  <= 1'b1;
          pass_running_n <= 1'b1;
          fresh_n        <= 1'b1;
        end else begin
          epoch_n        <= !epoch_next[channel];
          merge_stale_n  <= !merge_stale_next[channel];
          pass_running_n <= !pass_running_next[channel];
          fresh_n        <= !fresh_next[channel];
        end
      end

      assign epoch[channel]        = !epoch_n;
      assign merge_stale[channel]  = !merge_stale_n;
      assign pass_running[channel] = !pass_running_n;
      assign fresh[channel]        = !fresh_n;
    end else begin : g_unused
      assign epoch[channel]        = 1'b0;
      assign merge_stale[channel]  = 1'b0;
      assign pass_running[channel] = 1'b0;
      assign fresh[channel]        = 1'b0;
    end
  end

  // PASS START
  // The channel follows the pass end unless a token flips, so it never takes the unknown channel
  // of an idle merge cycle and the gate-level netlist of hfh_sweep sees a known value.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_start_valid <= 1'b0;
      pass_start       <= '0;
    end else begin
      pass_start_valid   <= flip || follow_up_flip;
      pass_start.channel <= flip ? op_channel : pass_end_channel;
    end
  end

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n) !(token_valid && pass_end_valid))
  else $error("hfh_book_epoch: token and pass end in one cycle");
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_end_valid |-> pass_running[pass_end_channel])
  else $error("hfh_book_epoch: pass end for a channel with no pass");
  assert property (@(posedge clk) disable iff (!rst_n)
      token_valid |-> 32'(op_channel) < CFG.channels)
  else $error("hfh_book_epoch: token channel out of range");
  assert property (@(posedge clk) disable iff (!rst_n) (merge_stale & ~pass_running) == '0)
  else $error("hfh_book_epoch: merge-stale channel with no pass");
  assert property (@(posedge clk) disable iff (!rst_n) (merge_stale & fresh) == '0)
  else $error("hfh_book_epoch: merge-stale channel still fresh");
`endif

endmodule
