// Sequencing rules of one engine operation: new channel state and everything it sends.
module hfh_arb_rules (
    input hfh_arb_pkg::op_t op,
    input hfh_arb_pkg::chan_state_t state,
    input hfh_arb_pkg::compare_t cmp,
    /* verilator lint_off UNUSEDSIGNAL */
    input hfh_pkg::chan_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input hfh_arb_pkg::opened_t now,
    input logic session_pending,
    input hfh_arb_pkg::ticket_t session_ticket,
    input logic behind,  // buffered data of the channel is still ahead in the stream

    output hfh_arb_pkg::chan_state_t state_next,
    output hfh_arb_pkg::decision_t   decision,

    output logic                  [                   1:0] event_valid,
    output hfh_pkg::hole_evt_t                             events       [2],
    output logic                  [                   1:0] park_valid,
    output hfh_arb_pkg::park_t                             parks        [2],
    output logic                  [                   2:0] relabel_valid,
    output hfh_arb_pkg::relabel_t                          relabels     [3],
    output logic                  [                   1:0] link_valid,
    output hfh_arb_pkg::link_t                             links        [2],
    output logic                  [                   3:0] stat_valid,
    output logic                  [hfh_pkg::STAT_ID_W-1:0] stat_ids     [4],
    output logic                                           session_mark
);

  import hfh_pkg::*;
  import hfh_arb_pkg::*;

  rule_step_t decide_step;
  rule_step_t end_step;
  rule_step_t step;

  // HEADER DECISION AND PACKET END
  hfh_arb_rules_decide u_decide (
      .op    (op),
      .state (state),
      .cmp   (cmp),
      .cfg   (cfg),
      .behind(behind),
      .step  (decide_step)
  );

  hfh_arb_rules_end u_end (
      .op   (op),
      .state(state),
      .cmp  (cmp),
      .cfg  (cfg),
      .step (end_step)
  );

  assign step = (op.op == OP_DECIDE) ? decide_step : end_step;

  always_comb begin
    chan_state_t st;
    ticket_t     issue;
    int unsigned events_used;
    int unsigned parks_used;
    int unsigned relabels_used;
    int unsigned stats_used;
    chan_t       c;
    seq_t        s;
    logic        hole;
    logic        above;  // sequences were seen past the run being admitted
    logic        do_declare;
    logic        declare_cap;
    logic        do_fill;
    logic        opened_now;
    logic        third_break;
    logic        drop_chain;
    seq_t        hole_lo;
    seq_t        hole_hi;
    hole_evt_t   evt;
    logic        expected;
    logic        delivered;
    logic        old;
    logic        token;
    logic        undo;
    ticket_t     abort_ticket;
    ticket_t     since;
    park_t       pk;

    st            = state;
    issue         = state.issue;
    state_next    = state;
    decision      = '0;
    event_valid   = '0;
    park_valid    = '0;
    relabel_valid = '0;
    link_valid    = '0;
    stat_valid    = '0;
    session_mark  = 1'b0;
    for (int i = 0; i < 2; i++) begin
      events[i] = '0;
      parks[i]  = '0;
      links[i]  = '0;
    end
    for (int i = 0; i < 3; i++) begin
      relabels[i] = '0;
    end
    for (int i = 0; i < 4; i++) begin
      stat_ids[i] = '0;
    end
    events_used = 0;
    parks_used = 0;
    relabels_used = 0;
    stats_used = 0;

    c = op.channel;
    s = op.a;
    hole = cmp.high_above_next;
    do_declare = 1'b0;
    declare_cap = 1'b0;
    do_fill = 1'b0;
    above = 1'b0;
    opened_now = 1'b0;
    third_break = 1'b0;
    drop_chain = 1'b0;
    hole_lo = state.next;
    hole_hi = state.first.valid ? state.first.lo : state.high;


    expected = 1'b0;
    delivered = 1'b0;
    old = 1'b0;
    token = 1'b0;
    undo = 1'b0;
    abort_ticket = '0;
    since = '0;

    evt = '0;
    pk = '0;
    evt.channel = c;
    evt.session = state.session;

    decision.template_id = cfg.template_id;
    decision.venue = cfg.venue;
    decision.key_kind = cfg.key_kind;
    decision.every_change = cfg.every_change;
    decision.first_seq = s;
    decision.ticket = issue;

    if (op.op == OP_DECIDE || op.op == OP_END) begin
      st            = step.st;
      issue         = step.issue;
      decision      = step.decision;
      evt           = step.evt;
      event_valid   = step.event_valid;
      park_valid    = step.park_valid;
      relabel_valid = step.relabel_valid;
      link_valid    = step.link_valid;
      stat_valid    = step.stat_valid;
      events[0]     = step.events[0];
      events[1]     = step.events[1];
      parks[0]      = step.parks[0];
      parks[1]      = step.parks[1];
      links[0]      = step.links[0];
      links[1]      = step.links[1];
      relabels[0]   = step.relabels[0];
      relabels[1]   = step.relabels[1];
      relabels[2]   = step.relabels[2];
      stat_ids[0]   = step.stat_ids[0];
      stat_ids[1]   = step.stat_ids[1];
      stat_ids[2]   = step.stat_ids[2];
      stat_ids[3]   = step.stat_ids[3];
      events_used   = int'(step.events_used);
      parks_used    = int'(step.parks_used);
      relabels_used = int'(step.relabels_used);
      stats_used    = int'(step.stats_used);
      session_mark  = step.session_mark;
      do_declare    = step.do_declare;
      declare_cap   = step.declare_cap;
      do_fill       = step.do_fill;
      above         = step.above;
      opened_now    = step.opened_now;
      third_break   = step.third_break;
      drop_chain    = step.drop_chain;
      hole_lo       = step.hole_lo;
      hole_hi       = step.hole_hi;
    end else if (op.op == OP_DECLARE) begin
      // GAP DECLARATION
      // A command armed for a hole that has since closed must not declare a newer one
      if (hole && cmp.same_hole) begin
        do_declare = 1'b1;
        above      = cmp.high_above_first;
      end else begin
        evt.kind = HOLE_NONE;
        evt.lo = state.next;
        evt.hi = state.next;
        events[events_used] = evt;
        event_valid[events_used] = 1'b1;
        events_used++;
      end
    end

    // LATE ABORT
    if (op.op == OP_ABORT || (op.op == OP_END && (op.kind == END_ABORT ||
        (op.kind == END_QUEUED && (op.aborted || op.full)) ||
        (op.kind == END_CONFIRM && op.aborted && !op.kept)))) begin
      expected     = (op.op == OP_END) || op.expected;
      delivered    = (op.op == OP_ABORT) && op.delivered;
      since        = session_ticket - op.ticket;
      old          = expected && session_pending && (since != '0) && !since[TICKET_W-1];
      abort_ticket = expected ? op.ticket : issue;
      token        = 1'b0;
      if (op.op == OP_ABORT && op.replay) begin
        // A replay packet cut short changes nothing here. hfh_gap moves its record back to k.
        evt.kind                 = HOLE_REPLAY;
        evt.lo                   = op.a;
        evt.hi                   = op.b;
        evt.delivered_any        = delivered;
        events[events_used]      = evt;
        event_valid[events_used] = 1'b1;
        events_used++;
        if (op.malformed) begin
          stat_ids[stats_used]   = chan_stat(c, STAT_CHAN_MALFORMED);
          stat_valid[stats_used] = 1'b1;
          stats_used++;
        end
      end else begin
        // A first start that delivered nothing, while nothing else of its session was seen, is
        // undone. Any other abort in an unannounced session makes it take hold first.
        undo = !old && expected && !delivered && state.started && !state.announced &&
            cmp.start_packet && cmp.eq[OPERAND_B][CMP_NEXT] && !cmp.high_above_next;
        if (!old && state.started && !state.announced && !undo) begin
          events[events_used]      = first_session_note(c, state.session, state.prev_end);
          event_valid[events_used] = 1'b1;
          events_used++;
          st.announced           = 1'b1;
          stat_ids[stats_used]   = chan_stat(c, STAT_CHAN_SESSIONS);
          stat_valid[stats_used] = 1'b1;
          stats_used++;
        end
        evt.kind          = HOLE_ABORT;
        evt.lo            = op.a;
        evt.hi            = op.b;
        evt.delivered_any = delivered;
        if (undo) begin
          st.started   = 1'b0;
          st.confirmed = 1'b0;
          st.next      = '0;
          st.high      = '0;
        end else if (old) begin
          // Judged in the old session. Old-session packets admitted after this one come
          // ahead of the session token, so the range needs its own token in front of them.
          evt.session      = state.prev_session;
          evt.declared_now = 1'b1;
          if (since != ticket_t'(1)) begin
            token = 1'b1;
            stat_ids[stats_used] = chan_stat(c, STAT_CHAN_GAPS);
            stat_valid[stats_used] = 1'b1;
            stats_used++;
          end
        end else if (cmp.eq[OPERAND_B][CMP_NEXT] || cmp.a_eq_b) begin
          // Nothing after the packet was admitted: its rest is a hole again
          if (!cmp.eq[OPERAND_A][CMP_NEXT] && cmp.eq[OPERAND_B][CMP_NEXT]) begin
            st.next     = op.a;
            st.opened   = now;
            evt.hole_id = now;
          end
          token = delivered;
        end else begin
          evt.declared_now = 1'b1;
          token = 1'b1;
          stat_ids[stats_used] = chan_stat(c, STAT_CHAN_GAPS);
          stat_valid[stats_used] = 1'b1;
          stats_used++;
        end
        evt.token_sent = token;
        if (!undo) begin
          events[events_used]      = evt;
          event_valid[events_used] = 1'b1;
          events_used++;
        end

        pk                     = '0;
        pk.kind                = token ? PARK_TOKEN : PARK_NULL;
        pk.channel             = c;
        pk.ticket              = abort_ticket;
        pk.token_kind          = delivered ? TOKEN_ABORT : TOKEN_GAP;
        pk.seq                 = op.a;
        parks[parks_used]      = pk;
        park_valid[parks_used] = token || expected;
        parks_used++;
        if (!expected && token) begin
          issue = issue + 1'b1;
        end
        if (delivered) begin
          stat_ids[stats_used]   = chan_stat(c, STAT_CHAN_ABORTS);
          stat_valid[stats_used] = 1'b1;
          stats_used++;
        end
        if (op.malformed) begin
          stat_ids[stats_used]   = chan_stat(c, STAT_CHAN_MALFORMED);
          stat_valid[stats_used] = 1'b1;
          stats_used++;
        end
      end
    end

    // FILL OR DECLARATION OF THE HOLE
    // A filling packet has taken its ticket already, so the buffered run follows it. A
    // declaration puts the gap token first. Relabels are applied in list order in the buffer.
    if (do_fill || do_declare) begin
      if (do_declare) begin
        hole_lo = state.next;
        if (!declare_cap) begin
          hole_hi = state.first.valid ? state.first.lo : state.high;
        end
        pk                     = '0;
        pk.kind                = PARK_TOKEN;
        pk.channel             = c;
        pk.ticket              = issue;
        pk.token_kind          = TOKEN_GAP;
        pk.seq                 = hole_lo;
        parks[parks_used]      = pk;
        park_valid[parks_used] = 1'b1;
        parks_used++;
        issue                    = issue + 1'b1;
        evt.kind                 = HOLE_DECLARED;
        evt.lo                   = hole_lo;
        evt.hi                   = hole_hi;
        evt.at_cap               = declare_cap;
        evt.token_sent           = 1'b1;
        events[events_used]      = evt;
        event_valid[events_used] = 1'b1;
        events_used++;
        stat_ids[stats_used]   = chan_stat(c, STAT_CHAN_GAPS);
        stat_valid[stats_used] = 1'b1;
        stats_used++;
        if (declare_cap) begin
          stat_ids[stats_used]   = chan_stat(c, STAT_CHAN_CAP);
          stat_valid[stats_used] = 1'b1;
          stats_used++;
        end
      end else begin
        evt.kind = HOLE_FILLED;
        evt.lo = state.next;
        evt.hi = state.first.lo;
        events[events_used] = evt;
        event_valid[events_used] = 1'b1;
        events_used++;
      end

      opened_now = 1'b0;
      if (st.first.valid) begin
        // The first run is released next, as one item, unless it rides behind its filler
        if (!(do_fill && op.op == OP_END)) begin
          pk                     = '0;
          pk.kind                = PARK_LIST;
          pk.channel             = c;
          pk.ticket              = issue;
          pk.page                = st.first.head;
          pk.packets             = st.first.packets;
          pk.pages               = st.first.pages;
          pk.seq                 = st.first.lo;
          parks[parks_used]      = pk;
          park_valid[parks_used] = 1'b1;
          parks_used++;
          issue = issue + 1'b1;
        end
        relabels[relabels_used] = '{from : ahead_owner(c, 1'b0), to: QUEUED};
        relabel_valid[relabels_used] = 1'b1;
        relabels_used++;
        st.next = st.first.hi;
        hole_lo = st.first.hi;
        if (st.second.valid) begin
          relabels[relabels_used] = '{from : ahead_owner(c, 1'b1), to: ahead_owner(c, 1'b0)};
          relabel_valid[relabels_used] = 1'b1;
          relabels_used++;
          hole_hi    = st.second.lo;
          opened_now = 1'b1;
          st.first   = st.second;
          st.second  = '0;
        end else begin
          hole_hi    = st.high;
          opened_now = above;
          st.first   = '0;
        end
      end else begin
        // Nothing buffered: next moves to the highest end seen before this operation
        st.next = state.high;
        hole_lo = state.high;
        hole_hi = st.high;
        if (op.op == OP_DECIDE) begin
          opened_now = !(cmp.lt[OPERAND_B][CMP_HIGH] || cmp.eq[OPERAND_B][CMP_HIGH]);
        end else if (op.op == OP_END) begin
          opened_now = !(cmp.lt[OPERAND_C][CMP_HIGH] || cmp.eq[OPERAND_C][CMP_HIGH]);
        end
      end
      if (third_break) begin
        st.second = '{
            valid: 1'b1,
            lo: op.a,
            hi: op.b,
            head: op.chain.first,
            tail: op.chain.last,
            packets: 7'd1,
            pages: op.chain.pages
        };
        relabels[relabels_used] = '{from : writer_owner(op.chain.tag), to: ahead_owner(c, 1'b1)};
        relabel_valid[relabels_used] = 1'b1;
        relabels_used++;
      end
    end

    if (drop_chain) begin
      relabels[relabels_used] = '{from : writer_owner(op.chain.tag), to: FREE};
      relabel_valid[relabels_used] = 1'b1;
      relabels_used++;
    end

    // NEW HOLE
    if (opened_now) begin
      evt.kind                 = HOLE_OPEN;
      evt.lo                   = (do_fill || do_declare) ? hole_lo : st.next;
      evt.hi                   = hole_hi;
      evt.at_cap               = 1'b0;
      evt.token_sent           = 1'b0;
      evt.hole_id              = now;
      events[events_used]      = evt;
      event_valid[events_used] = 1'b1;
      events_used++;
      st.opened = now;
    end

    st.issue   = issue;
    state_next = st;
  end

endmodule
