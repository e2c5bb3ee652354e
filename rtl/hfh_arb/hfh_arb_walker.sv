// Message walker of one port: header fields and message boundaries at eight bytes a cycle.
module hfh_arb_walker #(
    parameter int unsigned CHANNELS = 64,
    parameter bit DIRECT = 1'b0,  // the template comes with the first beat, not from the map
    parameter type beat_t = hfh_pkg::pay_beat_t,
    parameter type info_t = hfh_pkg::pkt_info_t
) (
    input logic clk,
    input logic rst_n,

    input  logic  beat_valid,
    output logic  beat_ready,
    input  beat_t beat,
    input  info_t info,        // with the first beat
    input  logic  info_limit,  // use the UDP length in info as the payload end

    // A walker uses either the template that comes with the first beat or its own map
    /* verilator lint_off UNUSEDSIGNAL */
    input hfh_pkg::tmpl_t direct_template,

    // Template number of each channel, written from the configuration broadcast
    input logic           map_write,
    input hfh_pkg::chan_t map_channel,
    input hfh_pkg::tmpl_t map_template,
    /* verilator lint_on UNUSEDSIGNAL */

    input hfh_pkg::template_t templates[hfh_pkg::MAX_TEMPLATES],

    output logic               item_valid,
    input  logic               item_ready,
    output hfh_arb_pkg::item_t item,

    output logic               head_valid,
    input  logic               head_ready,
    output hfh_arb_pkg::head_t head
);

  import hfh_pkg::*;
  import hfh_arb_pkg::*;

  localparam int unsigned CHAN_IDX_W = clog2_min1(CHANNELS);

  typedef logic [8:0] field_pos_t;

  typedef struct packed {
    chan_t            channel;
    logic             line;
    tmpl_t            template_id;
    time_t            stamp;
    pos_t             limit;
    pos_t             header_end;
    pos_t             len_offset;
    logic [3:0]       len_bytes;
    pos_t             len_adjust;
    pos_t             min_len;
    logic             little;
    field_pos_t [7:0] seq_pos;
    logic [7:0]       seq_use;
    field_pos_t [1:0] count_pos;
    logic [1:0]       count_use;
    field_pos_t [7:0] session_pos;
    logic [7:0]       session_use;
    pos_t             need_end;
  } context_t;

  // INPUT REGISTER
  logic                beat_held;
  beat_t               current;
  context_t            context_q;
  context_t            context_in;
  logic                consume;
  logic                accept_first;
  logic                loading;      // the first beat waits a cycle for its template
  info_t               info_q;
  tmpl_t               template_id;

  // WALK STATE
  pos_t                base_q;
  logic     [2:0]      from_q;
  msg_num_t            msg_q;
  pos_t                start_q;
  logic                end_known_q;
  pos_t                end_q;
  logic     [7:0]      len_byte_q;
  logic                tail_q;
  logic                stuck_q;
  logic                header_done_q;
  logic     [7:0][7:0] seq_q;
  logic     [1:0][7:0] count_q;
  logic     [7:0][7:0] session_q;

  // Values used this cycle, with the packet's initial state on its first beat
  logic                opening;
  pos_t                base;
  logic     [2:0]      from;
  msg_num_t            msg;
  pos_t                start;
  logic                end_known;
  pos_t                end_pos;
  logic     [7:0]      len_byte;
  logic                tail;
  logic                stuck;
  logic                header_done;

  logic     [3:0]      valid_bytes;
  logic     [3:0]      piece_end;
  logic                empty;
  pos_t                beat_end;
  logic                padding;
  logic     [7:0][7:0] seq_next;
  logic     [1:0][7:0] count_next;
  logic     [7:0][7:0] session_next;
  logic                header_now;
  count_t              count_now;
  logic                run;
  logic                head_load;

  // Step results
  item_t               step;
  msg_num_t            msg_after;
  pos_t                start_after;
  logic                end_known_after;
  pos_t                end_after;
  logic     [7:0]      len_byte_after;
  logic                tail_after;
  logic                stuck_after;

  function automatic logic [7:0] byte_at(input logic [RX_DATA_W-1:0] data, input logic [2:0] lane);
    return data[8*lane+:8];
  endfunction

  function automatic pos_t field_value(input logic [7:0] low_byte, input logic [7:0] high_byte,
                                       input logic [3:0] bytes, input logic little);
    if (bytes == 4'd1) begin
      return pos_t'(low_byte);
    end
    return little ? {high_byte, low_byte} : {low_byte, high_byte};
  endfunction

  // TEMPLATE LOOKUP
  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    template_t tmpl;
    /* verilator lint_on UNUSEDSIGNAL */
    field_pos_t last_seq;
    field_pos_t last_count;
    field_pos_t last_session;
    logic [3:0] seq_bytes;
    logic [3:0] count_bytes;
    logic [3:0] session_bytes;
    tmpl                  = templates[template_id];
    seq_bytes             = (tmpl.seq.bytes > 4'd8) ? 4'd8 : tmpl.seq.bytes;
    count_bytes           = (tmpl.count.bytes > 4'd8) ? 4'd8 : tmpl.count.bytes;
    session_bytes         = (tmpl.session.bytes > 4'd8) ? 4'd8 : tmpl.session.bytes;

    context_in             = '0;
    context_in.channel     = info_q.channel;
    context_in.line        = info_q.line;
    context_in.template_id = template_id;
    context_in.stamp       = info_q.stamp;
    context_in.limit       = info_limit ? pos_t'(info_q.udp_bytes) : '1;
    context_in.header_end = pos_t'(tmpl.header_bytes);
    context_in.len_offset = pos_t'(tmpl.msg_len.offset);
    context_in.len_bytes  = tmpl.msg_len.bytes;
    context_in.len_adjust = pos_t'(tmpl.msg_len_adjust);
    context_in.min_len    = pos_t'(tmpl.msg_len.offset) + pos_t'(tmpl.msg_len.bytes);
    context_in.little     = tmpl.little_endian;

    // Value byte j, least significant first, sits at its own payload position
    for (int j = 0; j < 8; j++) begin
      context_in.seq_use[j] = (4'(j) < seq_bytes);
      context_in.seq_pos[j] = tmpl.little_endian ? field_pos_t'(tmpl.seq.offset) + field_pos_t'(j) :
          field_pos_t'(tmpl.seq.offset) + field_pos_t'(seq_bytes) - field_pos_t'(j + 1);
      context_in.session_use[j] = (4'(j) < session_bytes);
      context_in.session_pos[j] = tmpl.little_endian ?
          field_pos_t'(tmpl.session.offset) + field_pos_t'(j) :
          field_pos_t'(tmpl.session.offset) + field_pos_t'(session_bytes) - field_pos_t'(j + 1);
    end
    for (int j = 0; j < 2; j++) begin
      context_in.count_use[j] = (4'(j) < count_bytes);
      context_in.count_pos[j] = tmpl.little_endian ?
          field_pos_t'(tmpl.count.offset) + field_pos_t'(j) :
          field_pos_t'(tmpl.count.offset) + field_pos_t'(count_bytes) - field_pos_t'(j + 1);
    end

    last_seq = field_pos_t'(tmpl.seq.offset) + field_pos_t'(seq_bytes);
    last_count = field_pos_t'(tmpl.count.offset) + field_pos_t'(count_bytes);
    last_session = (session_bytes == 0) ? '0 :
        field_pos_t'(tmpl.session.offset) + field_pos_t'(session_bytes);
    context_in.need_end = pos_t'(last_seq);
    if (last_count > field_pos_t'(context_in.need_end)) begin
      context_in.need_end = pos_t'(last_count);
    end
    if (last_session > field_pos_t'(context_in.need_end)) begin
      context_in.need_end = pos_t'(last_session);
    end
  end

  // TEMPLATE MAP
  // The map is read when a first beat is taken, never in a cycle with a map write, because a
  // write holds the input for its cycle.
  if (DIRECT) begin : g_direct
    tmpl_t direct_q;

    always_ff @(posedge clk) begin
      if (accept_first) begin
        direct_q <= direct_template;
      end
    end

    assign template_id = direct_q;
  end else begin : g_map
    hfh_ram_sp #(
        .DEPTH(CHANNELS),
        .WIDTH(TMPL_W)
    ) u_map (
        .clk   (clk),
        .enable(map_write || accept_first),
        .write (map_write),
        .addr  (map_write ? map_channel[CHAN_IDX_W-1:0] : info.channel[CHAN_IDX_W-1:0]),
        .wdata (map_template),
        .rdata (template_id)
    );
  end

  // INPUT REGISTER
  assign beat_ready   = (!beat_held || consume) && !map_write;
  assign accept_first = beat_valid && beat_ready && beat.first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_held <= 1'b0;
      loading   <= 1'b0;
    end else begin
      if (!beat_held || consume) begin
        beat_held <= beat_valid && !map_write;
      end
      loading <= accept_first;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid && beat_ready) begin
      current <= beat;
    end
    if (accept_first) begin
      info_q <= info;
    end
    if (loading) begin
      context_q <= context_in;
    end
  end

  // STATE FOR THIS CYCLE
  assign opening     = current.first && (from_q == '0);
  assign base        = opening ? '0 : base_q;
  assign from        = from_q;
  assign msg         = opening ? '0 : msg_q;
  assign start       = opening ? '0 : start_q;
  assign end_known   = opening ? 1'b1 : end_known_q;
  assign end_pos     = opening ? context_q.header_end : end_q;
  assign len_byte    = len_byte_q;
  assign tail        = opening ? 1'b0 : tail_q;
  assign stuck       = opening ? 1'b0 : stuck_q;
  assign header_done = opening ? 1'b0 : header_done_q;

  // The payload ends at the UDP length or the last kept byte, whichever is first
  always_comb begin
    pos_t limit_bytes;
    valid_bytes = 4'd8;
    for (int lane = 7; lane >= 0; lane--) begin
      if (!current.keep[lane]) begin
        valid_bytes = 4'(lane);
      end
    end
    // A beat wholly past the UDP length still carries its flags, in a piece no message owns.
    // The empty beat that closes an aborted frame is handled the same way, as one dummy byte,
    // because a piece is never empty.
    empty       = !current.keep[0];
    limit_bytes = context_q.limit - base;
    padding     = (context_q.limit <= base) || empty;
    if (!padding && limit_bytes < pos_t'(valid_bytes)) begin
      valid_bytes = limit_bytes[3:0];
    end
    beat_end  = base + pos_t'(valid_bytes);
    piece_end = empty ? 4'd1 : valid_bytes;
  end

  // HEADER FIELDS
  always_comb begin
    seq_next     = opening ? '0 : seq_q;
    count_next   = opening ? '0 : count_q;
    session_next = opening ? '0 : session_q;
    for (int j = 0; j < 8; j++) begin
      if (context_q.seq_use[j] && (pos_t'(context_q.seq_pos[j][8:3]) == (base >> 3))) begin
        seq_next[j] = byte_at(current.data, context_q.seq_pos[j][2:0]);
      end
      if (context_q.session_use[j] && (pos_t'(context_q.session_pos[j][8:3]) == (base >> 3))) begin
        session_next[j] = byte_at(current.data, context_q.session_pos[j][2:0]);
      end
    end
    for (int j = 0; j < 2; j++) begin
      if (context_q.count_use[j] && (pos_t'(context_q.count_pos[j][8:3]) == (base >> 3))) begin
        count_next[j] = byte_at(current.data, context_q.count_pos[j][2:0]);
      end
    end
    header_now = !header_done && (from == '0) && (beat_end >= context_q.need_end);
    count_now  = count_next;
  end

  // MESSAGE BOUNDARIES
  // A message's end comes from a length field read in an earlier cycle or in this one. A
  // second boundary in the same beat is followed only from an end known at the cycle start,
  // so one adder chain at most follows the field bytes.
  always_comb begin
    logic           region_known;
    pos_t           region_end;
    logic           region_chained;
    logic           region_bad;
    pos_t           field_first;
    pos_t           field_last;
    pos_t           length;
    logic           field_here;
    logic           bounded;
    logic           next_tail;
    logic           next2_tail;
    pos_t           next_field;
    pos_t           next_field_last;
    pos_t           next_length;
    pos_t           next_end;
    pos_t           next_base;
    pos_t           next_value;
    pos_t           value;
    pos_t           start_adjusted;
    logic           next_known;
    logic           next_bad;
    logic           deferred;
    logic     [3:0] bound;
    msg_num_t       last_msg;

    step            = '0;
    step.data       = current.data;
    step.from       = from;
    step.to         = piece_end;
    step.bound      = piece_end;
    step.msg        = msg;
    step.first      = opening;

    msg_after       = msg;
    start_after     = start;
    end_known_after = end_known;
    end_after       = end_pos;
    len_byte_after  = len_byte;
    tail_after      = tail;
    stuck_after     = stuck;

    // Current region
    // Ends are formed as (start + adjust) + field so the add of the adjust runs beside the mux
    start_adjusted  = start + context_q.len_adjust;
    value           = '0;
    region_known    = 1'b0;
    region_end      = end_pos;
    region_chained  = 1'b0;
    region_bad      = 1'b0;
    field_first     = start + context_q.len_offset;
    field_last      = field_first + pos_t'(context_q.len_bytes) - 1'b1;
    field_here      = 1'b0;
    length          = '0;
    if (tail || stuck || padding) begin
      region_known = 1'b0;
    end else if (end_known) begin
      region_known = 1'b1;
    end else if (context_q.len_bytes == 4'd0) begin
      length         = context_q.len_adjust;
      region_end     = start + length;
      region_chained = 1'b1;
      region_bad     = (length == '0);
      region_known   = !region_bad;
    end else if (context_q.len_bytes > 4'd2) begin
      region_bad = 1'b1;
    end else begin
      field_here = ((field_last >> 3) == (base >> 3)) && (field_last < beat_end);
      if ((field_first >> 3) == (base >> 3) && !field_here) begin
        len_byte_after = byte_at(current.data, field_first[2:0]);
      end
      if (field_here) begin
        value = field_value(
          ((field_first >> 3) == (base >> 3)) ? byte_at(
            current.data, field_first[2:0]
          ) : len_byte,
          byte_at(
            current.data, field_last[2:0]
          ),
          context_q.len_bytes,
          context_q.little
        );
        length = value + context_q.len_adjust;
        region_end = start_adjusted + value;
        region_chained = 1'b1;
        region_bad = (length == '0) || (length < context_q.min_len);
        region_known = !region_bad;
      end
    end

    if (padding) begin
      step.msg = '1;
    end

    if (region_bad) begin
      stuck_after = 1'b1;
    end else if (region_chained && region_known) begin
      end_known_after = 1'b1;
      end_after       = region_end;
    end

    bounded         = region_known && (region_end < beat_end);
    bound           = 4'(region_end - base);
    next_tail       = !(header_done || header_now) || (msg + 1'b1 > msg_num_t'(count_now));
    next2_tail      = !(header_done || header_now) || (msg + msg_num_t'(2) > msg_num_t'(count_now));

    // Next message, started at the boundary
    next_field      = region_end + context_q.len_offset;
    next_field_last = next_field + pos_t'(context_q.len_bytes) - 1'b1;
    next_base       = region_end + context_q.len_adjust;
    next_value      = '0;
    next_length     = '0;
    next_known      = 1'b0;
    next_bad        = 1'b0;
    deferred        = 1'b0;
    if (context_q.len_bytes == 4'd0) begin
      next_length = context_q.len_adjust;
      next_value  = '0;
      next_known  = (next_length != '0);
      next_bad    = (next_length == '0);
    end else if (context_q.len_bytes > 4'd2) begin
      next_bad = 1'b1;
    end else if (next_field_last < beat_end) begin
      if (region_chained) begin
        deferred = 1'b1;
      end else begin
        next_value = field_value(
          byte_at(
            current.data, next_field[2:0]
          ),
          byte_at(
            current.data, next_field_last[2:0]
          ),
          context_q.len_bytes,
          context_q.little
        );
        next_length = next_value + context_q.len_adjust;
        next_bad = (next_length == '0) || (next_length < context_q.min_len);
        next_known = !next_bad;
      end
    end
    next_end = next_base + next_value;

    if (bounded) begin
      step.bound      = bound;
      msg_after       = msg + 1'b1;
      start_after     = region_end;
      end_known_after = 1'b0;
      if (next_tail) begin
        tail_after = 1'b1;
      end else if (next_bad) begin
        stuck_after = 1'b1;
      end else if (deferred) begin
        step.to    = bound;
        step.bound = bound;
        step.ends  = 1'b1;
        msg_after  = msg + 1'b1;
      end else begin
        if ((next_field >> 3) == (base >> 3) && !next_known && (next_field < beat_end)) begin
          len_byte_after = byte_at(current.data, next_field[2:0]);
        end
        if (next_known && next_end < beat_end) begin
          step.to     = 4'(next_end - base);
          step.ends   = 1'b1;
          msg_after   = msg + msg_num_t'(2);
          start_after = next_end;
          tail_after  = next2_tail;
        end else if (next_known && next_end == beat_end) begin
          step.ends   = 1'b1;
          msg_after   = msg + msg_num_t'(2);
          start_after = next_end;
          tail_after  = next2_tail;
        end else if (next_known) begin
          end_known_after = 1'b1;
          end_after       = next_end;
        end
      end
    end else if (region_known && region_end == beat_end) begin
      step.ends       = 1'b1;
      msg_after       = msg + 1'b1;
      start_after     = region_end;
      end_known_after = 1'b0;
      tail_after      = next_tail;
    end

    // Packet end: every message up to count must have ended bounded the payload
    step.last    = current.last && (step.to == piece_end);
    step.aborted = step.last && current.aborted;
    last_msg     = (step.bound < step.to) ? msg + 1'b1 : msg;
    if (step.last && (header_done || header_now) && count_now != '0 && !tail_after) begin
      step.malformed = 1'b1;
      step.bad_next  = (msg_after == '0) || (msg_after != last_msg);
    end
  end

  // STEP CONTROL
  assign head_load  = (header_now || (step.last && !header_done && !header_now));
  assign item_valid = beat_held && !loading && (!head_load || !head_valid || head_ready);
  assign run        = item_valid && item_ready;
  assign consume    = run && (step.to == piece_end);
  assign item       = step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q        <= '0;
      from_q        <= '0;
      msg_q         <= '0;
      start_q       <= '0;
      end_known_q   <= 1'b0;
      end_q         <= '0;
      len_byte_q    <= '0;
      tail_q        <= 1'b0;
      stuck_q       <= 1'b0;
      header_done_q <= 1'b0;
      seq_q         <= '0;
      count_q       <= '0;
      session_q     <= '0;
    end else if (run) begin
      base_q        <= consume ? base + pos_t'(8) : base;
      from_q        <= consume ? 3'd0 : step.to[2:0];
      msg_q         <= msg_after;
      start_q       <= start_after;
      end_known_q   <= end_known_after;
      end_q         <= end_after;
      len_byte_q    <= len_byte_after;
      tail_q        <= tail_after;
      stuck_q       <= stuck_after;
      header_done_q <= header_done || header_now;
      seq_q         <= seq_next;
      count_q       <= count_next;
      session_q     <= session_next;
    end
  end

  // HEADER REQUEST
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
    end else if (run && head_load) begin
      head_valid <= 1'b1;
    end else if (head_ready) begin
      head_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (run && head_load) begin
      head.channel <= context_q.channel;
      head.line        <= context_q.line;
      head.template_id <= context_q.template_id;
      head.stamp       <= context_q.stamp;
      head.runt    <= !header_now;
      head.seq     <= seq_next;
      head.count   <= count_next;
      head.session <= session_next;
    end
  end

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n) item_valid |-> {1'b0, item.from} < item.to)
  else $error("hfh_arb_walker: empty item");
  assert property (@(posedge clk) disable iff (!rst_n)
                   item_valid |-> item.bound >= {1'b0, item.from} && item.bound <= item.to)
  else $error("hfh_arb_walker: bound outside its item");
  assert property (@(posedge clk) disable iff (!rst_n) beat_held && empty |-> current.last)
  else $error("hfh_arb_walker: empty beat that does not end its frame");
  assert property (@(posedge clk) disable iff (!rst_n) head_valid && !head_ready |=> head_valid)
  else $error("hfh_arb_walker: header request dropped");
  assert property (@(posedge clk) disable iff (!rst_n) beat_held && !run |=> beat_held)
  else $error("hfh_arb_walker: beat lost while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) consume && !(beat_valid && beat_ready) |=>
                   !beat_held)
  else $error("hfh_arb_walker: a walked beat is held again");
`endif

endmodule
