// Replay port: header capture, admission request, and forwarding or dropping of each packet.
module hfh_gap_replay #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    parameter type replay_desc_t = hfh_pkg::replay_desc_t
) (
    input logic clk,
    input logic rst_n,

    // Configuration copy of the packet's channel
    output logic replay_read,
    output logic [hfh_pkg::clog2_min1(CFG.channels)-1:0] replay_channel,
    input logic replay_grant,
    // The wait window and the timeout are read by the timer and the engine
    /* verilator lint_off UNUSEDSIGNAL */
    input hfh_gap_pkg::gap_cfg_t cfg_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // Only the header fields of a template are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input hfh_pkg::template_t templates[CFG.templates],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic accept,  // out of reset and initialized
    input hfh_pkg::time_t now_time,
    // A token or an admitted packet of the channel is out
    input logic [hfh_pkg::MAX_CHANNELS-1:0] channel_held,

    input  logic                                    replay_tvalid,
    output logic                                    replay_tready,
    input  logic           [hfh_pkg::RX_DATA_W-1:0] replay_tdata,
    input  logic           [hfh_pkg::RX_KEEP_W-1:0] replay_tkeep,
    input  logic                                    replay_tlast,
    input  hfh_pkg::chan_t                          replay_tdest,

    output logic                     req_valid,
    input  logic                     req_ready,
    output hfh_gap_pkg::replay_req_t req,
    input  logic                     rsp_valid,
    input  hfh_gap_pkg::replay_rsp_t rsp,

    output logic               replay_beat_valid,
    input  logic               replay_beat_ready,
    output hfh_pkg::pay_beat_t replay_beat,
    output replay_desc_t       replay_desc,

    output hfh_pkg::stat_inc_t stat_inc
);

  import hfh_pkg::*;
  import hfh_gap_pkg::*;

  localparam int unsigned CHANNELS = CFG.channels;
  localparam int unsigned CHAN_IDX_W = clog2_min1(CHANNELS);
  localparam int unsigned TMPL_IDX_W = clog2_min1(CFG.templates);
  localparam int unsigned HOLD_PTR_W = $clog2(HOLD_BEATS);
  localparam int unsigned HOLD_COUNT_W = HOLD_PTR_W + 1;
  localparam int unsigned BYTE_POS_W = 9;

  typedef enum logic [3:0] {
    PORT_IDLE,
    PORT_CONFIG,   // channel configuration read
    PORT_CHECK,
    PORT_COLLECT,  // header beats into the hold buffer
    PORT_EXTRACT,  // seq, count and session read two beats each
    PORT_ASK,      // waiting for the channel's token and the engine
    PORT_ANSWER,
    PORT_SEND,
    PORT_DROP
  } port_state_e;

  typedef struct packed {
    logic   little_endian;
    field_t seq;
    field_t count;
    field_t session;
  } header_layout_t;

  typedef struct packed {
    logic [RX_DATA_W-1:0] data;
    logic [RX_KEEP_W-1:0] keep;
    logic                 last;
  } held_t;

  port_state_e state;
  held_t hold_in;
  held_t hold_out;  // register file read data
  logic hold_write;
  logic hold_read;
  logic [HOLD_PTR_W-1:0] hold_read_addr;
  logic [HOLD_PTR_W-1:0] write_ptr;
  logic [HOLD_PTR_W-1:0] read_ptr;  // next beat to forward
  logic [HOLD_COUNT_W-1:0] held;
  logic out_valid;  // a forwarded beat waits in the read data
  logic fetch;
  logic [RX_DATA_W-1:0] low_beat;  // first of the two beats around a field
  logic low_zero;
  logic high_zero;
  logic [3:0] last_kept;  // kept bytes of the packet's last beat
  logic last_in;  // the packet's last beat is in the buffer or was dropped
  logic sent_first;
  logic take_in;
  logic take_out;
  chan_t channel;
  header_layout_t headers[CFG.templates];
  header_layout_t chosen;  // of the template in the configuration read data
  header_layout_t layout;  // of the packet's template
  logic [BYTE_POS_W-1:0] seq_end;
  logic [BYTE_POS_W-1:0] count_end;
  logic [BYTE_POS_W-1:0] session_end;
  logic [BYTE_POS_W-1:0] need_end;  // end of the packet's header fields
  logic header_in;  // the held beats cover them
  logic [BYTE_POS_W-1:0] held_bytes;
  logic [2:0] step;
  logic [4:0] read_beat;  // first beat of the field whose beats are read
  field_t field;  // field whose value is formed
  logic [63:0] value;
  seq_t first_seq;
  seq_t stop;
  count_t count_value;
  session_t session;
  seq_t desc_first;
  count_t desc_skip;
  count_t desc_count;
  logic desc_epoch;
  time_t first_stamp;  // ptp_time when the first beat was taken
  logic drop_no_channel;
  tmpl_t chan_template;  // configuration of the packet's channel
  venue_t chan_venue;
  key_kind_e chan_key_kind;
  logic chan_every_change;

  function automatic logic [3:0] capped(input logic [3:0] bytes);
    return (bytes > 4'd8) ? 4'd8 : bytes;
  endfunction

  function automatic logic [BYTE_POS_W-1:0] field_end(input field_t header_field);
    // Arms that leave the function by return are not counted by Verilator 5.052.
    // verilator coverage_off
    if (header_field.bytes == '0) begin
      return '0;
    end
    // verilator coverage_on
    return BYTE_POS_W'(header_field.offset) + BYTE_POS_W'(capped(header_field.bytes));
  endfunction

  // FIELD EXTRACTION
  // Each field takes two register file reads, the beat that holds its first byte and the next.
  // The value is formed in the cycle the second beat returns, shifted to the field's first byte
  // in the layout's byte order.
  always_comb begin
    unique case (step[2:1])
      2'd0: read_beat = layout.seq.offset[7:3];
      2'd1: read_beat = layout.count.offset[7:3];
      default: read_beat = layout.session.offset[7:3];
    endcase
    unique case (step[2:1])
      2'd1: field = layout.seq;
      2'd2: field = layout.count;
      default: field = layout.session;
    endcase
  end

  always_comb begin
    logic [2*RX_DATA_W-1:0] pair;
    logic [  RX_DATA_W-1:0] window;
    logic [  RX_DATA_W-1:0] reversed;
    logic [            3:0] width;
    width = capped(field.bytes);
    pair[RX_DATA_W-1:0] = low_zero ? '0 : low_beat;
    pair[2*RX_DATA_W-1:RX_DATA_W] = high_zero ? '0 : hold_out.data;
    window = RX_DATA_W'(pair >> {field.offset[2:0], 3'b000});
    for (int index = 0; index < 8; index++) begin
      if (4'(index) >= width) begin
        window[8*index+:8] = 8'h00;
      end
      reversed[8*(7-index)+:8] = window[8*index+:8];
    end
    if (width == '0) begin
      value = '0;
    end else if (layout.little_endian) begin
      value = window;
    end else begin
      value = reversed >> {4'd8 - width, 3'b000};
    end
  end

  assign hold_read_addr = read_beat[HOLD_PTR_W-1:0] + HOLD_PTR_W'(step[0]);

  always_ff @(posedge clk) begin
    if (state == PORT_EXTRACT && !step[0]) begin
      high_zero <= (read_beat >= 5'(HOLD_BEATS - 1));
    end
    if (state == PORT_EXTRACT && step[0]) begin
      low_beat <= hold_out.data;
      low_zero <= (read_beat >= 5'(HOLD_BEATS));
    end
  end

  // HOLD BUFFER
  // A first beat is taken before its channel is known, so the ready depends on registers only.
  // The packet then waits in PORT_CONFIG while its channel is held.
  always_comb begin
    replay_tready = 1'b0;
    unique case (state)
      PORT_IDLE: begin
        replay_tready = accept;
      end
      PORT_COLLECT, PORT_SEND: begin
        replay_tready = !last_in && (held != HOLD_COUNT_W'(HOLD_BEATS)) &&
            !(state == PORT_COLLECT && header_in);
      end
      PORT_DROP: begin
        replay_tready = !last_in;
      end
      default: begin
      end
    endcase
  end

  assign take_in = replay_tvalid && replay_tready;
  assign take_out = replay_beat_valid && replay_beat_ready;
  assign held_bytes = BYTE_POS_W'({held, 3'b000});

  assign hold_write = take_in && state != PORT_DROP;
  assign hold_in = '{data: replay_tdata, keep: replay_tkeep, last: replay_tlast};

  // A beat is fetched for forwarding when the read data is free or being taken. The fetch never
  // reads the word written in the same cycle, because held counts only beats already written.
  assign fetch = (state == PORT_SEND) && (held != HOLD_COUNT_W'(out_valid)) &&
      (!out_valid || take_out);
  assign hold_read = fetch || (state == PORT_EXTRACT && step != 3'd6 && step != 3'd7);

  hfh_ram_rf #(
      .DEPTH(HOLD_BEATS),
      .WIDTH($bits(held_t))
  ) u_hold (
      .write_clk (clk),
      .write     (hold_write),
      .write_addr((state == PORT_IDLE) ? '0 : write_ptr),
      .wdata     (hold_in),
      .read_clk  (clk),
      .read      (hold_read),
      .read_addr ((state == PORT_SEND) ? read_ptr : hold_read_addr),
      .rdata     (hold_out)
  );

  always_ff @(posedge clk) begin
    if (hold_write && replay_tlast) begin
      last_kept <= 4'($countones(replay_tkeep));
    end
  end

  // PACKET STATE
  assign drop_no_channel = (32'(replay_tdest) >= CHANNELS);
  assign replay_read = (state == PORT_CONFIG) && !channel_held[channel];
  assign replay_channel = channel[CHAN_IDX_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= PORT_IDLE;
      write_ptr  <= '0;
      read_ptr   <= '0;
      held       <= '0;
      out_valid  <= 1'b0;
      last_in    <= 1'b0;
      sent_first <= 1'b0;
      step       <= '0;
      channel    <= '0;
      stat_inc   <= '0;
    end else begin
      if (fetch) begin
        read_ptr  <= read_ptr + 1'b1;
        out_valid <= 1'b1;
      end else if (take_out) begin
        out_valid <= 1'b0;
      end
      stat_inc <= '0;
      if (take_in && state != PORT_DROP && state != PORT_IDLE) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (take_in && replay_tlast) begin
        last_in <= 1'b1;
      end
      if (take_out) begin
        sent_first <= 1'b1;
      end
      held <= held + HOLD_COUNT_W'(take_in && state != PORT_DROP && state != PORT_IDLE) -
          HOLD_COUNT_W'(take_out);

      unique case (state)
        PORT_IDLE: begin
          if (take_in) begin
            channel    <= replay_tdest;
            write_ptr  <= HOLD_PTR_W'(1);
            read_ptr   <= '0;
            held       <= HOLD_COUNT_W'(1);
            last_in    <= replay_tlast;
            sent_first <= 1'b0;
            step       <= '0;
            if (drop_no_channel) begin
              stat_inc <= '{valid: 1'b1, id: STAT_ID_W'(GLOBAL_STAT_BASE + STAT_REPLAY_NO_CHAN)};
              state    <= PORT_DROP;
            end else begin
              state <= PORT_CONFIG;
            end
          end
        end

        PORT_CONFIG: begin
          if (replay_grant) begin
            state <= PORT_CHECK;
          end
        end

        PORT_CHECK: begin
          if (!cfg_data.enable) begin
            stat_inc <= '{valid: 1'b1, id: STAT_ID_W'(GLOBAL_STAT_BASE + STAT_REPLAY_NO_CHAN)};
            state    <= PORT_DROP;
          end else if (!cfg_data.replay_on) begin
            stat_inc <= drop_stat();
            state    <= PORT_DROP;
          end else begin
            state <= PORT_COLLECT;
          end
        end

        PORT_COLLECT: begin
          if (last_in || header_in || held == HOLD_COUNT_W'(HOLD_BEATS)) begin
            state <= PORT_EXTRACT;
          end
        end

        PORT_EXTRACT: begin
          step <= step + 1'b1;
          if (step == 3'd7) begin
            // A header past the hold buffer or past the packet cannot be read
            if (need_end > BYTE_POS_W'(8 * HOLD_BEATS) || held_bytes < need_end ||
                (last_in && !header_fits())) begin
              stat_inc <= drop_stat();
              state    <= PORT_DROP;
            end else begin
              state <= PORT_ASK;
            end
          end
        end

        PORT_ASK: begin
          if (req_valid && req_ready) begin
            state <= PORT_ANSWER;
          end
        end

        PORT_ANSWER: begin
          if (rsp_valid) begin
            if (rsp.admit) begin
              state <= PORT_SEND;
            end else begin
              stat_inc <= drop_stat();
              state    <= PORT_DROP;
            end
          end
        end

        PORT_SEND: begin
          if (take_out && replay_beat.last) begin
            state <= PORT_IDLE;
          end
        end

        PORT_DROP: begin
          // Held beats are discarded and the rest of the packet is taken one beat a cycle
          held <= '0;
          if (last_in || (take_in && replay_tlast)) begin
            state <= PORT_IDLE;
          end
        end

        // Unreachable, because the port state is reset and takes named states only.
        // verilator coverage_off
        default: begin
          state <= PORT_IDLE;
        end
        // verilator coverage_on
      endcase
    end
  end

  // The last held beat may be partial, so the header must fit in its kept bytes
  function automatic logic header_fits();
    logic [BYTE_POS_W-1:0] kept;
    kept = held_bytes - BYTE_POS_W'(8) + BYTE_POS_W'(last_kept);
    return need_end <= kept;
  endfunction

  function automatic stat_inc_t drop_stat();
    return
    '{valid: 1'b1, id: STAT_ID_W'(CHAN_STAT_BASE + 16 * 32'(channel) + STAT_CHAN_REPLAY_DROP)}
    ;
  endfunction

  // HEADER FIELDS
  always_comb begin
    for (int index = 0; index < CFG.templates; index++) begin
      headers[index].little_endian = templates[index].little_endian;
      headers[index].seq           = templates[index].seq;
      headers[index].count         = templates[index].count;
      headers[index].session       = templates[index].session;
    end
  end

  // The packet's header layout and field ends are registered from its template in PORT_CHECK,
  // so no path runs from the templates input past the template select. The ready compares the
  // held bytes with each field end rather than with their maximum, which keeps it short.
  assign chosen = headers[cfg_data.template_id[TMPL_IDX_W-1:0]];
  assign header_in = (held_bytes >= seq_end) && (held_bytes >= count_end) &&
      (held_bytes >= session_end);

  always_comb begin
    need_end = seq_end;
    if (count_end > need_end) begin
      need_end = count_end;
    end
    if (session_end > need_end) begin
      need_end = session_end;
    end
  end

  always_ff @(posedge clk) begin
    if (state == PORT_EXTRACT) begin
      unique case (step)
        3'd2: first_seq <= value;
        3'd4: count_value <= value[COUNT_W-1:0];
        3'd6: session <= value;
        default: begin
        end
      endcase
    end
    if (state == PORT_EXTRACT && step == 3'd7) begin
      stop <= first_seq + seq_t'(count_value);
    end
    if (rsp_valid && rsp.admit) begin
      desc_first <= rsp.first_seq;
      desc_skip  <= rsp.first_seq[COUNT_W-1:0] - first_seq[COUNT_W-1:0];
      desc_count <= rsp.count;
      desc_epoch <= rsp.epoch;
    end
    if (state == PORT_CHECK) begin
      layout            <= chosen;
      seq_end           <= field_end(chosen.seq);
      count_end         <= field_end(chosen.count);
      session_end       <= field_end(chosen.session);
      chan_template     <= cfg_data.template_id;
      chan_venue        <= cfg_data.venue;
      chan_key_kind     <= cfg_data.key_kind;
      chan_every_change <= cfg_data.every_change;
    end
    if (state == PORT_IDLE && take_in) begin
      first_stamp <= now_time;
    end
  end

  assign req_valid           = (state == PORT_ASK) && !channel_held[channel];
  assign req.channel         = channel;
  assign req.first           = first_seq;
  assign req.session         = session;
  assign req.stop            = stop;

  // FORWARDING
  // A forwarded beat is fetched only while sending, and the state leaves PORT_SEND only as the
  // last beat is taken, so the valid is the read data flag alone.
  assign replay_beat_valid   = out_valid;
  assign replay_beat.data    = hold_out.data;
  assign replay_beat.keep    = hold_out.keep;
  assign replay_beat.last    = hold_out.last;
  assign replay_beat.first   = !sent_first;
  assign replay_beat.aborted = 1'b0;

  // The descriptor is read with the first beat only. Its fields stay in the registers they were
  // formed in, which hold until the next packet reaches the same step.
  always_comb begin
    replay_desc              = '0;
    replay_desc.channel      = channel;
    replay_desc.epoch        = desc_epoch;
    replay_desc.template_id  = chan_template;
    replay_desc.venue        = chan_venue;
    replay_desc.key_kind     = chan_key_kind;
    replay_desc.every_change = chan_every_change;
    replay_desc.first_seq    = desc_first;
    replay_desc.skip         = desc_skip;
    replay_desc.count        = desc_count;
    replay_desc.stamp        = first_stamp;
  end

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n) 32'(held) <= HOLD_BEATS)
  else $error("hfh_gap_replay: hold buffer overflow");
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_beat_valid && !replay_beat_ready |=> replay_beat_valid && $stable(
      replay_beat
  ))
  else $error("hfh_gap_replay: forwarded beat changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> state == PORT_SEND)
  else $error("hfh_gap_replay: forwarded beat outside a send");
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && !req_ready |=> $stable(req))
  else $error("hfh_gap_replay: admission request changed while waiting");
`endif

endmodule
