module hfh_gap_cover (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      hole_evt_valid,
    input logic                                      evt_tvalid,
    input logic                                      evt_tready,
    input logic               [hfh_pkg::EVENT_W-1:0] evt_tdata,
    input logic                                      replay_tvalid,
    input logic                                      replay_tready,
    input logic                                      replay_waits_token,
    input logic                                      replay_answer,
    input logic                                      replay_admitted,
    input hfh_pkg::stat_inc_t                        stat_inc
);

  import hfh_pkg::*;
  import hfh_gap_pkg::*;
  import hfh_cover_pkg::*;

  // Event fields by their positions on the stream
  logic       sent;
  logic [3:0] kind;
  logic [2:0] cause;

  assign sent  = evt_tvalid && evt_tready;
  assign kind  = evt_tdata[3:0];
  assign cause = evt_tdata[23:21];

  // EVENTS
  gap_event_declared :
  cover property (@(posedge clk) sent && kind == EVENT_DECLARED);
  gap_event_declared_late :
  cover property (@(posedge clk) sent && kind == EVENT_DECLARED && evt_tdata[18]);
  gap_event_declared_at_cap :
  cover property (@(posedge clk) sent && kind == EVENT_DECLARED && evt_tdata[17]);
  gap_event_request :
  cover property (@(posedge clk) sent && kind == EVENT_REQUEST);
  gap_event_recovered :
  cover property (@(posedge clk) sent && kind == EVENT_RECOVERED);
  gap_event_late_abort :
  cover property (@(posedge clk) sent && kind == EVENT_LATE_ABORT);
  gap_event_session :
  cover property (@(posedge clk) sent && kind == EVENT_SESSION);

  // ABANDON CAUSES
  gap_abandoned_replay_off :
  cover property (@(posedge clk) sent && kind == EVENT_ABANDONED && cause == CAUSE_REPLAY_OFF);
  gap_abandoned_timeout :
  cover property (@(posedge clk) sent && kind == EVENT_ABANDONED && cause == CAUSE_TIMEOUT);
  gap_abandoned_merged :
  cover property (@(posedge clk) sent && kind == EVENT_ABANDONED && cause == CAUSE_MERGED);
  gap_abandoned_new_epoch :
  cover property (@(posedge clk) sent && kind == EVENT_ABANDONED && cause == CAUSE_NEW_EPOCH);
  gap_abandoned_session_reset :
  cover property (@(posedge clk) sent && kind == EVENT_ABANDONED && cause == CAUSE_SESSION_RESET);
  gap_abandoned_old_session :
  cover property (@(posedge clk) sent && kind == EVENT_ABANDONED && cause == CAUSE_OLD_SESSION);
  gap_abandoned_no_record :
  cover property (@(posedge clk) sent && kind == EVENT_ABANDONED && cause == CAUSE_NO_RECORD);

  // BACKPRESSURE
  gap_event_sink_held :
  cover property (@(posedge clk) disable iff (!rst_n) evt_tvalid && !evt_tready && hole_evt_valid);

  // REPLAY ADMISSION
  gap_replay_admitted :
  cover property (@(posedge clk) replay_answer && replay_admitted);
  gap_replay_refused :
  cover property (@(posedge clk) replay_answer && !replay_admitted);
  gap_replay_waits_for_outcome :
  cover property (@(posedge clk) disable iff (!rst_n)
      replay_tvalid && !replay_tready && replay_waits_token);
  gap_replay_off_dropped :
  cover property (@(posedge clk) chan_stat(stat_inc, STAT_CHAN_REPLAY_DROP));
  gap_replay_no_channel :
  cover property (@(posedge clk) global_stat(stat_inc, STAT_REPLAY_NO_CHAN));
  gap_reset_in_traffic :
  cover property (@(posedge clk) !rst_n && $past(rst_n) && $past(hole_evt_valid || replay_tvalid));

endmodule

module hfh_gap_timer_cover (
    input logic clk,
    input logic rst_n,
    input logic fill_at_expiry,
    input logic declare_waits,
    input logic zero_window
);

  gap_fill_in_expiry_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) fill_at_expiry);
  gap_declaration_waits_for_room :
  cover property (@(posedge clk) disable iff (!rst_n) declare_waits);
  gap_zero_window :
  cover property (@(posedge clk) disable iff (!rst_n) zero_window);

endmodule

bind hfh_gap hfh_gap_cover u_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .hole_evt_valid    (hole_evt_valid),
    .evt_tvalid        (evt_tvalid),
    .evt_tready        (evt_tready),
    .evt_tdata         (evt_tdata),
    .replay_tvalid     (replay_tvalid),
    .replay_tready     (replay_tready),
    .replay_waits_token(token_pending[replay_tdest]),
    .replay_answer     (rsp_valid),
    .replay_admitted   (rsp.admit),
    .stat_inc          (stat_inc)
);

bind hfh_gap_timer hfh_gap_timer_cover u_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .fill_at_expiry(hole_stops && found_valid && found_channel == hole_channel),
    .declare_waits (found && !declare_room),
    .zero_window   (hole_arms && hole_short)
);
