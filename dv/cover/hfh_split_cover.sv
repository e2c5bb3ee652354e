module hfh_split_cover (
    input logic                clk,
    input logic                rst_n,
    input logic                mrg_beat_valid,
    input hfh_pkg::mrg_beat_t  mrg_beat,
    input logic                msg_valid,
    input logic                msg_ready,
    input hfh_pkg::msg_t       msg,
    input logic                abort_rpt_valid,
    input logic                abort_rpt_ready,
    input hfh_pkg::abort_rpt_t abort_rpt
);

  import hfh_pkg::*;

  logic reported;
  logic emitted;

  assign reported = abort_rpt_valid && abort_rpt_ready;
  assign emitted  = msg_valid && msg_ready;

  split_malformed :
  cover property (@(posedge clk) reported && abort_rpt.malformed);
  split_abort_after_delivery :
  cover property (@(posedge clk) reported && !abort_rpt.malformed && abort_rpt.delivered_any);
  split_abort_before_delivery :
  cover property (@(posedge clk) reported && !abort_rpt.delivered_any);
  split_token_in_order :
  cover property (@(posedge clk) emitted && msg.token);
  split_replay_message :
  cover property (@(posedge clk) emitted && !msg.token && msg.origin == ORIGIN_REPLAY);
  split_full_window :
  cover property (@(posedge clk) emitted && !msg.token && msg.window_bytes == 7'd64);
  split_report_held :
  cover property (@(posedge clk) disable iff (!rst_n) abort_rpt_valid && !abort_rpt_ready);
  split_reset_in_traffic :
  cover property (@(posedge clk) !rst_n && $past(
      rst_n
  ) && $past(
      mrg_beat_valid && !mrg_beat.first
  ));

endmodule

bind hfh_split hfh_split_cover u_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .mrg_beat_valid (mrg_beat_valid),
    .mrg_beat       (mrg_beat),
    .msg_valid      (msg_valid),
    .msg_ready      (msg_ready),
    .msg            (msg),
    .abort_rpt_valid(abort_rpt_valid),
    .abort_rpt_ready(abort_rpt_ready),
    .abort_rpt      (abort_rpt)
);
