module hfh_arb_cover #(
    parameter int unsigned PORTS = 4
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic               [PORTS-1:0] pay_beat_valid,
    input logic                           hole_evt_valid,
    input logic                           hole_evt_ready,
    input hfh_pkg::hole_evt_t             hole_evt,
    input logic                           replay_beat_valid,
    input logic                           mrg_beat_valid,
    input logic                           mrg_beat_ready,
    input hfh_pkg::stat_inc_t             stat_inc         [hfh_arb_pkg::ENGINE_STATS]
);

  import hfh_pkg::*;
  import hfh_cover_pkg::*;

  logic taken;
  logic counted[STAT_CHAN_SESSIONS+1];

  assign taken = hole_evt_valid && hole_evt_ready;

  always_comb begin
    for (int index = 0; index <= STAT_CHAN_SESSIONS; index++) begin
      counted[index] = 1'b0;
      for (int lane = 0; lane < int'(hfh_arb_pkg::ENGINE_STATS); lane++) begin
        counted[index] |= chan_stat(stat_inc[lane], index);
      end
    end
  end

  // HOLES AND LATE ABORTS
  arb_hole_filled :
  cover property (@(posedge clk) taken && hole_evt.kind == HOLE_FILLED);
  arb_declared_at_expiry :
  cover property (@(posedge clk) taken && hole_evt.kind == HOLE_DECLARED && !hole_evt.at_cap);
  arb_declared_at_cap :
  cover property (@(posedge clk) taken && hole_evt.kind == HOLE_DECLARED && hole_evt.at_cap);
  arb_late_abort_rehole :
  cover property (@(posedge clk)
      taken && hole_evt.kind == HOLE_ABORT && !hole_evt.declared_now && hole_evt.delivered_any);
  arb_late_abort_declared :
  cover property (@(posedge clk)
      taken && hole_evt.kind == HOLE_ABORT && hole_evt.declared_now && hole_evt.token_sent);
  arb_late_abort_old_session :
  cover property (@(posedge clk)
      taken && hole_evt.kind == HOLE_ABORT && hole_evt.declared_now && !hole_evt.token_sent);
  arb_abort_nothing_delivered :
  cover property (@(posedge clk) taken && hole_evt.kind == HOLE_ABORT && !hole_evt.delivered_any);

  // SESSIONS
  arb_session_reset_abandons :
  cover property (@(posedge clk)
      taken && hole_evt.kind == HOLE_SESSION && hole_evt.token_sent && hole_evt.lo != hole_evt.hi);
  arb_session_old_tail :
  cover property (@(posedge clk) taken && hole_evt.kind == HOLE_SESSION && !hole_evt.token_sent);

  // ERROR COUNTERS
  arb_duplicate :
  cover property (@(posedge clk) counted[STAT_CHAN_DUPLICATE]);
  arb_trimmed :
  cover property (@(posedge clk) counted[STAT_CHAN_TRIMMED]);
  arb_buffer_full :
  cover property (@(posedge clk) counted[STAT_CHAN_BUFFER_FULL]);
  arb_disabled_line :
  cover property (@(posedge clk) counted[STAT_CHAN_DISABLED]);
  arb_malformed :
  cover property (@(posedge clk) counted[STAT_CHAN_MALFORMED]);

  // MERGED STREAM
  arb_replay_beside_live :
  cover property (@(posedge clk) disable iff (!rst_n)
      replay_beat_valid && (pay_beat_valid != '0) && mrg_beat_valid && !mrg_beat_ready);
  arb_reset_in_traffic :
  cover property (@(posedge clk) !rst_n && $past(rst_n) && $past(pay_beat_valid != '0));

endmodule

module hfh_arb_engine_cover (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             s3_valid,
    input hfh_arb_pkg::engine_op_t          s3_op,
    input hfh_arb_pkg::chan_state_t         s3_state,
    input hfh_arb_pkg::engine_flags_t       s3_flags,
    input hfh_arb_pkg::cfg_word_t           s2_cfg,
    input hfh_pkg::hole_id_t                now,
    input logic                       [1:0] rule_event_valid,
    input hfh_pkg::hole_evt_t               rule_events     [2]
);

  import hfh_pkg::*;
  import hfh_arb_pkg::*;

  cfg_word_t s3_cfg;
  logic      decide;
  logic      filled;
  logic      declared;
  hole_id_t  age;
  hole_id_t  window;

  // The engine keeps only the output fields of the configuration in S3
  always_ff @(posedge clk) s3_cfg <= s2_cfg;

  assign decide = s3_valid && s3_op.kind == OP_HEAD;
  assign filled = s3_valid &&
      ((rule_event_valid[0] && rule_events[0].kind == HOLE_FILLED) ||
       (rule_event_valid[1] && rule_events[1].kind == HOLE_FILLED));
  assign declared = s3_valid &&
      ((rule_event_valid[0] && rule_events[0].kind == HOLE_DECLARED) ||
       (rule_event_valid[1] && rule_events[1].kind == HOLE_DECLARED));

  // A hole is named by the count in S3 of the operation that opened it
  assign age = now - s3_state.hole_id;
  assign window = hole_id_t'(s3_cfg.wait_window);

  // EXACT EXPIRY
  arb_fill_last_cycle :
  cover property (@(posedge clk) disable iff (!rst_n)
      filled && window != '0 && age == window - 1'b1);
  arb_fill_at_expiry_declares :
  cover property (@(posedge clk) disable iff (!rst_n) decide && declared && age == window);

  // LINE MODES
  arb_first_arrival_a :
  cover property (@(posedge clk) disable iff (!rst_n)
      decide && s3_cfg.enable && s3_cfg.arb_mode == ARB_FIRST && !s3_op.line && s3_flags.current);
  arb_first_arrival_b :
  cover property (@(posedge clk) disable iff (!rst_n)
      decide && s3_cfg.enable && s3_cfg.arb_mode == ARB_FIRST && s3_op.line && s3_flags.current);
  arb_a_only_refuses_b :
  cover property (@(posedge clk) disable iff (!rst_n)
      decide && s3_cfg.enable && s3_cfg.arb_mode == ARB_A_ONLY && s3_op.line);
  arb_b_only_refuses_a :
  cover property (@(posedge clk) disable iff (!rst_n)
      decide && s3_cfg.enable && s3_cfg.arb_mode == ARB_B_ONLY && !s3_op.line);
  arb_b_only_takes_b :
  cover property (@(posedge clk) disable iff (!rst_n)
      decide && s3_cfg.enable && s3_cfg.arb_mode == ARB_B_ONLY && s3_op.line && s3_flags.current);

  // SESSION SKEW
  arb_previous_session_copy :
  cover property (@(posedge clk) disable iff (!rst_n)
      decide && s3_op.count != '0 && s3_state.started && !s3_flags.current && s3_flags.previous);

endmodule

bind hfh_arb hfh_arb_cover #(
    .PORTS(PORTS)
) u_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .pay_beat_valid   (pay_beat_valid),
    .hole_evt_valid   (hole_evt_valid),
    .hole_evt_ready   (hole_evt_ready),
    .hole_evt         (hole_evt),
    .replay_beat_valid(replay_beat_valid),
    .mrg_beat_valid   (mrg_beat_valid),
    .mrg_beat_ready   (mrg_beat_ready),
    .stat_inc         (stat_inc)
);

bind hfh_arb_engine hfh_arb_engine_cover u_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .s3_valid        (s3_valid),
    .s3_op           (s3_op),
    .s3_state        (s3_state),
    .s3_flags        (s3_flags),
    .s2_cfg          (s2_cfg),
    .now             (now),
    .rule_event_valid(rule_event_valid),
    .rule_events     (rule_events)
);
