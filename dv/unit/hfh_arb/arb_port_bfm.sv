// Payload port model: frames become 64-bit beats at the receive rate or as fast as taken.
module arb_port_bfm #(
    parameter int PORT = 0,
    parameter int RX_DEPTH = 511  // beats the receive FIFO holds before an overflow, one kept back
) (
    input logic clk,
    input logic rst_n,

    output logic                  beat_valid,
    input  logic                  beat_ready,
    output hfh_pkg::pay_beat_t    beat,
    output hfh_pkg::pkt_info_t    info,
    output hfh_pkg::replay_desc_t replay
);

  import hfh_pkg::*;
  import arb_tb_pkg::*;

  typedef struct {
    pay_beat_t    beat;
    pkt_info_t    info;
    replay_desc_t replay;
  } queued_beat_t;

  Frame frames[$];
  replay_desc_t descs[$];
  queued_beat_t fifo[$];
  int line_rate;  // 1: beats arrive at 390.625 MHz and wait in a bounded FIFO
  int paced;  // 1: at line rate, idle slots after each frame hold the payload to 0.5 words a cycle
  int idle_percent;  // free mode: chance of an idle cycle on the port
  int empty_close;  // 1: an aborted frame ends with an empty beat, as hfh_hdr sends it
  int rx_depth;  // RX_DEPTH unless a test sets a smaller FIFO
  int overflows;
  int fifo_peak;  // deepest the FIFO has been at line rate
  int beats_sent;
  int frames_sent;
  longint cycle;
  int phase;
  int pos;
  bit in_frame;
  int pre_slots;
  Frame current;
  replay_desc_t current_desc;
  int unsigned seed;

  initial begin
    cycle        = 0;
    line_rate    = 0;
    paced        = 0;
    idle_percent = 0;
    empty_close  = 0;
    overflows    = 0;
    fifo_peak    = 0;
    rx_depth     = RX_DEPTH;
    beats_sent   = 0;
    frames_sent  = 0;
    in_frame     = 0;
    phase        = 0;
    seed         = 32'(PORT * 7919 + 17);
  end

  function automatic void push(input Frame frame);
    frames.push_back(frame);
  endfunction

  function automatic void push_replay(input Frame frame, input replay_desc_t desc);
    frames.push_back(frame);
    descs.push_back(desc);
  endfunction

  function automatic bit idle();
    return frames.size() == 0 && fifo.size() == 0 && !in_frame && !beat_valid;
  endfunction

  function automatic void flush();
    frames.delete();
    descs.delete();
    fifo.delete();
    in_frame  = 0;
    overflows = 0;
    fifo_peak = 0;
    rx_depth  = RX_DEPTH;
  endfunction

  // One beat of the frame in progress enters the FIFO
  function automatic void produce_beat();
    queued_beat_t q;
    int           total;
    int           stop;
    total = current.payload.size();
    stop  = (current.cut_bytes > 0 && current.cut_bytes < total) ? current.cut_bytes : total;
    // hfh_hdr sends only whole words of an aborted frame ahead of its empty close beat, and
    // nothing at all when no whole word came
    if (empty_close != 0 && current.aborted) begin
      stop = stop - stop % 8;
      if (stop == 0) begin
        in_frame = 0;
        return;
      end
    end
    q = '{default: '0};
    q.beat.first = (pos == 0);
    for (int lane = 0; lane < 8; lane++) begin
      if (pos + lane < stop) begin
        q.beat.data[8*lane+:8] = current.payload[pos+lane];
        q.beat.keep[lane]      = 1'b1;
      end
    end
    if (stop == 0) begin
      q.beat.keep[0] = 1'b1;
    end
    pos += 8;
    q.beat.last      = (pos >= stop);
    q.beat.aborted   = q.beat.last && current.aborted;
    q.info.channel   = chan_t'(current.channel);
    q.info.line      = current.line;
    q.info.udp_bytes = 16'(total);
    q.info.stamp     = time_t'(cycle);
    q.replay         = current_desc;
    if (line_rate != 0 && fifo.size() >= rx_depth) begin
      // The receive FIFO is full: the beat is lost and a frame already begun closes with an
      // abort mark. A frame refused at its first beat leaves nothing.
      overflows++;
      if (!q.beat.first && empty_close != 0) begin
        fifo.push_back(close_beat(q));
      end else if (!q.beat.first && fifo.size() > 0) begin
        fifo[$].beat.last    = 1'b1;
        fifo[$].beat.aborted = 1'b1;
      end
      in_frame = 0;
      return;
    end
    if (empty_close != 0 && q.beat.aborted) begin
      q.beat.last    = 1'b0;
      q.beat.aborted = 1'b0;
      fifo.push_back(q);
      q = close_beat(q);
    end
    fifo.push_back(q);
    if (fifo.size() > fifo_peak) begin
      fifo_peak = fifo.size();
    end
    if (q.beat.last) begin
      in_frame = 0;
      frames_sent++;
    end
  endfunction

  // Empty last beat with the abort mark. The receive FIFO keeps a slot back for it.
  function automatic queued_beat_t close_beat(input queued_beat_t from);
    queued_beat_t q;
    q              = from;
    q.beat.data    = '0;
    q.beat.keep    = '0;
    q.beat.first   = 1'b0;
    q.beat.last    = 1'b1;
    q.beat.aborted = 1'b1;
    return q;
  endfunction

  // PRODUCER AND CONSUMER
  // One clocked process with registered outputs, so the block samples what was offered before the edge.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
      beat       <= '0;
      info       <= '0;
      replay     <= '0;
      fifo.delete();
      in_frame = 0;
    end else begin
      cycle = cycle + 1;

      if (!in_frame && frames.size() > 0) begin
        current      = frames.pop_front();
        current_desc = (descs.size() > 0) ? descs.pop_front() : '0;
        in_frame     = 1;
        pos          = 0;
        // Ethernet, IPv4 and UDP headers, FCS, preamble and gap take 66 bytes of wire time.
        // Paced, a frame of n words takes 2n core cycles, or 0.302 n idle slots at line rate,
        // which is 19.2 Gb/s of payload.
        pre_slots    = ((line_rate != 0) ? 9 : 0) + current.gap;
        if (line_rate != 0 && paced != 0) begin
          int words;
          words = (current.payload.size() + 7) / 8;
          if ((words * 302 + 999) / 1000 > 9) begin
            pre_slots = (words * 302 + 999) / 1000 + current.gap;
          end
        end
      end
      if (line_rate != 0) begin
        // 390.625 / 600 of a beat slot per core cycle
        phase = phase + 3125;
        if (phase >= 4800) begin
          phase = phase - 4800;
          if (in_frame && pre_slots > 0) begin
            pre_slots--;
          end else if (in_frame) begin
            produce_beat();
          end
        end
      end else if (in_frame && pre_slots > 0) begin
        pre_slots--;
      end else begin
        while (in_frame && fifo.size() < 4) begin
          produce_beat();
        end
      end

      if (beat_valid && beat_ready) begin
        void'(fifo.pop_front());
        beats_sent++;
      end
      if (!(beat_valid && !beat_ready)) begin
        if (fifo.size() > 0 && ($urandom(seed) % 100) >= idle_percent) begin
          beat_valid <= 1'b1;
          beat       <= fifo[0].beat;
          info       <= fifo[0].info;
          replay     <= fifo[0].replay;
        end else begin
          beat_valid <= 1'b0;
        end
        seed = seed + 32'h9E37;
      end
    end
  end

endmodule
