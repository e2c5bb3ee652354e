// Hole event FIFO of the engine: the events of one operation are written as a pair.
module hfh_arb_engine_events #(
    parameter type hole_evt_t = hfh_pkg::hole_evt_t,
    localparam int unsigned COUNT_W = $clog2(hfh_arb_pkg::EVENT_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic            push,
    input logic      [1:0] push_valid,     // which events of the pair exist
    input hole_evt_t       push_events[2],

    output logic                    hole_evt_valid,
    input  logic                    hole_evt_ready,
    output hole_evt_t               hole_evt,
    output logic      [COUNT_W-1:0] used             // pairs held, the one shown included
);

  import hfh_arb_pkg::*;

  localparam int unsigned ENTRY_W = $bits(hole_evt_t) + 1;
  localparam int unsigned PTR_W = hfh_pkg::clog2_min1(EVENT_DEPTH);

  logic      [  PTR_W-1:0] write_ptr;
  logic      [  PTR_W-1:0] read_ptr;
  logic      [COUNT_W-1:0] stored;  // pairs in the banks not yet read out
  logic                    shown;  // a pair sits at the bank outputs
  logic                    second;  // its first event has gone
  logic                    load;
  logic                    pop;
  logic                    fifo_valid;
  logic                    fifo_ready;
  hole_evt_t               fifo_event;
  logic                    take_in;
  logic                    out_free;
  logic                    spare_valid;
  hole_evt_t               spare_event;
  logic                    pair_done;
  logic                    show_first;
  logic      [ENTRY_W-1:0] bank_rdata                                     [2];
  hole_evt_t               bank_event                                     [2];
  logic                    bank_valid                                     [2];

  // BANKS
  // One bank holds the first event of each pair and one the second, each with a valid bit, so
  // two events enter in a cycle through write ports of their own.
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    hfh_ram_rf #(
        .DEPTH(EVENT_DEPTH),
        .WIDTH(ENTRY_W)
    ) u_bank (
        .write_clk (clk),
        .write     (push),
        .write_addr(write_ptr),
        .wdata     ({push_valid[bank], push_events[bank]}),
        .read_clk  (clk),
        .read      (load),
        .read_addr (read_ptr),
        .rdata     (bank_rdata[bank])
    );
    assign bank_valid[bank] = bank_rdata[bank][ENTRY_W-1];
    assign bank_event[bank] = hole_evt_t'(bank_rdata[bank][ENTRY_W-2:0]);
  end

  // OUTPUT
  // A pair is read into the bank outputs, which hold it while its events leave in turn.
  assign show_first = !second && bank_valid[0];
  assign fifo_valid = shown;
  assign fifo_event = show_first ? bank_event[0] : bank_event[1];
  assign pop        = shown && fifo_ready;
  assign pair_done  = pop && (!show_first || !bank_valid[1]);
  assign load       = (stored != '0) && (!shown || pair_done);
  assign used       = stored + COUNT_W'(shown);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      stored    <= '0;
      shown     <= 1'b0;
      second    <= 1'b0;
    end else begin
      write_ptr <= write_ptr + PTR_W'(push);
      read_ptr  <= read_ptr + PTR_W'(load);
      stored    <= stored + COUNT_W'(push) - COUNT_W'(load);
      if (load) begin
        shown  <= 1'b1;
        second <= 1'b0;
      end else if (pair_done) begin
        shown <= 1'b0;
      end else if (pop) begin
        second <= 1'b1;
      end
    end
  end

  // OUTPUT REGISTER
  // Events leave from flops with a spare entry behind them, so no path runs from the bank
  // outputs into hfh_gap and the ready of hfh_gap only loads registers here.
  assign fifo_ready = !spare_valid;
  assign take_in    = fifo_valid && fifo_ready;
  assign out_free   = !hole_evt_valid || hole_evt_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hole_evt_valid <= 1'b0;
      spare_valid    <= 1'b0;
    end else begin
      if (out_free) begin
        hole_evt_valid <= spare_valid || take_in;
      end
      spare_valid <= spare_valid ? !out_free : (take_in && !out_free);
    end
  end

  always_ff @(posedge clk) begin
    if (out_free) begin
      hole_evt <= spare_valid ? spare_event : fifo_event;
    end
    if (take_in && !out_free) begin
      spare_event <= fifo_event;
    end
  end

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n) used <= COUNT_W'(EVENT_DEPTH))
  else $error("hfh_arb_engine_events: overflow");
  assert property (@(posedge clk) disable iff (!rst_n) push |-> push_valid != '0)
  else $error("hfh_arb_engine_events: empty pair pushed");
  assert property (@(posedge clk) disable iff (!rst_n) shown |-> bank_valid[0] || bank_valid[1])
  else $error("hfh_arb_engine_events: empty pair shown");
  assert property (@(posedge clk) disable iff (!rst_n) spare_valid |-> hole_evt_valid)
  else $error("hfh_arb_engine_events: spare event without an event shown");
  assert property (@(posedge clk) disable iff (!rst_n) hole_evt_valid && !hole_evt_ready |=>
                   hole_evt_valid && $stable(
      hole_evt
  ))
  else $error("hfh_arb_engine_events: hole event withdrawn");
`endif

endmodule
