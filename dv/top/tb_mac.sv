module tb_mac #(
    parameter int PORT = 0
) (
    input  logic        rx_clk,
    input  logic        rx_rst_n,
    output logic [63:0] tdata,
    output logic [ 7:0] tkeep,
    output logic        tlast,
    output logic        tuser,
    output logic        tvalid,
    input  logic        tready
);

  import tb_top_pkg::*;

  bit      running;
  bit      timed;  // start each frame no earlier than its pcap time
  longint  origin_ps;
  int      gap_percent;  // idle beats after a frame, in percent of its beats
  int      next_frame;
  bit      count_stalls;
  longint  stall_cycles;  // tready low in mid-frame outside resets
  int      frames_cut;

  tb_frame frame;
  int      beat;
  int      idle;

  // CONTROL

  task automatic start(longint origin, bit honour_time, int gap = 0);
    origin_ps = origin;
    timed = honour_time;
    gap_percent = gap;
    running = 1;
  endtask

  task automatic stop();
    running = 0;
  endtask

  function automatic void release_frame(int index);
    port_frames[PORT][index].hold = 0;
  endfunction

  function automatic bit done();
    return next_frame >= port_frames[PORT].size() && frame == null;
  endfunction

  function automatic bit frame_due(tb_frame candidate);
    if (candidate.hold) return 0;
    if (!timed) return 1;
    return $time >= origin_ps + candidate.time_ns * 1000;
  endfunction

  // DRIVER

  initial begin
    tvalid = 0;
    tlast  = 0;
    tuser  = 0;
    tdata  = '0;
    tkeep  = '0;
  end

  always @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      if (frame != null) begin
        frame.reset_cut = 1;
        frame.finished  = 1;
        frames_cut++;
        frame = null;
      end
      tvalid <= 1'b0;
      tlast  <= 1'b0;
      tuser  <= 1'b0;
    end else begin
      // Beat presented in the last cycle
      if (frame != null && tvalid) begin
        if (tready) begin
          frame.beat_cycle[beat] = core_cycle;
          frame.beats_sent = beat + 1;
          if (beat == frame.last_beat()) begin
            frame.finished = 1;
            idle = (frame.beats() * gap_percent) / 100;
            frame = null;
          end else begin
            beat++;
          end
        end else if (count_stalls && beat > 0) begin
          stall_cycles++;
        end
      end

      // Next frame
      if (frame == null) begin
        if (idle > 0) begin
          idle--;
        end else if (running && next_frame < port_frames[PORT].size() && frame_due(
                port_frames[PORT][next_frame]
            )) begin
          frame = port_frames[PORT][next_frame];
          next_frame++;
          beat = 0;
          frame.started = 1;
          frame.beat_cycle = new[frame.beats()];
        end
      end

      if (frame != null) begin
        for (int lane = 0; lane < 8; lane++) begin
          automatic int position = 8 * beat + lane;
          tdata[8*lane+:8] <= position < frame.data.size() ? frame.data[position] : 8'h00;
        end
        if (beat == frame.last_beat()) begin
          automatic int remaining = frame.data.size() - 8 * beat;
          tkeep <= remaining >= 8 ? 8'hFF : 8'((1 << remaining) - 1);
          tlast <= 1'b1;
          tuser <= frame.cut_beat >= 0;
        end else begin
          tkeep <= 8'hFF;
          tlast <= 1'b0;
          tuser <= 1'b0;
        end
        tvalid <= 1'b1;
      end else begin
        tvalid <= 1'b0;
        tlast  <= 1'b0;
        tuser  <= 1'b0;
      end
    end
  end

endmodule
