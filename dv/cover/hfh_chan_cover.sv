module hfh_chan_cover #(
    parameter int unsigned PORTS = 4
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic               [PORTS-1:0] lookup_req_valid,
    input logic                           host_rsp_valid,
    input hfh_pkg::host_rsp_t             host_rsp,
    input logic                           stash_insert,
    input logic                           stash_hit,
    input logic                           host_waited
);

  import hfh_pkg::*;

  chan_insert_full :
  cover property (@(posedge clk) host_rsp_valid && host_rsp.status == HOST_FULL);
  chan_not_found :
  cover property (@(posedge clk) host_rsp_valid && host_rsp.status == HOST_NOT_FOUND);
  chan_insert_in_stash :
  cover property (@(posedge clk) stash_insert);
  chan_lookup_stash_hit :
  cover property (@(posedge clk) stash_hit);
  chan_all_ports_look_up :
  cover property (@(posedge clk) disable iff (!rst_n) &lookup_req_valid);
  chan_host_waits_for_lookups :
  cover property (@(posedge clk) host_waited);
  chan_reset_in_traffic :
  cover property (@(posedge clk) !rst_n && $past(rst_n) && $past(lookup_req_valid != '0));

endmodule

bind hfh_chan hfh_chan_cover #(
    .PORTS(PORTS)
) u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .lookup_req_valid(lookup_req_valid),
    .host_rsp_valid(host_rsp_valid),
    .host_rsp(host_rsp),
    .stash_insert    (host_state == HOST_DECIDE && host_op == HOST_MATCH_INSERT && plan_stash &&
                      plan_status == HOST_OK),
    .stash_hit(third_valid && stash_match != '0 && !third_hit && row_match == '0),
    .host_waited(host_waited)
);
