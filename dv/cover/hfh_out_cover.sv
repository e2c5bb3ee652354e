module hfh_out_cover (
    input logic clk,
    input logic rst_n,
    input logic rec_valid,
    input logic dirty_push_valid,
    input logic m_rec_tvalid,
    input logic m_rec_tready,
    input logic markers_waiting,
    input logic reissue_valid,
    input logic reissue_ready,
    input logic outcome_valid,
    input logic outcome_ready
);

  out_dirty_push_sink_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      dirty_push_valid && m_rec_tvalid && !m_rec_tready);
  out_marker_behind_held_record :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_rec_tvalid && !m_rec_tready && markers_waiting);
  out_reissue_taken :
  cover property (@(posedge clk) disable iff (!rst_n) reissue_valid && reissue_ready);
  out_reissue_waits_for_book :
  cover property (@(posedge clk) disable iff (!rst_n) reissue_valid && !reissue_ready);
  out_outcome_held :
  cover property (@(posedge clk) disable iff (!rst_n) outcome_valid && !outcome_ready);
  out_record_passes_due_marker :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_rec_tvalid && m_rec_tready && outcome_valid && !outcome_ready);
  out_reset_in_traffic :
  cover property (@(posedge clk) !rst_n && $past(rst_n) && $past(rec_valid || m_rec_tvalid));

endmodule

bind hfh_out hfh_out_cover u_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .rec_valid       (rec_valid),
    .dirty_push_valid(dirty_push_valid),
    .m_rec_tvalid    (m_rec_tvalid),
    .m_rec_tready    (m_rec_tready),
    .markers_waiting (markers_held != '0),
    .reissue_valid   (reissue_valid),
    .reissue_ready   (reissue_ready),
    .outcome_valid   (outcome_valid),
    .outcome_ready   (outcome_ready)
);
