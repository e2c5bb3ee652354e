module hfh_rx_cover (
    input logic clk,
    input logic rst_n,
    input logic rx_clk,
    input logic rx_rst_n,
    input logic s_axis_tvalid,
    input logic s_axis_tready,
    input logic s_axis_tlast,
    input logic s_axis_tuser,
    input logic write_data,
    input logic write_close,
    input logic refuse,
    input logic mid_frame,
    input logic out_open,
    input logic load_close
);

  // RECEIVE SIDE
  rx_fcs_error :
  cover property (@(posedge rx_clk) write_data && s_axis_tlast && s_axis_tuser);
  rx_overflow_cut :
  cover property (@(posedge rx_clk) write_close);
  rx_overflow_refused :
  cover property (@(posedge rx_clk) refuse);

  // The flops behind these resets clear asynchronously, so the state is taken from the last edge
  rx_reset_alone_mid_frame :
  cover property (@(posedge rx_clk) rst_n && !rx_rst_n && $past(rx_rst_n) && $past(mid_frame));
  rx_beat_waits_for_ready :
  cover property (@(posedge rx_clk) s_axis_tvalid && s_axis_tready && $past(
      s_axis_tvalid && !s_axis_tready
  ));

  // CORE SIDE
  rx_core_reset_alone_mid_frame :
  cover property (@(posedge clk) rx_rst_n && !rst_n && $past(rst_n) && $past(out_open));
  rx_reset_closes_frame :
  cover property (@(posedge clk) load_close);

endmodule

bind hfh_rx hfh_rx_cover u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .rx_clk       (rx_clk),
    .rx_rst_n     (rx_rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tlast (s_axis_tlast),
    .s_axis_tuser (s_axis_tuser),
    .write_data   (write_data),
    .write_close  (write_close),
    .refuse       (refuse),
    .mid_frame    (mid_frame),
    .out_open     (out_open),
    .load_close   (load_close)
);
