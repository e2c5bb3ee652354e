// Event FIFO in a register file, whose read data is the stream's data register.
module hfh_gap_events #(
    parameter type event_t = hfh_pkg::event_t
) (
    input logic clk,
    input logic rst_n,

    input logic push,
    input hfh_gap_pkg::held_event_t push_event,
    output logic [hfh_gap_pkg::EVENT_COUNT_W-1:0] count,  // stored and presented events

    output logic   event_valid,
    input  logic   event_ready,
    output event_t event_beat
);

  import hfh_gap_pkg::*;

  localparam int unsigned PTR_W = $clog2(EVENT_DEPTH);

  logic        [        PTR_W-1:0] write_ptr;
  logic        [        PTR_W-1:0] read_ptr;
  logic        [EVENT_COUNT_W-1:0] stored;  // written and not yet read
  logic                            pop;
  logic                            read;
  held_event_t                     held_out;

  // The register file keeps its read data until the next read, so the presented event is read
  // only when the sink takes the one before it. An event pushed in one cycle can be read in the
  // next, and reaches the stream a cycle after that.
  assign pop   = event_valid && event_ready;
  assign read  = (stored != '0) && (!event_valid || pop);
  assign count = stored + EVENT_COUNT_W'(event_valid);

  hfh_ram_rf #(
      .DEPTH(EVENT_DEPTH),
      .WIDTH($bits(held_event_t))
  ) u_words (
      .write_clk (clk),
      .write     (push),
      .write_addr(write_ptr),
      .wdata     (push_event),
      .read_clk  (clk),
      .read      (read),
      .read_addr (read_ptr),
      .rdata     (held_out)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr   <= '0;
      read_ptr    <= '0;
      stored      <= '0;
      event_valid <= 1'b0;
    end else begin
      if (push) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (read) begin
        read_ptr <= read_ptr + 1'b1;
      end
      stored <= stored + EVENT_COUNT_W'(push) - EVENT_COUNT_W'(read);
      if (read) begin
        event_valid <= 1'b1;
      end else if (pop) begin
        event_valid <= 1'b0;
      end
    end
  end

  always_comb begin
    event_beat         = '0;
    event_beat.stamp   = held_out.stamp;
    event_beat.session = held_out.session;
    event_beat.hi      = held_out.hi;
    event_beat.lo      = held_out.lo;
    event_beat.flags   = held_out.flags;
    event_beat.epoch   = held_out.epoch;
    event_beat.channel = 8'(held_out.channel);
    event_beat.kind    = held_out.kind;
  end

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n) push |-> 32'(stored) < EVENT_DEPTH)
  else $error("hfh_gap_events: push into a full register file");
  assert property (@(posedge clk) disable iff (!rst_n)
      event_valid && !event_ready |=> event_valid && $stable(
      event_beat
  ))
  else $error("hfh_gap_events: event changed while stalled");
`endif

endmodule
