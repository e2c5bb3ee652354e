module hfh_sweep_cover (
    input logic clk,
    input logic rst_n,
    input logic step,
    input logic initializing,
    input logic shared_step,
    input logic wraps,
    input logic pass_start_valid,
    input logic pass_end_valid,
    input logic pass_end_ready
);

  sweep_step_serves_two_passes :
  cover property (@(posedge clk) disable iff (!rst_n) step && !initializing && shared_step);
  sweep_pass_over_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) step && !initializing && wraps);
  sweep_start_during_pass :
  cover property (@(posedge clk) disable iff (!rst_n) pass_start_valid && step && !initializing);
  sweep_pass_end_waits :
  cover property (@(posedge clk) disable iff (!rst_n) pass_end_valid && !pass_end_ready);
  sweep_reset_in_pass :
  cover property (@(posedge clk) !rst_n && $past(rst_n) && $past(step && !initializing));

endmodule

bind hfh_sweep hfh_sweep_cover u_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .step            (step),
    .initializing    (initializing),
    .shared_step     ($countones(sweeping) > 1),
    .wraps           (pointer == LAST_INSTRUMENT && sweeping != '0),
    .pass_start_valid(pass_start_valid),
    .pass_end_valid  (pass_end_valid),
    .pass_end_ready  (pass_end_ready)
);
