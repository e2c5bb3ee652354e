module tb_sink #(
    parameter int    WIDTH = 320,
    parameter string NAME  = "sink"
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] tdata,
    input  logic             tvalid,
    output logic             tready
);

  import tb_top_pkg::*;

  stream_beat_t             beats                                                   [$];
  int                       ready_percent = 100;
  int                       pattern_off;  // cycles held in each stretch, 0 for none
  int                       pattern_on;
  longint                   pattern_base;
  int                       protocol_errors;

  bit                       pending;
  longint                   pending_since;
  logic         [WIDTH-1:0] pending_data;

  // CONTROL

  function automatic void set_ready(int percent);
    ready_percent = percent;
    pattern_off   = 0;
  endfunction

  function automatic void set_stretches(int off_cycles, int on_cycles, int percent = 100);
    pattern_off = off_cycles;
    pattern_on = on_cycles;
    pattern_base = core_cycle;
    ready_percent = percent;
  endfunction

  function automatic bit ready_now();
    if (pattern_off > 0 && (core_cycle - pattern_base) % (pattern_off + pattern_on) < pattern_off)
      return 0;
    return ready_percent >= 100 || $urandom_range(99) < ready_percent;
  endfunction

  function automatic longint last_accept();
    return beats.size() == 0 ? -1 : beats[$].accept_cycle;
  endfunction

  // CAPTURE AND PROTOCOL CHECK

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tready <= 1'b0;
      pending = 0;
    end else begin
      if (tvalid && tready) begin
        beats.push_back('{data: 320'(tdata), valid_cycle: pending ? pending_since : core_cycle,
                        accept_cycle: core_cycle});
        if (pending && tdata != pending_data) begin
          protocol_errors++;
          $error("%s: tdata changed while stalled at cycle %0d", NAME, core_cycle);
        end
        pending = 0;
      end else if (tvalid) begin
        if (!pending) begin
          pending = 1;
          pending_since = core_cycle;
          pending_data = tdata;
        end else if (tdata != pending_data) begin
          protocol_errors++;
          $error("%s: tdata changed while stalled at cycle %0d", NAME, core_cycle);
          pending_data = tdata;
        end
      end else if (pending) begin
        protocol_errors++;
        $error("%s: tvalid dropped without a transfer at cycle %0d", NAME, core_cycle);
        pending = 0;
      end
      tready <= ready_now();
    end
  end

endmodule
