module hfh_hdr_cover (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     beat_valid,
    input logic                     accepted,
    input logic                     with_vlan,
    input logic                     with_options,
    input logic                     padding,
    input logic                     pay_valid,
    input logic                     pay_ready,
    input hfh_pkg::pay_beat_t       pay,
    input hfh_pkg::stat_inc_t [1:0] stat_inc
);

  import hfh_pkg::*;
  import hfh_cover_pkg::*;

  hdr_header_drop :
  cover property (@(posedge clk) port_stat(stat_inc[0], STAT_PORT_HDR_DROP));
  hdr_match_miss :
  cover property (@(posedge clk) port_stat(stat_inc[1], STAT_PORT_MISS));
  hdr_vlan_accepted :
  cover property (@(posedge clk) accepted && with_vlan);
  hdr_options_accepted :
  cover property (@(posedge clk) accepted && with_options);
  hdr_padding_skipped :
  cover property (@(posedge clk) padding);
  hdr_abort_after_payload :
  cover property (@(posedge clk) pay_valid && pay_ready && pay.last && pay.aborted && !pay.first);
  hdr_reset_in_traffic :
  cover property (@(posedge clk) !rst_n && $past(rst_n) && $past(beat_valid));

endmodule

bind hfh_hdr hfh_hdr_cover u_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .beat_valid  (beat_valid),
    .accepted    (decided && checksum_ok && hit && consume),
    .with_vlan   (vlan),
    .with_options(ihl > 4'd5),
    .padding     (state == PADDING && consume),
    .pay_valid   (pay_valid),
    .pay_ready   (pay_ready),
    .pay         (pay),
    .stat_inc    (stat_inc)
);
