// Exactly-once sequencing through the arbitration rules, one engine operation a cycle.
module seq_once_rules #(
    parameter int unsigned QUIET_BOUND = 6  // operations after the last header until every check holds
) (
    input logic clk,
    input logic rst_n,

    // Tracked sequence and channel settings, taken while in reset
    input logic            pick_channel,
    input logic            pick_session,
    input logic [7:0]      pick_seq,
    input logic [1:0][1:0] pick_mode,
    input logic [1:0]      pick_enable,
    input logic [1:0][1:0] pick_window,
    input logic [1:0][2:0] pick_cap,

    // Operation of the cycle
    input logic       stop,
    input logic [1:0] op_kind,     // header, end, report or declare
    input logic       op_slot,     // packet slot for the first three
    input logic       op_channel,  // declare
    input logic       op_stale,    // declare: names a hole other than the open one
    input logic       behind,      // the channel has buffered data ahead in the stream

    // New packet
    input logic       offer_channel,
    input logic       offer_line,
    input logic       offer_session_up,
    input logic [7:0] offer_seq,
    input logic [1:0] offer_count,
    input logic       offer_runt,

    // How the packet ends, taken with its decision
    input logic       aborted,
    input logic [1:0] abort_at,
    input logic       report_empty,
    input logic       full,
    input logic [1:0] pages
);

  import hfh_pkg::*;
  import hfh_arb_pkg::*;

  localparam int unsigned MODEL_SLOTS = 2;
  localparam int unsigned MODEL_CHANNELS = 2;
  localparam int unsigned QUIET_W = $clog2(QUIET_BOUND + 1);

  // The rules keep 64-bit sequences, but every sequence here stays below 2^10, so the model
  // stores ten bits of each and asserts that no bit above is ever set. The solver then works
  // on ten-bit compares.
  localparam int unsigned KEEP_W = 10;
  typedef logic [KEEP_W-1:0] short_seq_t;

  typedef struct packed {
    logic       valid;
    short_seq_t lo;
    short_seq_t hi;
    page_t      head;
    page_t      tail;
    logic [6:0] packets;
    pages_t     pages;
  } short_segment_t;

  typedef struct packed {
    logic           started;
    logic           confirmed;
    logic           announced;
    ticket_t        start_ticket;
    logic           prev_valid;
    logic           session;
    logic           prev_session;
    short_seq_t     prev_end;
    short_seq_t     next;
    short_seq_t     high;
    logic [7:0]     opened;
    short_segment_t first;
    short_segment_t second;
    ticket_t        issue;
  } short_state_t;

  function automatic segment_t widen_segment(input short_segment_t short_segment);
    return
    '{
        valid: short_segment.valid,
        lo: seq_t'(short_segment.lo),
        hi: seq_t'(short_segment.hi),
        head: short_segment.head,
        tail: short_segment.tail,
        packets: short_segment.packets,
        pages: short_segment.pages
    }
    ;
  endfunction

  function automatic short_segment_t narrow_segment(input segment_t segment);
    return
    '{
        valid: segment.valid,
        lo: short_seq_t'(segment.lo),
        hi: short_seq_t'(segment.hi),
        head: segment.head,
        tail: segment.tail,
        packets: segment.packets,
        pages: segment.pages
    }
    ;
  endfunction

  function automatic chan_state_t widen(input short_state_t short_state);
    chan_state_t wide;
    wide              = '0;
    wide.started      = short_state.started;
    wide.confirmed    = short_state.confirmed;
    wide.announced    = short_state.announced;
    wide.start_ticket = short_state.start_ticket;
    wide.prev_valid   = short_state.prev_valid;
    wide.session      = session_t'(short_state.session);
    wide.prev_session = session_t'(short_state.prev_session);
    wide.prev_end     = seq_t'(short_state.prev_end);
    wide.next         = seq_t'(short_state.next);
    wide.high         = seq_t'(short_state.high);
    wide.opened       = opened_t'(short_state.opened);
    wide.first        = widen_segment(short_state.first);
    wide.second       = widen_segment(short_state.second);
    wide.issue        = short_state.issue;
    return wide;
  endfunction

  function automatic short_state_t narrow(input chan_state_t wide);
    short_state_t short_state;
    short_state.started      = wide.started;
    short_state.confirmed    = wide.confirmed;
    short_state.announced    = wide.announced;
    short_state.start_ticket = wide.start_ticket;
    short_state.prev_valid   = wide.prev_valid;
    short_state.session      = wide.session[0];
    short_state.prev_session = wide.prev_session[0];
    short_state.prev_end     = short_seq_t'(wide.prev_end);
    short_state.next         = short_seq_t'(wide.next);
    short_state.high         = short_seq_t'(wide.high);
    short_state.opened       = 8'(wide.opened);
    short_state.first        = narrow_segment(wide.first);
    short_state.second       = narrow_segment(wide.second);
    short_state.issue        = wide.issue;
    return short_state;
  endfunction

  function automatic logic fits(input chan_state_t wide);
    return widen(narrow(wide)) == wide;
  endfunction

  typedef enum logic [1:0] {
    SLOT_IDLE   = 2'd0,
    SLOT_END    = 2'd1,  // end operation owed
    SLOT_REPORT = 2'd2   // late abort report owed
  } slot_state_e;

  typedef enum logic [1:0] {
    PICK_HEAD    = 2'd0,
    PICK_END     = 2'd1,
    PICK_REPORT  = 2'd2,
    PICK_DECLARE = 2'd3
  } pick_e;

  // CONFIGURATION AND TRACKED SEQUENCE
  logic                           track_channel;
  logic                           track_session;
  logic      [               7:0] track_seq;
  chan_cfg_t [MODEL_CHANNELS-1:0] chan_cfg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_channel <= pick_channel;
      track_session <= pick_session;
      track_seq     <= pick_seq;
      for (int channel = 0; channel < MODEL_CHANNELS; channel++) begin
        chan_cfg[channel] <= '0;
        chan_cfg[channel].enable <= pick_enable[channel];
        chan_cfg[channel].arb_mode    <= (pick_mode[channel] == 2'd3) ? ARB_FIRST :
            arb_mode_e'(pick_mode[channel]);
        chan_cfg[channel].wait_window <= 16'(pick_window[channel]);
        chan_cfg[channel].ahead_cap <= 16'(pick_cap[channel]);
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic line_enabled(input chan_cfg_t cfg, input logic line);
    return cfg.enable && (cfg.arb_mode == ARB_FIRST || (cfg.arb_mode == ARB_A_ONLY && !line) ||
                          (cfg.arb_mode == ARB_B_ONLY && line));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ENVIRONMENT STATE
  logic stopped;
  logic [QUIET_W-1:0] quiet_cycles;
  logic declare_turn;
  slot_state_e slot_state[MODEL_SLOTS];
  logic [MODEL_SLOTS-1:0] pkt_channel;
  logic [MODEL_SLOTS-1:0] pkt_line;
  logic [MODEL_SLOTS-1:0] pkt_session;
  logic [MODEL_SLOTS-1:0] pkt_runt;
  logic [MODEL_SLOTS-1:0][7:0] pkt_seq;
  logic [MODEL_SLOTS-1:0][1:0] pkt_count;
  plan_e pkt_plan[MODEL_SLOTS];
  short_seq_t pkt_first[MODEL_SLOTS];
  logic [MODEL_SLOTS-1:0][3:0] pkt_keep;
  ticket_t pkt_ticket[MODEL_SLOTS];
  logic [MODEL_SLOTS-1:0] pkt_trimmed;
  end_kind_e pkt_end_kind[MODEL_SLOTS];
  logic [MODEL_SLOTS-1:0] pkt_aborted;
  logic [MODEL_SLOTS-1:0] pkt_full;
  logic [MODEL_SLOTS-1:0] pkt_kept;  // END_CONFIRM: a kept byte reached the merge
  logic [MODEL_SLOTS-1:0] pkt_report;  // END_CONFIRM: a report follows the end
  logic [MODEL_SLOTS-1:0][1:0] pkt_pages;
  short_seq_t pkt_missing[MODEL_SLOTS];  // k of a late abort
  logic [MODEL_CHANNELS-1:0][1:0] line_session;

  // RULE STATE
  short_state_t chan_state[MODEL_CHANNELS];
  logic [MODEL_CHANNELS-1:0] session_pending;
  ticket_t session_ticket[MODEL_CHANNELS];
  logic [7:0] now;

  // OPERATION
  // After stop no header is taken, owed ends and reports go first, and the two channels are
  // declared in turn, which stands in for the expiry of every wait window.
  pick_e pick;
  logic slot;
  logic op_valid;
  op_t op;
  logic offer_session;
  chan_state_t state;
  chan_cfg_t cfg;
  compare_t cmp;
  logic urgent;
  logic urgent_slot;

  always_comb begin
    urgent      = 1'b0;
    urgent_slot = 1'b0;
    for (int index = MODEL_SLOTS - 1; index >= 0; index--) begin
      if (slot_state[index] != SLOT_IDLE) begin
        urgent      = 1'b1;
        urgent_slot = 1'(index);
      end
    end
    if (stopped) begin
      pick = urgent ? ((slot_state[urgent_slot] == SLOT_END) ? PICK_END : PICK_REPORT) :
          PICK_DECLARE;
      slot = urgent_slot;
    end else begin
      pick = pick_e'(op_kind);
      slot = op_slot;
    end
  end

  // Reports of one channel come in ticket order, as the merge sent their packets
  logic report_behind;
  assign report_behind = (slot_state[1-slot] == SLOT_REPORT) &&
      (pkt_channel[1-slot] == pkt_channel[slot]) &&
      (pkt_ticket[1-slot] < pkt_ticket[slot]);

  assign offer_session = line_session[offer_channel][offer_line] || offer_session_up;

  always_comb begin
    op       = '0;
    op_valid = 1'b0;
    unique case (pick)
      PICK_HEAD: begin
        op_valid   = slot_state[slot] == SLOT_IDLE && !stopped && !stop;
        op.op      = OP_DECIDE;
        op.port    = 2'(slot);
        op.channel = chan_t'(offer_channel);
        op.a       = seq_t'(offer_seq);
        op.b       = seq_t'(offer_seq) + seq_t'(offer_count);
        op.c       = seq_t'(offer_seq) + seq_t'(offer_count);
        op.session = session_t'(offer_session);
        op.count   = count_t'(offer_count);
        op.line    = offer_line;
        op.runt    = offer_runt;
      end
      PICK_END: begin
        op_valid   = slot_state[slot] == SLOT_END;
        op.op      = OP_END;
        op.port    = 2'(slot);
        op.channel = chan_t'(pkt_channel[slot]);
        op.kind    = pkt_end_kind[slot];
        op.a       = seq_t'(pkt_first[slot]);
        op.b       = seq_t'(pkt_first[slot]) + seq_t'(pkt_keep[slot]);
        op.c       = seq_t'(pkt_seq[slot]) + seq_t'(pkt_count[slot]);
        op.session = session_t'(pkt_session[slot]);
        op.ticket  = pkt_ticket[slot];
        op.aborted = pkt_aborted[slot];
        op.trimmed = pkt_trimmed[slot];
        op.kept    = pkt_kept[slot];
        if (pkt_end_kind[slot] == END_HEARTBEAT) begin
          op.a = seq_t'(pkt_seq[slot]);
          op.b = seq_t'(pkt_seq[slot]);
        end
        if (pkt_end_kind[slot] == END_OLD_TAIL) begin
          op.b = op.c;
        end
        if (pkt_plan[slot] == PLAN_STORE) begin
          op.full        = pkt_full[slot];
          op.chain.tag   = 4'(slot);
          op.chain.pages = pages_t'(pkt_pages[slot]);
        end
      end
      PICK_REPORT: begin
        op_valid     = slot_state[slot] == SLOT_REPORT && !report_behind;
        op.op        = OP_ABORT;
        op.channel   = chan_t'(pkt_channel[slot]);
        op.a         = seq_t'(pkt_missing[slot]);
        op.b         = seq_t'(pkt_first[slot]) + seq_t'(pkt_keep[slot]);
        op.c         = op.b;
        op.delivered = pkt_missing[slot] != pkt_first[slot];
        op.expected  = 1'b1;
        op.ticket    = pkt_ticket[slot];
      end
      default: begin
        op_valid   = 1'b1;
        op.op      = OP_DECLARE;
        op.channel = stopped ? chan_t'(declare_turn) : chan_t'(op_channel);
        op.a       = seq_t'(8'(chan_state[op.channel[0]].opened + 8'(!stopped && op_stale)));
      end
    endcase
  end

  // Compares of the engine's second stage, made here in the same cycle
  always_comb begin
    seq_t    operand[3];
    seq_t    target [CMP_TARGETS];
    opened_t age;
    state                 = widen(chan_state[op.channel[0]]);
    cfg                   = chan_cfg[op.channel[0]];
    operand[OPERAND_A]    = op.a;
    operand[OPERAND_B]    = op.b;
    operand[OPERAND_C]    = op.c;
    target[CMP_NEXT]      = state.next;
    target[CMP_HIGH]      = state.high;
    target[CMP_FIRST_LO]  = state.first.lo;
    target[CMP_FIRST_HI]  = state.first.hi;
    target[CMP_SECOND_LO] = state.second.lo;
    target[CMP_SECOND_HI] = state.second.hi;
    target[CMP_PREV_END]  = state.prev_end;
    cmp                   = '0;
    for (int o = 0; o < 3; o++) begin
      for (int t = 0; t < CMP_TARGETS; t++) begin
        cmp.lt[o][t] = operand[o] < target[t];
        cmp.eq[o][t] = operand[o] == target[t];
      end
    end
    age                   = opened_t'(now) - state.opened;
    cmp.c_above_b         = op.b < op.c;
    cmp.a_eq_b            = op.a == op.b;
    cmp.high_above_next   = state.next < state.high;
    cmp.high_above_first  = state.first.hi < state.high;
    cmp.high_above_second = state.second.hi < state.high;
    cmp.current           = state.started && (op.session == state.session);
    cmp.previous          = state.prev_valid && (op.session == state.prev_session);
    cmp.late              = age >= opened_t'(cfg.wait_window);
    cmp.same_hole         = op.a[OPENED_W-1:0] == state.opened;
    cmp.start_packet      = op.ticket == state.start_ticket;
  end

  // DESIGN
  chan_state_t                 rule_state;
  /* verilator lint_off UNUSEDSIGNAL */
  decision_t                   decision;  // keep_first and template_id go to the trim
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [          1:0] event_valid;
  hole_evt_t                   events                                                 [2];
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [          1:0] park_valid;
  park_t                       parks                                                  [2];
  logic        [          1:0] link_valid;
  link_t                       links                                                  [2];
  logic        [          3:0] stat_valid;
  logic        [STAT_ID_W-1:0] stat_ids                                               [4];
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [          2:0] relabel_valid;
  relabel_t                    relabels                                               [3];
  logic                        session_mark;

  hfh_arb_rules u_rules (
      .op             (op),
      .state          (state),
      .cmp            (cmp),
      .cfg            (cfg),
      .now            (opened_t'(now)),
      .session_pending(session_pending[op.channel[0]]),
      .session_ticket (session_ticket[op.channel[0]]),
      .behind         (behind),
      .state_next     (rule_state),
      .decision       (decision),
      .event_valid    (event_valid),
      .events         (events),
      .park_valid     (park_valid),
      .parks          (parks),
      .relabel_valid  (relabel_valid),
      .relabels       (relabels),
      .link_valid     (link_valid),
      .links          (links),
      .stat_valid     (stat_valid),
      .stat_ids       (stat_ids),
      .session_mark   (session_mark)
  );

  // Session tokens are never reported sent. A packet ticketed before a session token holds its
  // channel until its abort is handled, so the token cannot have left when that report is judged.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int channel = 0; channel < MODEL_CHANNELS; channel++) begin
        chan_state[channel] <= '0;
      end
      session_pending <= '0;
      now             <= '0;
    end else begin
      now <= now + 1'b1;
      if (op_valid) begin
        chan_state[op.channel[0]] <= narrow(rule_state);
        if (session_mark) begin
          session_pending[op.channel[0]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid && session_mark) begin
      session_ticket[op.channel[0]] <= state.issue;
    end
  end

  // PACKET SLOTS
  function automatic logic [1:0] kept_before_abort(input count_t keep_count, input logic [1:0] at);
    return (keep_count > count_t'(at)) ? at : 2'(keep_count);
  endfunction

  logic nothing_kept;
  assign nothing_kept = decision.keep_count == '0 || (aborted && report_empty && kept_before_abort(
      decision.keep_count, abort_at
  ) == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < MODEL_SLOTS; index++) begin
        slot_state[index] <= SLOT_IDLE;
      end
      line_session <= '0;
      stopped      <= 1'b0;
      quiet_cycles <= '0;
      declare_turn <= 1'b0;
    end else begin
      if (stop) begin
        stopped <= 1'b1;
      end
      if (stopped && quiet_cycles != QUIET_W'(QUIET_BOUND)) begin
        quiet_cycles <= quiet_cycles + 1'b1;
      end
      if (stopped && pick == PICK_DECLARE) begin
        declare_turn <= !declare_turn;
      end
      if (op_valid) begin
        unique case (pick)
          PICK_HEAD: begin
            line_session[offer_channel][offer_line] <= offer_session;
            if (decision.plan == PLAN_LIVE && decision.end_kind == END_NONE) begin
              if (nothing_kept) begin
                slot_state[slot] <= SLOT_END;
              end else if (aborted) begin
                slot_state[slot] <= SLOT_REPORT;
              end
            end else if (decision.end_kind != END_NONE) begin
              slot_state[slot] <= SLOT_END;
            end
          end
          // A packet of an unconfirmed session that kept bytes before its abort is also reported
          PICK_END: slot_state[slot] <= pkt_report[slot] ? SLOT_REPORT : SLOT_IDLE;
          PICK_REPORT: slot_state[slot] <= SLOT_IDLE;
          default: begin
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid && pick == PICK_HEAD) begin
      pkt_channel[slot] <= offer_channel;
      pkt_line[slot] <= offer_line;
      pkt_session[slot] <= offer_session;
      pkt_seq[slot] <= offer_seq;
      pkt_count[slot] <= offer_count;
      pkt_runt[slot] <= offer_runt;
      pkt_plan[slot] <= decision.plan;
      pkt_first[slot] <= short_seq_t'(decision.first_seq);
      pkt_keep[slot] <= 4'(decision.keep_count);
      pkt_ticket[slot] <= decision.ticket;
      pkt_trimmed[slot] <= decision.trimmed;
      pkt_aborted[slot] <= aborted;
      pkt_full[slot] <= full;
      pkt_pages[slot] <= (pages == 2'd0 && !full) ? 2'd1 : pages;
      pkt_missing[slot] <= short_seq_t'(decision.first_seq) + short_seq_t'(kept_before_abort(
          decision.keep_count, abort_at
      ));
      pkt_end_kind[slot] <= decision.end_kind;
      pkt_kept[slot] <= !nothing_kept;
      pkt_report[slot] <= decision.end_kind == END_CONFIRM && aborted && !nothing_kept;
      if (decision.end_kind == END_CONFIRM && nothing_kept) begin
        pkt_aborted[slot] <= 1'b1;
      end
      if (decision.plan == PLAN_LIVE && decision.end_kind == END_NONE && nothing_kept) begin
        // Nothing kept: the trim ends the packet itself
        pkt_aborted[slot]  <= 1'b1;
        pkt_end_kind[slot] <= END_ABORT;
      end
    end
  end

  // LEDGER
  // Copies of the tracked sequence held in buffer chains, by owner. A stored packet joins its
  // writer tag at its end operation, before that operation's relabels. A move to the release
  // queue is a delivery, and a move to the free list drops the copy.
  logic [3:0][1:0] writer_copies;
  logic [3:0][1:0] ahead_copies;
  logic [3:0][1:0] writer_next;
  logic [3:0][1:0] ahead_next;
  logic [1:0]      delivered;
  logic [1:0]      declared;
  logic [2:0]      live_add;  // cut-through packets
  logic [2:0]      release_add;  // chains moved to the release queue
  logic [2:0]      delivered_add;
  logic [2:0]      declared_add;
  logic            revealed;
  logic            session_begun;
  logic [7:0]      session_first;
  logic            owed;

  function automatic logic [1:0] saturate(input logic [3:0] value);
    return (value > 4'd3) ? 2'd3 : value[1:0];
  endfunction

  function automatic logic covers(input seq_t lo, input seq_t hi, input logic [7:0] seq);
    return (lo <= seq_t'(seq)) && (seq_t'(seq) < hi);
  endfunction

  logic mine;
  assign mine = op.channel[0] == track_channel && op.session == session_t'(track_session);

  assign delivered_add = live_add + release_add;

  always_comb begin
    seq_t         stop_at;
    logic   [1:0] moved;
    owner_t       from;
    owner_t       to;
    live_add     = '0;
    release_add  = '0;
    declared_add = '0;
    writer_next  = writer_copies;
    ahead_next   = ahead_copies;
    stop_at      = decision.first_seq + seq_t'(decision.keep_count);
    if (aborted) begin
      stop_at = decision.first_seq + seq_t'(kept_before_abort(decision.keep_count, abort_at));
    end

    // Live packets deliver up to their abort point
    if (op_valid && pick == PICK_HEAD && mine && decision.plan == PLAN_LIVE && covers(
            decision.first_seq, stop_at, track_seq
        )) begin
      live_add = 3'd1;
    end

    // Stored packets
    if (op_valid && pick == PICK_END && mine && pkt_plan[slot] == PLAN_STORE &&
        !pkt_full[slot] && covers(
            op.a, op.b, track_seq
        )) begin
      writer_next[slot] = saturate(4'(writer_next[slot]) + 4'd1);
    end

    // Relabels, in list order
    for (int i = 0; i < 3; i++) begin
      from  = relabels[i].from;
      to    = relabels[i].to;
      moved = '0;
      if (op_valid && relabel_valid[i]) begin
        if (from.kind == OWN_WRITER && from.id[6:2] == '0) begin
          moved = writer_next[from.id[1:0]];
          writer_next[from.id[1:0]] = '0;
        end else if (from.kind == OWN_AHEAD && from.id[5:1] == '0) begin
          moved = ahead_next[{from.id[6], from.id[0]}];
          ahead_next[{from.id[6], from.id[0]}] = '0;
        end
        if (to.kind == OWN_QUEUED) begin
          release_add = release_add + 3'(moved);
        end else if (to.kind == OWN_WRITER && to.id[6:2] == '0) begin
          writer_next[to.id[1:0]] = saturate(4'(writer_next[to.id[1:0]]) + 4'(moved));
        end else if (to.kind == OWN_AHEAD && to.id[5:1] == '0) begin
          ahead_next[{to.id[6], to.id[0]}] =
              saturate(4'(ahead_next[{to.id[6], to.id[0]}]) + 4'(moved));
        end
      end
    end

    // Declared and abandoned ranges
    for (int i = 0; i < 2; i++) begin
      if (op_valid && event_valid[i] && events[i].channel == chan_t'(track_channel) &&
          events[i].session == session_t'(track_session) &&
          covers(
              events[i].lo, events[i].hi, track_seq
          ) && (events[i].kind == HOLE_DECLARED || events[i].kind == HOLE_SESSION ||
                (events[i].kind == HOLE_ABORT && events[i].declared_now))) begin
        declared_add = declared_add + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writer_copies <= '0;
      ahead_copies  <= '0;
      delivered     <= '0;
      declared      <= '0;
    end else begin
      writer_copies <= writer_next;
      ahead_copies  <= ahead_next;
      delivered     <= saturate(4'(delivered) + 4'(delivered_add));
      declared      <= saturate(4'(declared) + 4'(declared_add));
    end
  end

  // The design owes an account of the tracked sequence once a packet of its session on an
  // enabled line has ended clean past it, or was admitted at its header, and the session began
  // at or below it.
  logic       reveal_now;
  logic       begin_now;
  logic [7:0] begin_seq;

  always_comb begin
    logic past_head;
    logic past_slot;
    past_head  = {1'b0, track_seq} < {1'b0, offer_seq} + 9'(offer_count);
    past_slot  = {1'b0, track_seq} < {1'b0, pkt_seq[slot]} + 9'(pkt_count[slot]);
    reveal_now = 1'b0;
    // A first start on a channel with no session can still be undone, so it reveals its range
    // only by a clean end or a delivering abort
    if (op_valid && pick == PICK_HEAD && mine && past_head && line_enabled(
            cfg, offer_line
        ) && !offer_runt && (decision.plan == PLAN_LIVE || decision.end_kind == END_QUEUED ||
                             (decision.end_kind == END_NONE && !aborted)) &&
            !(decision.end_kind == END_CONFIRM && !state.started)) begin
      reveal_now = 1'b1;
    end
    if (op_valid && pick == PICK_REPORT && pkt_channel[slot] == track_channel &&
        pkt_session[slot] == track_session && past_slot && line_enabled(
            cfg, pkt_line[slot]
        ) && op.delivered) begin
      reveal_now = 1'b1;
    end
    if (op_valid && pick == PICK_END && mine && past_slot && line_enabled(
            cfg, pkt_line[slot]
        ) && !pkt_runt[slot] && !pkt_aborted[slot]) begin
      reveal_now = 1'b1;
    end
    // A session begins where its report to hfh_gap says: a session token, or a first start
    // without one, reported with an empty range when it takes hold
    begin_now = 1'b0;
    begin_seq = '0;
    for (int i = 0; i < 2; i++) begin
      if (op_valid && event_valid[i] && events[i].kind == HOLE_SESSION &&
          (events[i].token_sent || events[i].lo == events[i].hi) &&
          events[i].channel == chan_t'(track_channel) &&
          events[i].new_session == session_t'(track_session)) begin
        begin_now = 1'b1;
        begin_seq = 8'(events[i].new_first);
      end
    end
  end

  // A packet seen before its session is reported obliges nothing, because a first start may
  // still be undone and the session may then begin below that packet
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      revealed      <= 1'b0;
      session_begun <= 1'b0;
    end else begin
      revealed      <= revealed || (reveal_now && (session_begun || begin_now));
      session_begun <= session_begun || begin_now;
    end
  end

  always_ff @(posedge clk) begin
    if (begin_now && !session_begun) begin
      session_first <= begin_seq;
    end
  end

  assign owed = revealed && session_begun && (track_seq >= session_first);

  // PROPERTIES
  // Yosys takes one clocked expression per property. The Verilator testbench binds the same
  // checks written as implications.
  assert property (@(posedge clk) disable iff (!rst_n) delivered <= 2'd1);
  assert property (@(posedge clk) disable iff (!rst_n) declared <= 2'd1);
  assert property (@(posedge clk) disable iff (!rst_n) !(delivered != '0 && declared != '0));
  assert property (@(posedge clk) disable iff (!rst_n)
      quiet_cycles != QUIET_W'(QUIET_BOUND) || !owed || (delivered != '0) || (declared != '0));

  // The narrow copies lose nothing
  assert property (@(posedge clk) disable iff (!rst_n) !op_valid || fits(rule_state));
  assert property (@(posedge clk) disable iff (!rst_n)
      !(op_valid && pick == PICK_HEAD) || (decision.first_seq == seq_t'(short_seq_t'(decision.first_seq)) &&
                                           decision.keep_count < count_t'(16)));

`ifdef FORMAL
  // Reset in the first cycle only
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  // Each way of settling the tracked sequence is reached
  cover property (@(posedge clk) disable iff (!rst_n) live_add != '0);
  cover property (@(posedge clk) disable iff (!rst_n) release_add != '0);
  cover property (@(posedge clk) disable iff (!rst_n) declared_add != '0 && op.op == OP_DECLARE);
  cover property (@(posedge clk) disable iff (!rst_n)
      declared_add != '0 && op.op == OP_END && op.kind == END_SESSION);
  cover property (@(posedge clk) disable iff (!rst_n) declared_add != '0 && op.op == OP_ABORT);
  cover property (@(posedge clk) disable iff (!rst_n)
      quiet_cycles == QUIET_W'(QUIET_BOUND) && owed && delivered != '0);
  cover property (@(posedge clk) disable iff (!rst_n)
      quiet_cycles == QUIET_W'(QUIET_BOUND) && owed && declared != '0);
`endif

endmodule
