// Tokens waiting for their outcomes, and outcomes waiting for their tokens.
module hfh_gap_tokens #(
    parameter type outcome_t = hfh_pkg::outcome_t
) (
    input logic clk,
    input logic rst_n,

    input  logic                alloc,      // a hole event with a token is taken
    input  hfh_gap_pkg::token_t token_in,
    output logic                token_free,

    input  logic     outcome_valid,
    output logic     outcome_ready,
    input  outcome_t outcome,
    input  logic     outcome_epoch,  // E[c] after the outcome's token

    // Oldest outcome whose channel has a token, with that channel's oldest token
    output logic                                                pair_valid,
    output logic                [hfh_gap_pkg::TOKEN_SLOT_W-1:0] pair_slot,
    output hfh_gap_pkg::token_t                                 pair_token,
    output hfh_pkg::outcome_e                                   pair_outcome,
    output logic                                                pair_epoch,
    input  logic                                                pair_take,

    input logic                                 release_slot,
    input logic [hfh_gap_pkg::TOKEN_SLOT_W-1:0] release_index,

    output logic [hfh_pkg::MAX_CHANNELS-1:0] token_pending
);

  import hfh_pkg::*;
  import hfh_gap_pkg::*;

  localparam int unsigned RANK_W = TOKEN_SLOT_W;

  token_t                        tokens        [  TOKEN_SLOTS];
  logic     [   TOKEN_SLOTS-1:0] token_valid;
  logic     [        RANK_W-1:0] token_rank    [  TOKEN_SLOTS];
  logic     [  TOKEN_SLOT_W-1:0] free_slot;
  outcome_t                      outcomes      [OUTCOME_SLOTS];
  logic     [ OUTCOME_SLOTS-1:0] outcome_epochs;
  logic     [ OUTCOME_SLOTS-1:0] outcome_held;
  logic     [OUTCOME_SLOT_W-1:0] outcome_rank  [OUTCOME_SLOTS];
  logic     [OUTCOME_SLOT_W-1:0] outcome_count;
  logic     [OUTCOME_SLOT_W-1:0] outcome_free;
  logic                          outcome_push;
  logic     [OUTCOME_SLOT_W-1:0] outcome_pick;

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


  always_comb begin
    token_pending = '0;
    for (int slot = 0; slot < TOKEN_SLOTS; slot++) begin
      if (token_valid[slot]) begin
        token_pending[tokens[slot].channel] = 1'b1;
      end
    end
  end

  // Token slots keep their age as a rank, 0 for the oldest
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_valid <= '0;
      for (int slot = 0; slot < TOKEN_SLOTS; slot++) begin
        token_rank[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < TOKEN_SLOTS; slot++) begin
        if (release_slot && token_valid[slot] && token_rank[slot] > token_rank[release_index]) begin
          token_rank[slot] <= token_rank[slot] - 1'b1;
        end
      end
      if (release_slot) begin
        token_valid[release_index] <= 1'b0;
      end
      if (alloc) begin
        token_valid[free_slot] <= 1'b1;
        token_rank[free_slot]  <= RANK_W'($countones(token_valid)) - RANK_W'(release_slot);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      tokens[free_slot] <= token_in;
    end
  end

  // OUTCOME QUEUE
  // Outcomes are taken while the queue has room. The oldest one whose channel has a token waiting
  // is served, which keeps each channel in order and lets no missing token block another channel.
  assign outcome_count = OUTCOME_SLOT_W'($countones(outcome_held));
  assign outcome_ready = (outcome_held != '1);
  assign outcome_push  = outcome_valid && outcome_ready;

  always_comb begin
    logic [OUTCOME_SLOT_W:0] best_rank;
    logic [        RANK_W:0] best_token;
    pair_valid   = 1'b0;
    outcome_pick = '0;
    pair_slot    = '0;
    best_rank    = '1;
    for (int slot = 0; slot < OUTCOME_SLOTS; slot++) begin
      if (outcome_held[slot] && (OUTCOME_SLOT_W + 1)'(outcome_rank[slot]) < best_rank &&
          token_pending[outcomes[slot].channel]) begin
        best_rank    = (OUTCOME_SLOT_W + 1)'(outcome_rank[slot]);
        pair_valid   = 1'b1;
        outcome_pick = OUTCOME_SLOT_W'(slot);
      end
    end
    best_token = '1;
    for (int slot = 0; slot < TOKEN_SLOTS; slot++) begin
      if (token_valid[slot] && tokens[slot].channel == outcomes[outcome_pick].channel &&
          (RANK_W + 1)'(token_rank[slot]) < best_token) begin
        best_token = (RANK_W + 1)'(token_rank[slot]);
        pair_slot  = TOKEN_SLOT_W'(slot);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outcome_held <= '0;
      for (int slot = 0; slot < OUTCOME_SLOTS; slot++) begin
        outcome_rank[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < OUTCOME_SLOTS; slot++) begin
        if (pair_take && outcome_held[slot] && outcome_rank[slot] > outcome_rank[outcome_pick])
        begin
          outcome_rank[slot] <= outcome_rank[slot] - 1'b1;
        end
      end
      if (pair_take) begin
        outcome_held[outcome_pick] <= 1'b0;
      end
      if (outcome_push) begin
        outcome_held[outcome_free] <= 1'b1;
        outcome_rank[outcome_free] <= outcome_count - OUTCOME_SLOT_W'(pair_take);
      end
    end
  end

  always_comb begin
    outcome_free = '0;
    for (int slot = OUTCOME_SLOTS - 1; slot >= 0; slot--) begin
      if (!outcome_held[slot]) begin
        outcome_free = OUTCOME_SLOT_W'(slot);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (outcome_push) begin
      outcomes[outcome_free] <= outcome;
      outcome_epochs[outcome_free] <= outcome_epoch;
    end
  end

  assign pair_token   = tokens[pair_slot];
  assign pair_outcome = outcomes[outcome_pick].outcome;
  assign pair_epoch   = outcome_epochs[outcome_pick];

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_take |-> pair_valid && pair_token.kind == outcomes[outcome_pick].token_kind)
  else $error("hfh_gap_tokens: outcome does not match the channel's oldest token");
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> token_free)
  else $error("hfh_gap_tokens: token taken with the table full");
  assert property (@(posedge clk) disable iff (!rst_n) release_slot |-> token_valid[release_index])
  else $error("hfh_gap_tokens: release of an empty slot");
`endif

endmodule
