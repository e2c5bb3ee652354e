// Tokens waiting for their outcomes, and outcomes waiting for their tokens.
module hfh_gap_tokens #(
    parameter type outcome_t = hfh_pkg::outcome_t
) (
    input logic clk,
    input logic rst_n,

    input  logic                alloc,       // a hole event with a token is taken
    input  hfh_gap_pkg::token_t token_in,
    output logic                token_free,
    output logic                token_spare, // at least two slots free
    input  logic                engine_idle,

    input  logic     outcome_valid,
    output logic     outcome_ready,
    input  outcome_t outcome,
    input  logic     outcome_epoch,  // E[c] after the outcome's token

    // Oldest outcome with the oldest token of its channel, a cycle old
    output logic                                                staged_valid,
    output logic                [hfh_gap_pkg::TOKEN_SLOT_W-1:0] staged_slot,
    output hfh_gap_pkg::token_t                                 staged_token,
    output hfh_pkg::chan_t                                      staged_channel,  // from flops
    output hfh_pkg::outcome_e                                   staged_outcome,
    output logic                                                staged_epoch,
    input  logic                                                staged_take,

    input logic                                 release_slot,
    input logic [hfh_gap_pkg::TOKEN_SLOT_W-1:0] release_index,

    output logic [hfh_pkg::MAX_CHANNELS-1:0] token_pending
);

  import hfh_pkg::*;
  import hfh_gap_pkg::*;

  typedef struct packed {
    outcome_t outcome;
    logic     epoch;
  } held_outcome_t;

  chan_t token_channel[TOKEN_SLOTS];
  logic [TOKEN_SLOTS-1:0] token_valid;
  logic [TOKEN_SLOTS-1:0] older[TOKEN_SLOTS];
  logic [TOKEN_SLOT_W-1:0] free_slot;
  logic token_read;
  logic head_valid;
  held_outcome_t head;
  logic [TOKEN_SLOTS-1:0] match;  // tokens of the head outcome's channel
  logic pair_valid;
  logic [TOKEN_SLOT_W-1:0] pair_slot;
  logic channel_kept;  // another token of the taken outcome's channel waits
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0] outcome_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // TOKEN TABLE
  always_comb begin
    token_free = 1'b0;
    free_slot  = '0;
    for (int slot = TOKEN_SLOTS - 1; slot >= 0; slot--) begin
      if (!token_valid[slot]) begin
        token_free = 1'b1;
        free_slot  = TOKEN_SLOT_W'(slot);
      end
    end
  end

  assign token_spare = ($countones(~token_valid) >= 2);

  // Token slots keep their relative age in a matrix, older[i][j] set when slot i is older
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_valid <= '0;
      older       <= '{default: '0};
    end else begin
      if (release_slot) begin
        token_valid[release_index] <= 1'b0;
      end
      if (alloc) begin
        token_valid[free_slot] <= 1'b1;
        for (int slot = 0; slot < TOKEN_SLOTS; slot++) begin
          older[slot][free_slot] <= token_valid[slot];
          older[free_slot][slot] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      token_channel[free_slot] <= token_in.channel;
    end
  end

  // Waiting channels are kept as flags, set by a token and cleared by its channel's last
  // release. Whether another token of the channel waits is noted as its outcome is taken, from
  // the search that paired it, and a token of the channel taken during the outcome adds to it.
  // The staged slot is not searched again until the release, so it names the released token.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      channel_kept <= 1'b0;
    end else if (staged_take) begin
      channel_kept <= ($countones(match) > 1) || (alloc && token_in.channel == staged_channel);
    end else if (alloc && token_in.channel == staged_channel) begin
      channel_kept <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_pending <= '0;
    end else begin
      if (release_slot && !channel_kept) begin
        token_pending[staged_channel] <= 1'b0;
      end
      if (alloc) begin
        token_pending[token_in.channel] <= 1'b1;
      end
    end
  end

  // Token words sit in a register file and only the search fields in flops. The staged token is
  // read in an idle cycle and not read again until it is taken or dropped, so the engine works
  // from the read data for the whole outcome.
  assign token_read = engine_idle && !staged_valid;

  hfh_ram_rf #(
      .DEPTH(TOKEN_SLOTS),
      .WIDTH($bits(token_t))
  ) u_words (
      .write_clk (clk),
      .write     (alloc),
      .write_addr(free_slot),
      .wdata     (token_in),
      .read_clk  (clk),
      .read      (token_read),
      .read_addr (pair_slot),
      .rdata     (staged_token)
  );

  // OUTCOME QUEUE
  // Outcomes are served in arrival order. Each pairs with its channel's oldest token, and one
  // whose hole event has not been taken yet waits at the head.
  hfh_fifo #(
      .item_t(held_outcome_t),
      .DEPTH (OUTCOME_SLOTS)
  ) u_outcomes (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (outcome_valid),
      .in_ready (outcome_ready),
      .in_item  ('{outcome: outcome, epoch: outcome_epoch}),
      .out_valid(head_valid),
      .out_ready(staged_take),
      .out_item (head),
      .count    (outcome_count)
  );

  always_comb begin
    for (int slot = 0; slot < TOKEN_SLOTS; slot++) begin
      match[slot] = token_valid[slot] && token_channel[slot] == head.outcome.channel;
    end
    pair_valid = head_valid && (match != '0);
    pair_slot  = '0;
    for (int slot = 0; slot < TOKEN_SLOTS; slot++) begin
      logic younger;
      younger = 1'b0;
      for (int other = 0; other < TOKEN_SLOTS; other++) begin
        younger = younger || (match[other] && older[other][slot]);
      end
      if (match[slot] && !younger) begin
        pair_slot = TOKEN_SLOT_W'(slot);
      end
    end
  end

  // PAIR STAGE
  // The pair is registered to keep the table search out of the engine's cycle. A pair is dropped
  // when a token is taken, freed or added, and searched again, so it is never stale.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_valid <= 1'b0;
      staged_slot  <= '0;
    end else begin
      if (staged_take || release_slot || alloc) begin
        staged_valid <= 1'b0;
      end else if (token_read) begin
        staged_valid <= pair_valid;
      end
      if (token_read) begin
        staged_slot <= pair_slot;
      end
    end
  end

  assign staged_channel = token_channel[staged_slot];
  assign staged_outcome = head.outcome.outcome;
  assign staged_epoch   = head.epoch;

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n)
      staged_take |-> staged_valid && staged_token.kind == head.outcome.token_kind)
  else $error("hfh_gap_tokens: outcome does not match the channel's oldest token");
  assert property (@(posedge clk) disable iff (!rst_n)
      staged_valid |-> token_valid[staged_slot] && head_valid)
  else $error("hfh_gap_tokens: staged pair no longer held");
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> token_free)
  else $error("hfh_gap_tokens: token taken with the table full");
  assert property (@(posedge clk) disable iff (!rst_n) release_slot |-> token_valid[release_index])
  else $error("hfh_gap_tokens: release of an empty slot");
  logic kept_check;
  always_comb begin
    kept_check = 1'b0;
    for (int slot = 0; slot < TOKEN_SLOTS; slot++) begin
      if (token_valid[slot] && TOKEN_SLOT_W'(slot) != release_index &&
          token_channel[slot] == token_channel[release_index]) begin
        kept_check = 1'b1;
      end
    end
  end
  assert property (@(posedge clk) disable iff (!rst_n)
      release_slot |-> release_index == staged_slot && channel_kept == kept_check)
  else $error("hfh_gap_tokens: released channel misjudged");
`endif

endmodule
