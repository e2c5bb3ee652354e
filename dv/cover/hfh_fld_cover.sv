module hfh_fld_cover (
    input logic               clk,
    input logic               rst_n,
    input logic               msg_valid,
    input logic               key_taken,
    input hfh_pkg::lookup_t   lookup,
    input logic               dec_valid,
    input logic               dec_ready,
    input hfh_pkg::dec_t      dec,
    input logic               price_overflow,
    input logic               little_endian,
    input logic               host_req_valid,
    input logic               host_req_ready,
    input hfh_pkg::stat_inc_t stat_inc
);

  import hfh_pkg::*;
  import hfh_cover_pkg::*;

  logic decoded;

  assign decoded = dec_valid && dec_ready && !dec.token;

  fld_quote_two_sided :
  cover property (@(posedge clk) decoded && dec.action == ACT_QUOTE2);
  fld_quote_one_sided :
  cover property (@(posedge clk) decoded && dec.action == ACT_QUOTE1);
  fld_side_clear :
  cover property (@(posedge clk) decoded && dec.action == ACT_CLEAR);
  fld_halt :
  cover property (@(posedge clk) decoded && dec.action == ACT_HALT && dec.halted);
  fld_resume :
  cover property (@(posedge clk) decoded && dec.action == ACT_HALT && !dec.halted);
  fld_ticker_key :
  cover property (@(posedge clk) key_taken && lookup.lookup && lookup.key_kind == KEY_TICKER);
  fld_little_endian :
  cover property (@(posedge clk) disable iff (!rst_n) little_endian);
  fld_price_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) price_overflow);
  fld_skipped :
  cover property (@(posedge clk) chan_stat(stat_inc, STAT_CHAN_SKIPPED));
  fld_host_under_traffic :
  cover property (@(posedge clk) disable iff (!rst_n)
      host_req_valid && host_req_ready && msg_valid);
  fld_reset_in_traffic :
  cover property (@(posedge clk) !rst_n && $past(rst_n) && $past(msg_valid));

endmodule

bind hfh_fld hfh_fld_cover u_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .msg_valid     (msg_valid),
    .key_taken     (lookup_valid && lookup_ready),
    .lookup        (lookup),
    .dec_valid     (dec_valid),
    .dec_ready     (dec_ready),
    .dec           (dec),
    .price_overflow(u_norm.out_load && u_norm.out_overflow && !u_norm.c_item.meta.token),
    .little_endian (a_emit && a_little_endian),
    .host_req_valid(host_req_valid),
    .host_req_ready(host_req_ready),
    .stat_inc      (stat_inc)
);
