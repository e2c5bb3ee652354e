// Trim and pack of one port: keeps the decided messages and packs them into 128-bit beats.
module hfh_arb_trim #(
    parameter int unsigned CHANNELS = 64,
    parameter int unsigned PORT = 0
) (
    input logic clk,
    input logic rst_n,

    input  logic               head_valid,
    output logic               head_ready,
    input  hfh_arb_pkg::item_t head_item,
    input  logic               next_valid,
    output logic               next_ready,
    input  hfh_arb_pkg::item_t next_item,

    input  logic                 packet_valid,
    output logic                 packet_ready,
    input  hfh_arb_pkg::packet_t packet,
    input  hfh_arb_pkg::owing_t  owing,

    input hfh_arb_pkg::ticket_t serving[CHANNELS],

    output logic                   live_valid,
    input  logic                   live_ready,
    output hfh_arb_pkg::src_beat_t live,

    output logic                     write_valid,
    input  logic                     write_ready,
    output hfh_arb_pkg::write_beat_t write,
    input  logic                     write_done_valid,
    input  hfh_arb_pkg::write_done_t write_done,

    output logic                  end_valid,
    input  logic                  end_ready,
    output hfh_arb_pkg::end_req_t end_req,

    output logic live_end,  // the last piece of an admitted packet is taken
    output logic turn_wait  // a live packet holds its first kept byte until its channel's turn
);

  import hfh_pkg::*;
  import hfh_arb_pkg::*;

  localparam int unsigned CHAN_IDX_W = clog2_min1(CHANNELS);
  localparam int unsigned PACK_W = 3 * RX_DATA_W;

  typedef enum logic [1:0] {
    SINK_NONE   = 2'd0,
    SINK_MERGE  = 2'd1,
    SINK_BUFFER = 2'd2
  } sink_e;

  typedef enum logic [1:0] {
    STATE_BODY  = 2'd0,
    STATE_FLUSH = 2'd1,  // the last beat still has to leave
    STATE_DONE  = 2'd2   // a stored packet waits for its descriptor write
  } state_e;

  // PACKET STATE
  state_e                     state;
  packet_t                    packet_q;
  sink_e                      sink_q;
  logic                       kept_q;  // a kept byte has been seen
  logic                       sent_q;  // the first beat has left
  logic      [    PACK_W-1:0] part_q;
  logic      [           4:0] fill_q;
  logic                       hold_q;  // a full beat that may be the last one
  logic      [MRG_DATA_W-1:0] hold_data_q;
  logic                       flush_aborted_q;
  logic                       flush_expect_q;

  // Values in use this cycle, reset on a packet's first piece
  logic                       opening;
  packet_t                    cur;
  sink_e                      sink;
  logic                       kept;
  logic                       sent;
  logic      [    PACK_W-1:0] part;
  logic      [           4:0] fill;
  logic                       hold;

  // OUTPUT REGISTER
  logic                       out_valid;
  logic                       out_to_buffer;
  src_beat_t                  out_q;
  logic                       out_free;

  // ITEM STEP
  msg_num_t                   keep_lo;
  msg_num_t                   keep_hi;
  logic      [           3:0] keep_from;
  logic      [           3:0] keep_to;
  logic      [           3:0] keep_bytes;
  logic                       keep_end;
  logic                       any_kept;
  logic                       expect_report;
  logic                       turn;
  logic                       need_sink;
  sink_e                      sink_next;
  logic                       take;
  logic                       stall_wait;
  logic                       emit;
  src_beat_t                  emit_beat;
  logic                       end_load;
  end_req_t                   end_next;
  logic      [    PACK_W-1:0] combined;
  logic      [           5:0] total;
  state_e                     state_next;

  // SKIP
  // A piece with no kept byte that does not end its packet is passed over together with the one
  // behind it, so the bytes a trim drops cost half a cycle each.
  logic                       item_valid;
  item_t                      item;
  logic                       skip;
  logic                       take_any;

  always_comb begin
    msg_num_t lo;
    msg_num_t hi;
    /* verilator lint_off UNUSEDSIGNAL */
    packet_t  rec;
    /* verilator lint_on UNUSEDSIGNAL */
    logic     low_kept;
    logic     high_kept;
    rec = head_item.first ? packet : packet_q;
    lo = rec.decision.keep_first;
    hi = rec.decision.keep_first + msg_num_t'(rec.decision.keep_count);
    low_kept  = (head_item.msg >= lo) && (head_item.msg < hi) && (head_item.bound != 4'(head_item.from));
    high_kept = (head_item.msg + 1'b1 >= lo) && (head_item.msg + 1'b1 < hi) &&
        (head_item.bound != head_item.to);
    skip = (state == STATE_BODY) && head_valid && next_valid && !head_item.last &&
        (!head_item.first || packet_valid) &&
        (rec.decision.plan == PLAN_DROP || (!low_kept && !high_kept));
  end

  assign item_valid = skip ? next_valid : head_valid;
  assign item       = skip ? next_item : head_item;

  assign opening    = (state == STATE_BODY) && head_item.first;
  assign cur        = opening ? packet : packet_q;
  assign sink       = opening ? SINK_NONE : sink_q;
  assign kept       = opening ? 1'b0 : kept_q;
  assign sent       = opening ? 1'b0 : sent_q;
  assign part       = opening ? '0 : part_q;
  assign fill       = opening ? '0 : fill_q;
  assign hold       = opening ? 1'b0 : hold_q;

  // KEPT BYTES OF THE ITEM
  always_comb begin
    logic in_low;
    logic in_high;
    logic keep_mode;
    msg_num_t last_kept;
    msg_num_t last_byte;
    msg_num_t bad;
    keep_lo   = cur.decision.keep_first;
    keep_hi   = cur.decision.keep_first + msg_num_t'(cur.decision.keep_count);
    keep_mode = (cur.decision.plan != PLAN_DROP);
    in_low    = keep_mode && (item.msg >= keep_lo) && (item.msg < keep_hi);
    in_high   = keep_mode && (item.msg + 1'b1 >= keep_lo) && (item.msg + 1'b1 < keep_hi);
    keep_from = '0;
    keep_to   = '0;
    if (in_low && in_high) begin
      keep_from = 4'(item.from);
      keep_to   = item.to;
    end else if (in_low) begin
      keep_from = 4'(item.from);
      keep_to   = item.bound;
    end else if (in_high) begin
      keep_from = item.bound;
      keep_to   = item.to;
    end
    keep_bytes = (keep_to > keep_from) ? keep_to - keep_from : 4'd0;
    any_kept = kept || (keep_bytes != 0);

    last_kept = (keep_to > item.bound) ? item.msg + 1'b1 : item.msg;
    keep_end   = (keep_bytes != 0) && ((keep_to < item.to) || item.last ||
                                       (item.ends && last_kept + 1'b1 == keep_hi));

    last_byte = (item.bound < item.to) ? item.msg + 1'b1 : item.msg;
    bad = last_byte + msg_num_t'(item.bad_next);
    expect_report = item.last && (cur.decision.plan == PLAN_LIVE) &&
        (item.aborted || (item.malformed && bad >= keep_lo && bad < keep_hi));
  end

  // TURN
  // An admitted packet waits here, with its first kept byte, for its channel's turn. The port's
  // staging overflows into the buffer meanwhile, so the port keeps taking beats.
  assign turn      = (serving[cur.channel[CHAN_IDX_W-1:0]] == cur.decision.ticket);
  assign need_sink = (keep_bytes != 0) && (sink == SINK_NONE);

  always_comb begin
    sink_next = sink;
    if (need_sink) begin
      if (cur.decision.plan == PLAN_STORE) begin
        sink_next = SINK_BUFFER;
      end else if (turn) begin
        sink_next = SINK_MERGE;
      end
    end
  end

  // PACKING
  // Kept bytes are appended at the fill point. A full beat leaves at once unless it holds the
  // end of the kept run, which waits for the packet's last beat and its abort mark.
  always_comb begin
    logic  [RX_DATA_W-1:0] shifted;
    logic  [RX_DATA_W-1:0] mask;
    logic                  full_beat;
    logic                  full_final;
    desc_t                 desc;

    shifted = item.data >> (8 * keep_from);
    mask = (keep_bytes >= 4'd8) ? '1 : ((RX_DATA_W'(1) << (8 * keep_bytes)) - 1'b1);
    combined = part | (PACK_W'(shifted & mask) << (8 * fill));
    total = 6'(fill) + 6'(keep_bytes);
    full_beat = (total >= 6'd16);
    full_final = full_beat && keep_end && (total == 6'd16);

    desc = '0;
    desc.channel = cur.channel;
    desc.template_id = cur.decision.template_id;
    desc.venue = cur.decision.venue;
    desc.key_kind = cur.decision.key_kind;
    desc.every_change = cur.decision.every_change;
    desc.origin = cur.line ? ORIGIN_B : ORIGIN_A;
    desc.first_seq = cur.decision.first_seq;
    desc.count = cur.decision.keep_count;
    desc.stamp = cur.stamp;

    emit_beat = '0;
    emit_beat.channel = cur.channel;
    emit_beat.ticket = cur.decision.ticket;
    emit_beat.beat.source = 3'(PORT);
    emit_beat.beat.first = !sent;
    emit_beat.beat.desc = desc;
    emit_beat.beat.data = combined[MRG_DATA_W-1:0];
    emit_beat.beat.bytes = 5'd16;
    emit_beat.queued = (cur.decision.end_kind == END_QUEUED);

    end_next = '0;
    end_next.kind = cur.decision.end_kind;
    end_next.channel = cur.channel;
    end_next.lo = cur.decision.first_seq;
    end_next.hi = cur.decision.first_seq + seq_t'(cur.decision.keep_count);
    end_next.seq_end = owing.seq + seq_t'(owing.count);
    end_next.session = owing.session;
    end_next.ticket = cur.decision.ticket;
    end_next.aborted   = item.aborted || item.malformed ||
        (cur.decision.plan == PLAN_STORE && !any_kept);
    end_next.malformed = item.malformed;
    end_next.trimmed = cur.decision.trimmed;
    end_next.kept = any_kept;
    if (cur.decision.end_kind == END_HEARTBEAT) begin
      end_next.lo = owing.seq;
      end_next.hi = owing.seq;
    end

    take       = 1'b0;
    stall_wait = 1'b0;
    emit       = 1'b0;
    end_load   = 1'b0;
    state_next = state;

    unique case (state)
      STATE_BODY: begin
        if (item_valid && (!item.first || packet_valid)) begin
          stall_wait = need_sink && (sink_next == SINK_NONE);
          take = !stall_wait && out_free && !(item.last && end_valid && !end_ready);
        end
        if (take) begin
          if (item.last && (total != 0 || hold || any_kept)) begin
            emit                   = 1'b1;
            emit_beat.beat.last    = 1'b1;
            emit_beat.beat.aborted = item.aborted;
            emit_beat.advance      = 1'b1;
            emit_beat.reported     = expect_report;
            if (total > 6'd16) begin
              // The remainder follows in the next cycle
              emit_beat.beat.last    = 1'b0;
              emit_beat.beat.aborted = 1'b0;
              emit_beat.advance      = 1'b0;
              emit_beat.reported     = 1'b0;
            end else if (total != 0) begin
              emit_beat.beat.bytes = 5'(total);
            end else if (hold) begin
              emit_beat.beat.data = hold_data_q;
            end else begin
              // The kept run was cut on a beat edge, so the abort mark rides on a dummy byte
              emit_beat.beat.bytes   = 5'd1;
              emit_beat.beat.aborted = 1'b1;
            end
          end else if (!item.last && full_beat && !full_final) begin
            emit = 1'b1;
          end

          if (item.last) begin
            if (!any_kept && cur.decision.plan == PLAN_LIVE) begin
              // An admitted packet that delivered nothing reports its own abort
              end_load         = 1'b1;
              end_next.kind    = (cur.decision.end_kind == END_CONFIRM) ? END_CONFIRM : END_ABORT;
              end_next.aborted = 1'b1;
            end else if (cur.decision.end_kind == END_CONFIRM) begin
              end_load = 1'b1;
            end else if (!any_kept || cur.decision.plan == PLAN_DROP) begin
              end_load = (cur.decision.end_kind != END_NONE) && (cur.decision.plan != PLAN_LIVE);
            end
            if (total > 6'd16) begin
              state_next = STATE_FLUSH;
            end else if (cur.decision.plan == PLAN_STORE && any_kept) begin
              state_next = STATE_DONE;
            end
          end
        end
      end

      STATE_FLUSH: begin
        if (out_free) begin
          emit                   = 1'b1;
          emit_beat.channel      = packet_q.channel;
          emit_beat.ticket       = packet_q.decision.ticket;
          emit_beat.beat.data    = part_q[MRG_DATA_W-1:0];
          emit_beat.beat.bytes   = fill_q;
          emit_beat.beat.first   = 1'b0;
          emit_beat.beat.last    = 1'b1;
          emit_beat.beat.aborted = flush_aborted_q;
          emit_beat.advance      = 1'b1;
          emit_beat.reported     = flush_expect_q;
          state_next             = (packet_q.decision.plan == PLAN_STORE) ? STATE_DONE : STATE_BODY;
        end
      end

      STATE_DONE: begin
        if (write_done_valid) begin
          end_load       = 1'b1;
          end_next       = end_req;
          end_next.chain = write_done.chain;
          end_next.full  = write_done.full;
          state_next     = STATE_BODY;
        end
      end

      default: state_next = STATE_BODY;
    endcase
  end

  // A packet waiting for its turn waits for an item of its own channel, so it does not hold the
  // deferred source back. The flag is registered and lags a served turn by one cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_wait <= 1'b0;
    end else begin
      turn_wait <= item_valid && (state == STATE_BODY) && (!opening || packet_valid) &&
          need_sink && (cur.decision.plan == PLAN_LIVE) && !turn;
    end
  end

  assign take_any     = take || skip;
  assign live_end     = take && item.last && (cur.decision.plan == PLAN_LIVE);
  assign head_ready   = take_any;
  assign next_ready   = skip && take;
  assign packet_ready = take_any && head_item.first;

  // PACKET STATE UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state           <= STATE_BODY;
      sink_q          <= SINK_NONE;
      kept_q          <= 1'b0;
      sent_q          <= 1'b0;
      part_q          <= '0;
      fill_q          <= '0;
      hold_q          <= 1'b0;
      flush_aborted_q <= 1'b0;
      flush_expect_q  <= 1'b0;
    end else begin
      state <= state_next;
      if (skip && !take && head_item.first) begin
        // A packet's first piece was passed over alone: its state starts clean
        sink_q <= SINK_NONE;
        kept_q <= 1'b0;
        sent_q <= 1'b0;
        part_q <= '0;
        fill_q <= '0;
        hold_q <= 1'b0;
      end
      if (take) begin
        sink_q <= sink_next;
        kept_q <= any_kept;
        sent_q <= sent || emit;
        if (total >= 6'd16) begin
          part_q <= combined >> MRG_DATA_W;
          fill_q <= 5'(total - 6'd16);
          hold_q <= keep_end && (total == 6'd16) && !item.last;
        end else begin
          part_q <= combined;
          fill_q <= 5'(total);
          hold_q <= hold && !item.last;
        end
        flush_aborted_q <= item.aborted;
        flush_expect_q  <= expect_report;
      end else if (state == STATE_FLUSH && out_free) begin
        sent_q <= 1'b1;
        fill_q <= '0;
        part_q <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_any && head_item.first) begin
      packet_q <= packet;
    end
    if (take && keep_end && total == 6'd16 && !item.last) begin
      hold_data_q <= combined[MRG_DATA_W-1:0];
    end
  end

  // OUTPUT REGISTER
  assign out_free = !out_valid || (out_to_buffer ? write_ready : live_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid     <= 1'b0;
      out_to_buffer <= 1'b0;
    end else if (out_free) begin
      out_valid <= emit;
      out_to_buffer <= (state == STATE_FLUSH) ? (sink_q == SINK_BUFFER) :
          (sink_next == SINK_BUFFER);
    end
  end

  always_ff @(posedge clk) begin
    if (out_free && emit) begin
      out_q <= emit_beat;
    end
  end

  assign live_valid   = out_valid && !out_to_buffer;
  assign live         = out_q;
  assign write_valid  = out_valid && out_to_buffer;
  assign write.source = out_q;

  // END REQUEST
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid <= 1'b0;
    end else if (end_load) begin
      end_valid <= 1'b1;
    end else if (end_ready) begin
      end_valid <= 1'b0;
    end
  end

  // A stored packet parks its request here until the descriptor write brings the chain
  always_ff @(posedge clk) begin
    if (end_load || (take && item.last && cur.decision.plan == PLAN_STORE)) begin
      end_req <= end_next;
    end
  end

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n)
                   live_valid && !live_ready |=> live_valid && $stable(
      live
  ))
  else $error("hfh_arb_trim: live beat changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_valid && !write_ready |=> write_valid && $stable(
      write
  ))
  else $error("hfh_arb_trim: buffer beat changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) end_valid && !end_ready |=> end_valid)
  else $error("hfh_arb_trim: end request dropped");
  assert property (@(posedge clk) disable iff (!rst_n) take_any && head_item.first |-> packet_valid)
  else $error("hfh_arb_trim: packet started without its decision");
`endif

endmodule
