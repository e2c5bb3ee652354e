// Payload port: header capture, decision wait, and payload-aligned beats to the merge or the buffer.
module hfh_arb_port #(
    parameter int unsigned CHANNELS = hfh_pkg::HFH_CFG.channels,
    parameter int unsigned PORT = 0,
    parameter type beat_t = hfh_pkg::pay_beat_t,
    parameter type info_t = hfh_pkg::pkt_info_t
) (
    input logic clk,
    input logic rst_n,

    input  logic  beat_valid,
    output logic  beat_ready,
    input  beat_t beat,
    // hfh_hdr has already cut the payload at the UDP length, so udp_bytes is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  info_t info,        // with the first beat
    /* verilator lint_on UNUSEDSIGNAL */

    input logic           map_write,
    input hfh_pkg::chan_t map_channel,
    input hfh_pkg::tmpl_t map_template,

    // Only the packet header fields of a template are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input hfh_pkg::template_t templates[hfh_pkg::MAX_TEMPLATES],
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                   head_valid,
    input  logic                   head_ready,
    output hfh_arb_pkg::head_t     head,
    input  logic                   decision_valid,
    input  hfh_arb_pkg::decision_t decision,
    input  hfh_arb_pkg::page_t     decision_page,  // first page of a store, with the decision

    output logic                  end_valid,
    input  logic                  end_ready,
    output hfh_arb_pkg::end_req_t end_req,

    output logic                   live_valid,
    input  logic                   live_ready,
    output hfh_arb_pkg::src_beat_t live,
    output logic                   live_due,  // a forwarded packet is past its decision

    output logic                     store_valid,
    input  logic                     store_ready,
    output hfh_arb_pkg::store_beat_t store
);

  import hfh_pkg::*;
  import hfh_arb_pkg::*;

  localparam int unsigned CHAN_IDX_W = clog2_min1(CHANNELS);
  localparam int unsigned WORD_IDX_W = 6;  // past the last word a 255-byte header reaches
  localparam int unsigned BEAT_IDX_W = WORD_IDX_W - 1;

  typedef logic [WORD_IDX_W-1:0] word_idx_t;
  typedef logic [BEAT_IDX_W-1:0] beat_idx_t;

  typedef struct packed {
    logic [RX_DATA_W-1:0] data;
    logic [3:0]           bytes;    // valid bytes from lane 0
    logic                 first;
    logic                 last;
    logic                 aborted;
  } word_t;

  // Value byte j of a field is lane (lane + j) mod 8 of the word in value byte order, taken from
  // the base word until the lane wraps and from the wrap word after it
  typedef struct packed {
    word_idx_t  base_word;
    word_idx_t  wrap_word;
    logic [2:0] lane;
    logic [3:0] bytes;
  } field_plan_t;

  // The template fields the plan reads
  typedef struct packed {
    logic       little;
    logic [7:0] header_bytes;
    field_t     seq;
    field_t     count;
    field_t     session;
  } head_fields_t;

  typedef struct packed {
    logic        little;
    field_plan_t seq;
    field_plan_t count;
    field_plan_t session;
    word_idx_t   fields_word;  // word with the last byte of the three fields
    logic [2:0]  fields_lane;
    logic [3:0]  kept_beat;    // first beat that holds a byte past the packet header
    logic [3:0]  lead;
  } plan_t;

  function automatic logic [RX_DATA_W-1:0] reverse_bytes(input logic [RX_DATA_W-1:0] value);
    logic [RX_DATA_W-1:0] result;
    for (int lane = 0; lane < RX_KEEP_W; lane++) begin
      result[8*lane+:8] = value[8*(RX_KEEP_W-1-lane)+:8];
    end
    return result;
  endfunction

  // Result byte j is value byte (j + amount) mod 8
  function automatic logic [RX_DATA_W-1:0] rotate_bytes(input logic [RX_DATA_W-1:0] value,
                                                        input logic [2:0] amount);
    logic [RX_DATA_W-1:0] by_one;
    logic [RX_DATA_W-1:0] by_two;
    by_one = amount[0] ? {value[7:0], value[63:8]} : value;
    by_two = amount[1] ? {by_one[15:0], by_one[63:16]} : by_one;
    return amount[2] ? {by_two[31:0], by_two[63:32]} : by_two;
  endfunction

  function automatic field_plan_t place_field(input field_t field, input logic [3:0] limit,
                                              input logic little, output logic [8:0] last_byte);
    field_plan_t place;
    place.bytes = (field.bytes > limit) ? limit : field.bytes;
    last_byte   = 9'(field.offset) + 9'(place.bytes) - 9'd1;
    if (little) begin
      place.base_word = word_idx_t'(field.offset[7:3]);
      place.wrap_word = word_idx_t'(field.offset[7:3]) + 1'b1;
      place.lane      = field.offset[2:0];
    end else begin
      place.base_word = word_idx_t'(last_byte[8:3]);
      place.wrap_word = word_idx_t'(last_byte[8:3]) - 1'b1;
      place.lane      = ~last_byte[2:0];
    end
    if (place.bytes == '0) begin
      last_byte = '0;
    end
    return place;
  endfunction

  function automatic logic [7:0] field_hits(input field_plan_t place, input word_idx_t index);
    logic [7:0] hits;
    logic       base_match;
    logic       wrap_match;
    base_match = (index == place.base_word);
    wrap_match = (index == place.wrap_word);
    for (int j = 0; j < 8; j++) begin
      hits[j] = (4'(j) < place.bytes) && (((4'(place.lane) + 4'(j)) > 4'd7) ? wrap_match :
          base_match);
    end
    return hits;
  endfunction

  // SKID
  logic                       ready_q;
  logic                       push;
  logic                       pop;
  word_t                      in_word;
  word_t                      word_q;
  word_t                      spare_q;
  logic                       word_valid;
  logic                       spare_valid;
  logic                       load_word;
  logic                       word_valid_next;
  logic                       spare_valid_next;

  // PACKET SEQUENCE
  logic                       expect_first;  // the next word taken opens a packet
  logic                       expect_first_next;
  logic                       next_valid;  // first word taken, packet not yet current
  logic                       next_valid_next;
  logic                       next_planned;
  logic                       advance;
  logic                       map_store;
  logic                       read_map;
  logic      [CHAN_IDX_W-1:0] read_channel;
  logic                       map_reading;
  logic                       plan_valid;  // the packet registers hold the current packet
  logic                       start;
  logic                       open;  // words of the packet are being consumed
  logic                       active;
  logic                       done;

  // PACKET REGISTERS
  head_fields_t               head_fields_q [MAX_TEMPLATES];
  head_fields_t               head_fields;
  chan_t                      channel_q;
  logic                       line_q;
  time_t                      stamp_q;
  tmpl_t                      template_q;
  tmpl_t                      map_rdata;
  plan_t                      plan_q;
  plan_t                      plan_new;
  chan_t                      next_channel_q;
  logic                       next_line_q;
  time_t                      next_stamp_q;
  tmpl_t                      next_template_q;
  plan_t                      next_plan_q;
  decision_t                  decision_q;
  page_t                      page_q;
  logic                       aborted_q;

  // HEADER CAPTURE
  word_idx_t                  word_idx_q;
  word_idx_t                  word_idx;
  logic                       fields_done;
  logic                       capturing;
  logic                       complete;
  logic                       truncated;
  logic                       cut;  // abort mark before the header fields
  logic                       short_q;
  logic                       head_valid_q;
  logic                       waiting;
  seq_t                       seq_q;
  count_t                     count_q;
  session_t                   session_q;
  seq_t                       seq_next;
  count_t                     count_next;
  session_t                   session_next;

  // BEATS
  logic                       decided;
  logic                       sent;
  logic                       odd;
  logic                       beat_odd;
  beat_idx_t                  beat_idx;
  logic                       emits;
  logic                       closes_q;  // the word at word_idx_q closes a beat past the header
  word_idx_t                  word_idx_next;
  logic      [           3:0] kept_beat_next;
  logic                       discard;
  logic                       sends;
  logic                       taken;
  logic                       offer;
  logic                       last_pop;
  logic                       needs_end;
  logic                       end_valid_q;
  logic      [ RX_DATA_W-1:0] low_q;  // even word of the beat being paired
  logic      [MRG_DATA_W-1:0] beat_data;
  logic      [           4:0] end_pos;
  logic      [           3:0] lead_here;
  logic                       kept;
  logic      [           3:0] beat_lead;
  logic      [           4:0] beat_bytes;
  logic                       beat_aborted;

  // SKID
  // Ready is a register, so a word can arrive in the cycle after the skid fills its first entry.
  // The second entry takes it. The next packet's first word is taken while the current packet
  // drains, and its template is read into the next-packet registers. A third packet waits
  // outside until the current one has ended and the next one has moved up.
  assign beat_ready = ready_q;
  assign push       = beat_valid && ready_q;

  always_comb begin
    in_word         = '0;
    in_word.data    = beat.data;
    in_word.bytes   = 4'd8;
    in_word.first   = beat.first;
    in_word.last    = beat.last;
    in_word.aborted = beat.aborted;
    for (int lane = RX_KEEP_W - 1; lane >= 0; lane--) begin
      if (!beat.keep[lane]) begin
        in_word.bytes = 4'(lane);
      end
    end
  end

  assign load_word         = !word_valid || pop;
  assign word_valid_next   = load_word ? (spare_valid || push) : 1'b1;
  assign spare_valid_next  = load_word ? (spare_valid && push) : (spare_valid || push);
  assign expect_first_next = push ? beat.last : expect_first;
  assign next_valid_next   = (push && beat.first) || (next_valid && !advance);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q      <= 1'b0;
      word_valid   <= 1'b0;
      spare_valid  <= 1'b0;
      expect_first <= 1'b1;
      next_valid   <= 1'b0;
    end else begin
      ready_q      <= !spare_valid_next && !(expect_first_next && next_valid_next);
      word_valid   <= word_valid_next;
      spare_valid  <= spare_valid_next;
      expect_first <= expect_first_next;
      next_valid   <= next_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (load_word) begin
      word_q <= spare_valid ? spare_q : in_word;
    end
    if (push && !(load_word && !spare_valid)) begin
      spare_q <= in_word;
    end
  end

  // TEMPLATE MAP
  // The map is read when a first word is taken. A map write wins the RAM, and the read is then
  // made from the captured channel in a later cycle. Writes to channels outside the build are
  // dropped rather than folded onto a lower channel.
  assign map_store = map_write && (32'(map_channel) < CHANNELS);
  assign read_map = !map_store && ((push && beat.first) ||
                                   (next_valid && !next_planned && !map_reading));
  assign read_channel = (push && beat.first) ? info.channel[CHAN_IDX_W-1:0] :
      next_channel_q[CHAN_IDX_W-1:0];

  hfh_ram_sp #(
      .DEPTH(CHANNELS),
      .WIDTH(TMPL_W)
  ) u_map (
      .clk   (clk),
      .enable(map_store || read_map),
      .write (map_store),
      .addr  (map_store ? map_channel[CHAN_IDX_W-1:0] : read_channel),
      .wdata (map_template),
      .rdata (map_rdata)
  );

  // TEMPLATE PLAN
  // The header fields of every template are copied into flops, so the plan is worked out from
  // a register and not from the templates input. A host write reaches the ports a cycle later.
  always_ff @(posedge clk) begin
    for (int id = 0; id < MAX_TEMPLATES; id++) begin
      head_fields_q[id] <= '{
          little: templates[id].little_endian,
          header_bytes: templates[id].header_bytes,
          seq: templates[id].seq,
          count: templates[id].count,
          session: templates[id].session
      };
    end
  end

  assign head_fields = head_fields_q[map_rdata];

  always_comb begin
    logic [8:0] seq_end;
    logic [8:0] count_end;
    logic [8:0] session_end;
    logic [8:0] fields_end;
    plan_new = '0;
    plan_new.little = head_fields.little;
    plan_new.seq = place_field(head_fields.seq, 4'd8, plan_new.little, seq_end);
    plan_new.count = place_field(head_fields.count, 4'd2, plan_new.little, count_end);
    plan_new.session = place_field(head_fields.session, 4'd8, plan_new.little, session_end);
    fields_end = (seq_end > count_end) ? seq_end : count_end;
    fields_end = (session_end > fields_end) ? session_end : fields_end;
    plan_new.fields_word = word_idx_t'(fields_end[8:3]);
    plan_new.fields_lane = fields_end[2:0];
    plan_new.kept_beat = head_fields.header_bytes[7:4];
    plan_new.lead = head_fields.header_bytes[3:0];
  end

  // NEXT PACKET
  // The next packet becomes current in the cycle the current one ends, straight from the map
  // read when that lands in the same cycle.
  assign advance = (next_planned || map_reading) && (!plan_valid || done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_reading  <= 1'b0;
      next_planned <= 1'b0;
      plan_valid   <= 1'b0;
    end else begin
      map_reading  <= read_map;
      next_planned <= (next_planned || map_reading) && !advance;
      plan_valid   <= advance || (plan_valid && !done);
    end
  end

  always_ff @(posedge clk) begin
    if (push && beat.first) begin
      next_channel_q <= info.channel;
      next_line_q    <= info.line;
      next_stamp_q   <= info.stamp;
    end
    if (map_reading && !advance) begin
      next_template_q <= map_rdata;
      next_plan_q     <= plan_new;
    end
    if (advance) begin
      channel_q  <= next_channel_q;
      line_q     <= next_line_q;
      stamp_q    <= next_stamp_q;
      template_q <= next_planned ? next_template_q : map_rdata;
      plan_q     <= next_planned ? next_plan_q : plan_new;
    end
  end

  // WORD POSITION
  assign start    = word_valid && word_q.first && plan_valid && !open && !end_valid_q;
  assign active   = open || start;
  assign word_idx = start ? '0 : word_idx_q;
  assign odd      = word_idx[0];
  assign emits    = word_q.last || (open && closes_q);

  // HEADER CAPTURE
  // Each field is taken from the word in value byte order, rotated to its lane.
  always_comb begin
    logic [RX_DATA_W-1:0] ordered;
    logic [RX_DATA_W-1:0] seq_lanes;
    logic [RX_DATA_W-1:0] count_lanes;
    logic [RX_DATA_W-1:0] session_lanes;
    logic [          7:0] seq_hits;
    logic [          7:0] count_hits;
    logic [          7:0] session_hits;

    ordered       = plan_q.little ? word_q.data : reverse_bytes(word_q.data);
    seq_lanes     = rotate_bytes(ordered, plan_q.seq.lane);
    count_lanes   = rotate_bytes(ordered, plan_q.count.lane);
    session_lanes = rotate_bytes(ordered, plan_q.session.lane);
    seq_hits      = field_hits(plan_q.seq, word_idx);
    count_hits    = field_hits(plan_q.count, word_idx);
    session_hits  = field_hits(plan_q.session, word_idx);

    seq_next      = start ? '0 : seq_q;
    count_next    = start ? '0 : count_q;
    session_next  = start ? '0 : session_q;
    for (int j = 0; j < 8; j++) begin
      if (seq_hits[j]) begin
        seq_next[8*j+:8] = seq_lanes[8*j+:8];
      end
      if (session_hits[j]) begin
        session_next[8*j+:8] = session_lanes[8*j+:8];
      end
    end
    for (int j = 0; j < 2; j++) begin
      if (count_hits[j]) begin
        count_next[8*j+:8] = count_lanes[8*j+:8];
      end
    end
  end

  assign capturing = word_valid && active && !fields_done;
  assign complete  = capturing && (word_idx == plan_q.fields_word) &&
      (!word_q.last || word_q.bytes > 4'(plan_q.fields_lane));
  assign truncated = capturing && word_q.last && !complete;
  assign cut = truncated && word_q.aborted;

  always_ff @(posedge clk) begin
    if (capturing) begin
      seq_q     <= seq_next;
      count_q   <= count_next;
      session_q <= session_next;
      short_q   <= truncated;
    end
  end

  // HEAD AND DECISION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fields_done  <= 1'b0;
      head_valid_q <= 1'b0;
      waiting      <= 1'b0;
      decided      <= 1'b0;
    end else begin
      fields_done <= (fields_done || complete || truncated) && !last_pop;
      if (complete || (truncated && !cut) ||
          (decision_valid && decision.action == DECIDE_RETRY)) begin
        head_valid_q <= 1'b1;
      end else if (head_ready) begin
        head_valid_q <= 1'b0;
      end
      if (head_valid_q && head_ready) begin
        waiting <= 1'b1;
      end else if (decision_valid) begin
        waiting <= 1'b0;
      end
      if ((decision_valid && decision.action != DECIDE_RETRY) || cut) begin
        decided <= 1'b1;
      end else if (last_pop) begin
        decided <= 1'b0;
      end
    end
  end

  // A frame cut before its fields carries nothing to decide on. The port drops it without a
  // head, so only the receive counters that saw the abort count it.
  always_ff @(posedge clk) begin
    if (cut) begin
      decision_q.action   <= DECIDE_DROP;
      decision_q.end_kind <= END_NONE;
    end else if (decision_valid && decision.action != DECIDE_RETRY) begin
      decision_q <= decision;
      page_q     <= decision_page;
    end
  end

  assign head_valid = head_valid_q;
  assign head.channel = channel_q;
  assign head.line = line_q;
  assign head.template_id = template_q;
  assign head.short_packet = short_q;
  assign head.first = seq_q;
  assign head.count = count_q;
  assign head.session = session_q;

  // WORD CONSUMPTION
  // A word that closes a beat waits for the decision, and every other word is consumed at once.
  // A beat closed before the header fields are complete only comes from a template whose fields
  // lie past its header, and it is discarded so that the port cannot wait on itself.
  assign discard = capturing && emits && !complete && !word_q.last;
  assign sends    = decided && (decision_q.action == DECIDE_FORWARD ||
                                decision_q.action == DECIDE_STORE);
  assign taken = (decision_q.action == DECIDE_FORWARD) ? live_ready : store_ready;
  assign offer = word_valid && open && (word_q.last || closes_q) && sends;
  assign pop      = word_valid && active && (!emits || discard ||
      (decided && (decision_q.action == DECIDE_DROP || taken)));
  assign last_pop = pop && word_q.last;

  // Past the header the index steps between the last two values, which keeps the parity
  always_comb begin
    if (pop) begin
      word_idx_next = (word_idx == '1) ? word_idx - 1'b1 : word_idx + 1'b1;
    end else begin
      word_idx_next = word_idx;
    end
    if (!advance) begin
      kept_beat_next = plan_q.kept_beat;
    end else if (next_planned) begin
      kept_beat_next = next_plan_q.kept_beat;
    end else begin
      kept_beat_next = plan_new.kept_beat;
    end
  end

  // The beat close of the next word is kept in a flop, so the offer to the merge and the buffer
  // leaves from flops with a few gates between.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open       <= 1'b0;
      sent       <= 1'b0;
      word_idx_q <= '0;
      closes_q   <= 1'b0;
    end else begin
      open       <= (open || start) && !last_pop;
      sent       <= (sent || (offer && taken)) && !last_pop;
      word_idx_q <= word_idx_next;
      closes_q   <= word_idx_next[0] && (word_idx_next[WORD_IDX_W-1:1] >= beat_idx_t'(kept_beat_next));
    end
  end

  // An even word is copied while it waits, which keeps the copy off the ready path
  always_ff @(posedge clk) begin
    if (word_valid && !odd) begin
      low_q <= word_q.data;
    end
  end

  // BEAT
  // Payload byte j sits at byte j mod 16 of its beat. A packet that ends before its first kept
  // byte sends one beat with no byte past its lead, or with one byte that carries the abort mark.
  // A beat is offered only while the packet is open, when the word index is its flop, so the
  // beat is built from the flop and not from the start of a packet.
  assign beat_odd     = word_idx_q[0];
  assign beat_idx     = word_idx_q[WORD_IDX_W-1:1];
  assign beat_data    = {word_q.data, beat_odd ? low_q : word_q.data};
  assign end_pos      = beat_odd ? 5'd8 + 5'(word_q.bytes) : 5'(word_q.bytes);
  assign lead_here    = (beat_idx == beat_idx_t'(plan_q.kept_beat)) ? plan_q.lead : 4'd0;
  assign kept         = (beat_idx >= beat_idx_t'(plan_q.kept_beat)) && (end_pos > 5'(lead_here));
  assign beat_lead    = sent ? 4'd0 : plan_q.lead;
  assign beat_aborted = word_q.last && word_q.aborted;
  assign beat_bytes   = kept ? end_pos : 5'(beat_lead) + 5'(beat_aborted);

  assign live_valid   = offer && decision_q.action == DECIDE_FORWARD;
  assign store_valid  = offer && decision_q.action == DECIDE_STORE;

  always_comb begin
    live                        = '0;
    live.beat.source            = 3'(PORT);
    live.beat.first             = !sent;
    live.beat.last              = word_q.last;
    live.beat.aborted           = beat_aborted;
    live.beat.lead              = beat_lead;
    live.beat.bytes             = beat_bytes;
    live.beat.data              = beat_data;
    live.beat.desc.channel      = channel_q;
    live.beat.desc.template_id  = template_q;
    live.beat.desc.origin       = line_q ? ORIGIN_B : ORIGIN_A;
    live.beat.desc.epoch        = decision_q.epoch;
    live.beat.desc.first_seq    = decision_q.first_seq;
    live.beat.desc.skip         = decision_q.skip;
    live.beat.desc.count        = decision_q.count;
    live.beat.desc.venue        = decision_q.venue;
    live.beat.desc.key_kind     = decision_q.key_kind;
    live.beat.desc.every_change = decision_q.every_change;
    live.beat.desc.stamp        = stamp_q;
    live.ticketed               = 1'b1;
    live.ticket                 = decision_q.ticket;
    live.channel                = channel_q;
    live.item_last              = word_q.last;
  end

  always_comb begin
    store          = '0;
    store.first    = !sent;
    store.page     = page_q;
    store.behind   = decision_q.behind;
    store.end_kind = decision_q.end_kind;
    store.head     = head;
    store.stamp    = stamp_q;
    store.lead     = beat_lead;
    store.data     = beat_data;
    store.bytes    = beat_bytes;
    store.last     = word_q.last;
    store.aborted  = beat_aborted;
  end

  // LIVE DUE
  // The merge takes the decision itself in the cycle it lands, so only the registered part of
  // a forwarded packet's span leaves here.
  assign live_due = decided && decision_q.action == DECIDE_FORWARD && open;

  // END REQUEST
  // A stored packet's provisional end comes from its store writer once the packet is in the RAM
  assign needs_end = (decision_q.end_kind == END_CONFIRM) || (decision_q.end_kind == END_PREV_TAIL) ||
      (decision_q.end_kind == END_PROVISIONAL && decision_q.action == DECIDE_DROP);
  assign done = (last_pop && !needs_end) || (end_valid_q && end_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid_q <= 1'b0;
    end else if (last_pop && needs_end) begin
      end_valid_q <= 1'b1;
    end else if (end_ready) begin
      end_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (last_pop) begin
      aborted_q <= word_q.aborted;
    end
  end

  assign end_valid = end_valid_q;

  always_comb begin
    end_req         = '0;
    end_req.kind    = decision_q.end_kind;
    end_req.head    = head;
    end_req.aborted = aborted_q;
  end

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && !beat_ready |=> beat_valid &&
                   $stable(
      beat
  ))
  else $error("hfh_arb_port: input word changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !spare_valid)
  else $error("hfh_arb_port: word taken with the skid full");
  assert property (@(posedge clk) disable iff (!rst_n) push |-> beat.first == expect_first)
  else $error("hfh_arb_port: packet framing broken");
  assert property (@(posedge clk) disable iff (!rst_n) push && beat.first |-> !next_valid)
  else $error("hfh_arb_port: first word taken with the next-packet registers full");
  assert property (@(posedge clk) disable iff (!rst_n) push && !beat.last |-> &beat.keep)
  else $error("hfh_arb_port: partial word inside a packet");
  assert property (@(posedge clk) disable iff (!rst_n) word_valid && !open |-> word_q.first)
  else $error("hfh_arb_port: packet does not open with a first word");
  assert property (@(posedge clk) disable iff (!rst_n) head_valid && !head_ready |=> head_valid &&
                   $stable(
      head
  ))
  else $error("hfh_arb_port: head withdrawn or changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) decision_valid |-> waiting)
  else $error("hfh_arb_port: decision without a taken head");
  assert property (@(posedge clk) disable iff (!rst_n) live_valid && !live_ready |=> live_valid &&
                   $stable(
      live
  ))
  else $error("hfh_arb_port: live beat withdrawn or changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) store_valid && !store_ready |=> store_valid
                   && $stable(
      store
  ))
  else $error("hfh_arb_port: store beat withdrawn or changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) end_valid && !end_ready |=> end_valid &&
                   $stable(
      end_req
  ))
  else $error("hfh_arb_port: end request withdrawn or changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) cut |-> !waiting && !decided && !head_valid_q)
  else $error("hfh_arb_port: frame cut before its fields while a head is out");
  assert property (@(posedge clk) disable iff (!rst_n) last_pop |-> decided)
  else $error("hfh_arb_port: packet ended before its decision");
  assert property (@(posedge clk) disable iff (!rst_n)
                   closes_q == (word_idx_q[0] && word_idx_q[WORD_IDX_W-1:1] >=
                                beat_idx_t'(plan_q.kept_beat)))
  else $error("hfh_arb_port: beat close flop out of step with the word index");
  assert property (@(posedge clk) disable iff (!rst_n) live_valid |-> $stable(channel_q))
  else $error("hfh_arb_port: live packet changed channel after its ticket was shown");
`endif

endmodule
