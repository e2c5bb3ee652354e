// Probe bound into every payload port of hfh_arb, logging its handshakes with the engine.
module arb_port_probe #(
    parameter int PORT = 0
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   head_valid,
    input logic                   head_ready,
    input hfh_arb_pkg::head_t     head,
    input logic                   decision_valid,
    input hfh_arb_pkg::decision_t decision,
    input hfh_arb_pkg::page_t     decision_page,
    input logic                   end_valid,
    input logic                   end_ready,
    input hfh_arb_pkg::end_req_t  end_req
);

  import arb_tb_pkg::*;

  int waited;

  initial begin
    waited = 0;
    probes_bound++;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      waited = 0;
    end else begin
      if (head_valid && head_ready) begin
        head_log.push_back('{port: PORT, cycle: now_cycle, waited: waited, head: head});
        waited = 0;
      end else if (head_valid) begin
        waited++;
      end
      if (decision_valid) begin
        decision_log.push_back('{port: PORT, cycle: now_cycle, decision: decision,
                               page: decision_page});
      end
      if (end_valid && end_ready) begin
        end_log.push_back('{port: PORT, cycle: now_cycle, req: end_req});
      end
    end
  end

endmodule

bind hfh_arb_port arb_port_probe #(
    .PORT(PORT)
) u_arb_probe (
    .clk           (clk),
    .rst_n         (rst_n),
    .head_valid    (head_valid),
    .head_ready    (head_ready),
    .head          (head),
    .decision_valid(decision_valid),
    .decision      (decision),
    .decision_page (decision_page),
    .end_valid     (end_valid),
    .end_ready     (end_ready),
    .end_req       (end_req)
);
