// Tokens waiting for their outcomes, and outcomes waiting for their tokens.
module hfh_gap_tokens #(
    parameter type outcome_t = hfh_pkg::outcome_t
) (
    input logic clk,
    input logic rst_n,

    input  logic                alloc,       // a hole event with a token is taken
    input  hfh_gap_pkg::token_t token_in,
    output logic                token_free,
    input  logic                engine_idle,

    input  logic     outcome_valid,
    output logic     outcome_ready,
    input  outcome_t outcome,
    input  logic     outcome_epoch,  // E[c] after the outcome's token

    // Oldest outcome whose channel has a token, with that channel's oldest token, a cycle old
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

  localparam int unsigned RANK_W = TOKEN_SLOT_W;

  chan_t                         token_channel [  TOKEN_SLOTS];
  logic                          token_read;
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
  logic                          pair_valid;
  logic     [  TOKEN_SLOT_W-1:0] pair_slot;
  logic     [OUTCOME_SLOT_W-1:0] staged_pick;
  logic     [ OUTCOME_SLOTS-1:0] has_token;  // the outcome's channel has a token waiting
  logic     [  TOKEN_SLOT_W-1:0] oldest_token  [OUTCOME_SLOTS];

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
        token_pending[token_channel[slot]] = 1'b1;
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
      token_channel[free_slot] <= token_in.channel;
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
  // Outcomes are taken while the queue has room. The oldest one whose channel has a token waiting
  // is served, which keeps each channel in order and lets no missing token block another channel.
  assign outcome_count = OUTCOME_SLOT_W'($countones(outcome_held));
  assign outcome_ready = (outcome_held != '1);
  assign outcome_push  = outcome_valid && outcome_ready;

  // Every held outcome finds its oldest token in parallel, and the oldest outcome that has one
  // then selects its own.
  always_comb begin
    for (int slot = 0; slot < OUTCOME_SLOTS; slot++) begin
      logic [RANK_W:0] best_token;
      best_token = '1;
      has_token[slot] = 1'b0;
      oldest_token[slot] = '0;
      for (int token = 0; token < TOKEN_SLOTS; token++) begin
        if (token_valid[token] && token_channel[token] == outcomes[slot].channel &&
            (RANK_W + 1)'(token_rank[token]) < best_token) begin
          best_token = (RANK_W + 1)'(token_rank[token]);
          has_token[slot] = 1'b1;
          oldest_token[slot] = TOKEN_SLOT_W'(token);
        end
      end
    end
  end

  always_comb begin
    logic [OUTCOME_SLOT_W:0] best_rank;
    pair_valid   = 1'b0;
    outcome_pick = '0;
    best_rank    = '1;
    for (int slot = 0; slot < OUTCOME_SLOTS; slot++) begin
      if (outcome_held[slot] && (OUTCOME_SLOT_W + 1)'(outcome_rank[slot]) < best_rank &&
          has_token[slot]) begin
        best_rank    = (OUTCOME_SLOT_W + 1)'(outcome_rank[slot]);
        pair_valid   = 1'b1;
        outcome_pick = OUTCOME_SLOT_W'(slot);
      end
    end
  end

  assign pair_slot = oldest_token[outcome_pick];

  // PAIR STAGE
  // The pair is registered to keep the table search out of the engine's cycle. A pair is dropped
  // when a token is taken, freed or added, and searched again, so it is never stale.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_valid <= 1'b0;
      staged_slot  <= '0;
      staged_pick  <= '0;
    end else begin
      if (staged_take || release_slot || alloc) begin
        staged_valid <= 1'b0;
      end else if (token_read) begin
        staged_valid <= pair_valid;
      end
      if (token_read) begin
        staged_slot <= pair_slot;
        staged_pick <= outcome_pick;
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
        if (staged_take && outcome_held[slot] && outcome_rank[slot] > outcome_rank[staged_pick])
        begin
          outcome_rank[slot] <= outcome_rank[slot] - 1'b1;
        end
      end
      if (staged_take) begin
        outcome_held[staged_pick] <= 1'b0;
      end
      if (outcome_push) begin
        outcome_held[outcome_free] <= 1'b1;
        outcome_rank[outcome_free] <= outcome_count - OUTCOME_SLOT_W'(staged_take);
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

  assign staged_channel = token_channel[staged_slot];
  assign staged_outcome = outcomes[staged_pick].outcome;
  assign staged_epoch   = outcome_epochs[staged_pick];

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n)
      staged_take |-> staged_valid && staged_token.kind == outcomes[staged_pick].token_kind)
  else $error("hfh_gap_tokens: outcome does not match the channel's oldest token");
  assert property (@(posedge clk) disable iff (!rst_n)
      staged_valid |-> token_valid[staged_slot] && outcome_held[staged_pick])
  else $error("hfh_gap_tokens: staged pair no longer held");
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> token_free)
  else $error("hfh_gap_tokens: token taken with the table full");
  assert property (@(posedge clk) disable iff (!rst_n) release_slot |-> token_valid[release_index])
  else $error("hfh_gap_tokens: release of an empty slot");
`endif

endmodule
