module hfh_book_cover (
    input logic               clk,
    input logic               rst_n,
    input logic               upd_valid,
    input logic               token_valid,
    input hfh_pkg::outcome_e  outcome,
    input hfh_pkg::token_e    token_kind,
    input logic               rec_credit,
    input logic               follow_up_flip,
    input logic               merge_valid,
    input logic               replay_taken,
    input logic               replay_dropped,
    input logic               merge_stale_drop,
    input logic               wrote,
    input logic               update_op,
    input logic               read_op,
    input logic               sweep_op,
    input hfh_pkg::action_e   action,
    input logic               halted,
    input hfh_pkg::inst_t     instrument,
    input hfh_pkg::venue_t    venue,
    input logic               update_while_dirty,
    input logic               dirty_push_valid,
    input logic               rec_valid,
    input hfh_pkg::book_rec_t rec
);

  import hfh_pkg::*;

  logic record;

  assign record = rec_valid && !rec.marker;

  // TOKEN OUTCOMES
  book_outcome_flip :
  cover property (@(posedge clk) token_valid && outcome == OUTCOME_FLIP);
  book_outcome_merge :
  cover property (@(posedge clk) token_valid && outcome == OUTCOME_MERGE);
  book_outcome_reuse :
  cover property (@(posedge clk) token_valid && outcome == OUTCOME_REUSE);
  book_session_merge_sink_held :
  cover property (@(posedge clk)
      token_valid && outcome == OUTCOME_MERGE && token_kind == TOKEN_SESSION && !rec_credit);
  book_follow_up_flip :
  cover property (@(posedge clk) follow_up_flip);

  // REPLAY RULE
  book_replay_applied :
  cover property (@(posedge clk) replay_taken && wrote);
  book_replay_refused :
  cover property (@(posedge clk) replay_taken && !wrote);
  book_replay_halt_refused :
  cover property (@(posedge clk) replay_taken && !wrote && action == ACT_HALT);
  book_replay_epoch_drop :
  cover property (@(posedge clk) replay_dropped && !merge_stale_drop);
  book_replay_merge_stale_drop :
  cover property (@(posedge clk) replay_dropped && merge_stale_drop);
  book_halt_applied :
  cover property (@(posedge clk) merge_valid && update_op && action == ACT_HALT && halted && wrote);

  // BACK-TO-BACK OPERATIONS ON ONE INSTRUMENT
  // Slots are two cycles apart, so the operation in the slot before is two samples back
  book_clear_behind_other_venue :
  cover property (@(posedge clk) merge_valid && update_op && action == ACT_CLEAR && $past(
      merge_valid && update_op, 2
  ) && instrument == $past(
      instrument, 2
  ) && venue != $past(
      venue, 2
  ));
  book_read_behind_update :
  cover property (@(posedge clk) merge_valid && read_op && $past(
      merge_valid && update_op, 2
  ) && instrument == $past(
      instrument, 2
  ));
  book_sweep_behind_update :
  cover property (@(posedge clk) merge_valid && sweep_op && $past(
      merge_valid && update_op, 2
  ) && instrument == $past(
      instrument, 2
  ));

  // RECORDS AND CONFLATION
  book_dirty_push :
  cover property (@(posedge clk) dirty_push_valid);
  book_update_while_dirty :
  cover property (@(posedge clk) update_while_dirty);
  book_reissue_record :
  cover property (@(posedge clk) record && rec.reason == REASON_CONFLATED);
  book_sweep_record :
  cover property (@(posedge clk) record && rec.reason == REASON_SWEEP);
  book_replay_record :
  cover property (@(posedge clk) record && rec.reason == REASON_REPLAY);
  book_locked :
  cover property (@(posedge clk) record && rec.view.locked);
  book_crossed :
  cover property (@(posedge clk) record && rec.view.crossed);
  book_reset_in_traffic :
  cover property (@(posedge clk) !rst_n && $past(rst_n) && $past(upd_valid));

endmodule

module hfh_book_hazard_cover (
    input logic clk,
    input logic rst_n,
    input logic venue_forward,
    input logic cons_forward
);

  book_forward_venue_entries :
  cover property (@(posedge clk) disable iff (!rst_n) venue_forward);
  book_forward_consolidated :
  cover property (@(posedge clk) disable iff (!rst_n) cons_forward);

endmodule

bind hfh_book hfh_book_cover u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .upd_valid(upd_valid),
    .token_valid(token_valid),
    .outcome(outcome),
    .token_kind(early_op.update.token_kind),
    .rec_credit(rec_credit),
    .follow_up_flip(pass_end_taken && merge_stale[pass_end]),
    .merge_valid(merge_valid),
    .replay_taken      (merge_valid && early_op.kind == OP_UPDATE && taken &&
                        early_op.update.origin == ORIGIN_REPLAY),
    .replay_dropped(read_cycle && early_valid && dropped),
    .merge_stale_drop(merge_stale[early_op.update.channel]),
    .wrote(write_mask != '0),
    .update_op(early_op.kind == OP_UPDATE),
    .read_op(early_op.kind == OP_READ),
    .sweep_op(early_op.kind == OP_SWEEP),
    .action(early_op.update.action),
    .halted(early_op.update.halted),
    .instrument(early_op.instrument),
    .venue(early_op.update.venue),
    .update_while_dirty(read_cycle && late_valid && need_record && stored.dirty),
    .dirty_push_valid(dirty_push_valid),
    .rec_valid(rec_valid),
    .rec(rec)
);

bind hfh_book_hazard hfh_book_hazard_cover u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .venue_forward(venue_forward),
    .cons_forward (cons_forward)
);
