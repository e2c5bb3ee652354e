module hfh_sym_cover (
    input logic               clk,
    input logic               rst_n,
    input logic               dec_valid,
    input logic               ticker_hit,
    input logic               host_req_valid,
    input logic               host_req_ready,
    input logic               host_rsp_valid,
    input hfh_pkg::host_rsp_t host_rsp,
    input hfh_pkg::stat_inc_t stat_inc
);

  import hfh_pkg::*;
  import hfh_cover_pkg::*;

  sym_ticker_hit :
  cover property (@(posedge clk) disable iff (!rst_n) ticker_hit);
  sym_unmapped_skipped :
  cover property (@(posedge clk) chan_stat(stat_inc, STAT_CHAN_SKIPPED));
  sym_ticker_full :
  cover property (@(posedge clk) host_rsp_valid && host_rsp.status == HOST_FULL);
  sym_ticker_not_found :
  cover property (@(posedge clk) host_rsp_valid && host_rsp.status == HOST_NOT_FOUND);
  sym_host_under_traffic :
  cover property (@(posedge clk) disable iff (!rst_n)
      host_req_valid && host_req_ready && dec_valid);
  sym_reset_in_traffic :
  cover property (@(posedge clk) !rst_n && $past(rst_n) && $past(dec_valid));

endmodule

module hfh_sym_ticker_cover (
    input logic clk,
    input logic rst_n,
    input logic lookup_finds_motion,
    input logic stash_used,
    input logic motion_valid
);

  sym_lookup_sees_key_in_motion :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_finds_motion);
  sym_stash_used :
  cover property (@(posedge clk) disable iff (!rst_n) stash_used);
  sym_eviction_chain :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(motion_valid));

endmodule

bind hfh_sym hfh_sym_cover u_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .dec_valid     (dec_valid),
    .ticker_hit    (s2_valid && s2_kind == LOOKUP_TICKER && s2_hit),
    .host_req_valid(host_req_valid),
    .host_req_ready(host_req_ready),
    .host_rsp_valid(host_rsp_valid),
    .host_rsp      (host_rsp),
    .stat_inc      (stat_inc)
);

bind hfh_sym_ticker hfh_sym_ticker_cover u_cover (
    .clk                (clk),
    .rst_n              (rst_n),
    .lookup_finds_motion(lookup_read && motion_hit),
    .stash_used         (lookup_read && stash_hit != '0),
    .motion_valid       (motion_valid)
);
