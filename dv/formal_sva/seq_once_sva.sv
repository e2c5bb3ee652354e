// Exactly-once checks of the sequencing proof as concurrent assertions, bound into its harness.
module seq_once_sva #(
    parameter int unsigned QUIET_BOUND = 12
) (
    input logic       clk,
    input logic       rst_n,
    input logic       stopped,
    input logic [1:0] delivered,
    input logic [1:0] declared,
    input logic [2:0] delivered_add,
    input logic [2:0] declared_add,
    input logic       restart,
    input logic       stale_range,
    input logic       owed
);

  // Never delivered twice
  assert property (@(posedge clk) disable iff (!rst_n) delivered != '0 && !restart |->
                   delivered_add == '0)
  else $error("seq_once: tracked sequence delivered again");
  assert property (@(posedge clk) disable iff (!rst_n) delivered_add <= 3'd1)
  else $error("seq_once: tracked sequence delivered twice in one cycle");

  // Never declared twice
  assert property (@(posedge clk) disable iff (!rst_n) declared != '0 |-> declared_add == '0)
  else $error("seq_once: tracked sequence declared again");
  assert property (@(posedge clk) disable iff (!rst_n) declared_add <= 3'd1)
  else $error("seq_once: tracked sequence in two ranges of one operation");

  // Never both
  assert property (@(posedge clk) disable iff (!rst_n) delivered != '0 |-> declared_add == '0)
  else $error("seq_once: delivered sequence declared");
  assert property (@(posedge clk) disable iff (!rst_n) declared != '0 && !restart |->
                   delivered_add == '0)
  else $error("seq_once: declared sequence delivered");
  assert property (@(posedge clk) disable iff (!rst_n) !(delivered_add != '0 && declared_add != '0))
  else $error("seq_once: sequence delivered and declared together");

  // No range of an earlier start
`ifndef SEQ_ONCE_STALE_RANGES
  assert property (@(posedge clk) disable iff (!rst_n) stale_range |-> 1'b0)
  else $error("seq_once: a report of an earlier start declares the tracked sequence");
`endif

  // Settled within the bound once the input stops
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      stopped
  ) |-> ##QUIET_BOUND(!owed || delivered != '0 || declared != '0))
  else $error("seq_once: tracked sequence neither delivered nor declared after the input stopped");

endmodule
