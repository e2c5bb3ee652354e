// Sequencing rules of a header decision.
module hfh_arb_rules_decide (
    // Each rule module reads only the fields of its own kind of operation
    /* verilator lint_off UNUSEDSIGNAL */
    input hfh_arb_pkg::op_t op,
    input hfh_arb_pkg::chan_state_t state,
    input hfh_arb_pkg::compare_t cmp,
    input hfh_pkg::chan_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic behind,  // buffered data of the channel is still ahead in the stream

    output hfh_arb_pkg::rule_step_t step
);

  import hfh_pkg::*;
  import hfh_arb_pkg::*;

  always_comb begin
    decision_t                   decision;
    logic        [          1:0] event_valid;
    hole_evt_t                   events                                                    [2];
    logic        [          1:0] park_valid;
    park_t                       parks                                                     [2];
    logic        [          2:0] relabel_valid;
    relabel_t                    relabels                                                  [3];
    logic        [          1:0] link_valid;
    link_t                       links                                                     [2];
    logic        [          3:0] stat_valid;
    logic        [STAT_ID_W-1:0] stat_ids                                                  [4];
    logic                        session_mark;
    chan_state_t                 st;
    ticket_t                     issue;
    int unsigned                 events_used;
    int unsigned                 parks_used;
    int unsigned                 relabels_used;
    // A header decision links nothing, so only a zero count is handed on
    /* verilator lint_off UNUSEDSIGNAL */
    int unsigned                 links_used;
    /* verilator lint_on UNUSEDSIGNAL */
    int unsigned                 stats_used;
    chan_t                       c;
    seq_t                        s;
    seq_t                        e;
    logic                        hole;
    logic                        line_ok;
    logic                        new_session;
    logic                        above;  // sequences were seen past the run being admitted
    logic                        do_declare;
    logic                        declare_cap;
    logic                        do_fill;
    logic                        opened_now;
    logic                        third_break;
    logic                        drop_chain;
    seq_t                        hole_lo;
    seq_t                        hole_hi;
    seq_t                        u_lo;
    seq_t                        u_hi;
    logic                        covered;
    hole_evt_t                   evt;
    park_t                       pk;

    st            = state;
    issue         = state.issue;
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
    links_used = 0;
    stats_used = 0;

    c = op.channel;
    s = op.a;
    e = op.b;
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
    u_lo = s;
    u_hi = e;
    covered = 1'b0;

    line_ok = cfg.enable && ((cfg.arb_mode == ARB_FIRST) ||
                             (cfg.arb_mode == ARB_A_ONLY && !op.line) ||
                             (cfg.arb_mode == ARB_B_ONLY && op.line));
    new_session = !state.started || (!cmp.current && !(state.prev_valid && cmp.previous));

    evt = '0;
    pk = '0;
    evt.channel = c;
    evt.session = state.session;

    decision.template_id = op.template_id;  // as the walker read it
    decision.venue = cfg.venue;
    decision.key_kind = cfg.key_kind;
    decision.every_change = cfg.every_change;
    decision.first_seq = s;
    decision.ticket = issue;


    if (op.runt) begin
      stat_ids[stats_used]   = chan_stat(c, STAT_CHAN_MALFORMED);
      stat_valid[stats_used] = 1'b1;
      stats_used++;
    end else if (!line_ok) begin
      stat_ids[stats_used]   = chan_stat(c, STAT_CHAN_DISABLED);
      stat_valid[stats_used] = 1'b1;
      stats_used++;
      stat_ids[stats_used]   = port_stat(op.port, STAT_PORT_DISABLED);
      stat_valid[stats_used] = 1'b1;
      stats_used++;
    end else if (new_session && op.count != '0 && !(state.started && state.confirmed)) begin
      // FIRST START
      // Cut-through. A channel with no session has written no side since reset, so only a
      // start that replaces an unconfirmed session needs a token.
      decision.plan       = PLAN_LIVE;
      decision.end_kind   = END_CONFIRM;
      decision.keep_first = msg_num_t'(1);
      decision.keep_count = op.count;
      if (state.started) begin
        if (!state.announced) begin
          events[events_used]      = first_session_note(c, state.session, state.prev_end);
          event_valid[events_used] = 1'b1;
          events_used++;
        end
        evt.kind                 = HOLE_SESSION;
        evt.lo                   = state.next;
        evt.hi                   = state.high;
        evt.new_session          = op.session;
        evt.new_first            = s;
        evt.prev_valid           = 1'b1;
        evt.token_sent           = 1'b1;
        events[events_used]      = evt;
        event_valid[events_used] = 1'b1;
        events_used++;

        pk                     = '0;
        pk.kind                = PARK_TOKEN;
        pk.channel             = c;
        pk.ticket              = issue;
        pk.token_kind          = TOKEN_SESSION;
        pk.seq                 = state.next;
        parks[parks_used]      = pk;
        park_valid[parks_used] = 1'b1;
        parks_used++;
        session_mark = 1'b1;
        issue = issue + 1'b1;

        relabels[relabels_used] = '{from : ahead_owner(c, 1'b0), to: FREE};
        relabel_valid[relabels_used] = state.first.valid;
        relabels_used++;
        relabels[relabels_used] = '{from : ahead_owner(c, 1'b1), to: FREE};
        relabel_valid[relabels_used] = state.second.valid;
        relabels_used++;

        stat_ids[stats_used]   = chan_stat(c, STAT_CHAN_SESSIONS);
        stat_valid[stats_used] = 1'b1;
        stats_used++;
        st.prev_valid   = 1'b1;
        st.prev_session = state.session;
        st.prev_end     = state.high;
        st.announced    = 1'b1;
      end else begin
        st.prev_end  = s;
        st.announced = 1'b0;
      end
      decision.ticket        = issue;
      st.start_ticket        = issue;
      issue                  = issue + 1'b1;
      st.started             = 1'b1;
      st.confirmed           = 1'b0;
      st.session             = op.session;
      st.next                = e;
      st.high                = e;
      st.first               = '0;
      st.second              = '0;
      stat_ids[stats_used]   = chan_stat(c, STAT_CHAN_PACKETS);
      stat_valid[stats_used] = 1'b1;
      stats_used++;
    end else if (new_session) begin
      // Provisional session change, stored whole
      decision.end_kind = END_SESSION;
      if (op.count != '0) begin
        decision.plan       = PLAN_STORE;
        decision.keep_first = msg_num_t'(1);
        decision.keep_count = op.count;
      end
    end else if (!cmp.current) begin
      // Previous session: a duplicate that may still extend what was reported
      decision.first_seq  = s;
      decision.keep_count = op.count;
      if (!cmp.lt[OPERAND_B][CMP_PREV_END] && !cmp.eq[OPERAND_B][CMP_PREV_END]) begin
        decision.end_kind = END_OLD_TAIL;
      end
      if (op.count != '0) begin
        stat_ids[stats_used]   = chan_stat(c, STAT_CHAN_DUPLICATE);
        stat_valid[stats_used] = 1'b1;
        stats_used++;
      end
    end else if (op.count == '0) begin
      // Heartbeat: provisional when it reveals a hole
      if (!cmp.lt[OPERAND_A][CMP_NEXT] && !cmp.eq[OPERAND_A][CMP_NEXT]) begin
        decision.end_kind = END_HEARTBEAT;
      end
    end else if (cmp.lt[OPERAND_B][CMP_NEXT] || cmp.eq[OPERAND_B][CMP_NEXT]) begin
      stat_ids[stats_used]   = chan_stat(c, STAT_CHAN_DUPLICATE);
      stat_valid[stats_used] = 1'b1;
      stats_used++;
    end else if (cmp.lt[OPERAND_A][CMP_NEXT] || cmp.eq[OPERAND_A][CMP_NEXT]) begin
      // The packet covers next
      if (hole && cmp.late) begin
        // Too late to fill: the hole is declared first and this copy is dropped
        do_declare = 1'b1;
        above = cmp.high_above_first || !(cmp.lt[OPERAND_B][CMP_FIRST_HI] ||
                                          cmp.eq[OPERAND_B][CMP_FIRST_HI]);
        if (!(cmp.lt[OPERAND_B][CMP_HIGH] || cmp.eq[OPERAND_B][CMP_HIGH])) begin
          st.high = e;
        end
        stat_ids[stats_used]   = chan_stat(c, STAT_CHAN_DUPLICATE);
        stat_valid[stats_used] = 1'b1;
        stats_used++;
      end else begin
        // Behind buffered data the packet is stored too, so its port is not held up
        decision.plan       = behind ? PLAN_STORE : PLAN_LIVE;
        decision.end_kind   = behind ? END_QUEUED : (state.confirmed ? END_NONE : END_CONFIRM);
        decision.first_seq  = state.next;
        decision.ticket     = issue;
        decision.keep_first = msg_num_t'(span(s, state.next)) + 1'b1;
        issue               = issue + 1'b1;
        if (state.first.valid && !cmp.lt[OPERAND_B][CMP_FIRST_LO]) begin
          decision.keep_count = count_t'(span(state.next, state.first.lo));
          decision.trimmed = cmp.lt[OPERAND_A][CMP_NEXT] || !cmp.eq[OPERAND_B][CMP_FIRST_LO];
          do_fill = 1'b1;
          above = cmp.high_above_first || !(cmp.lt[OPERAND_B][CMP_FIRST_HI] ||
                                            cmp.eq[OPERAND_B][CMP_FIRST_HI]);
        end else begin
          decision.keep_count = count_t'(span(state.next, e));
          decision.trimmed    = cmp.lt[OPERAND_A][CMP_NEXT];
          st.next = e;
          if (!cmp.lt[OPERAND_B][CMP_HIGH]) begin
            st.high = e;
            if (hole && !state.first.valid) begin
              evt.kind = HOLE_FILLED;
              evt.lo = state.next;
              evt.hi = state.high;
              events[events_used] = evt;
              event_valid[events_used] = 1'b1;
              events_used++;
            end
          end
        end
        stat_ids[stats_used]   = chan_stat(c, STAT_CHAN_PACKETS);
        stat_valid[stats_used] = 1'b1;
        stats_used++;
        if (decision.trimmed) begin
          stat_ids[stats_used]   = chan_stat(c, STAT_CHAN_TRIMMED);
          stat_valid[stats_used] = 1'b1;
          stats_used++;
        end
      end
    end else begin
      // Ahead of next: the first part not yet buffered is stored, provisionally
      if (state.first.valid && !cmp.lt[OPERAND_A][CMP_FIRST_LO] &&
          cmp.lt[OPERAND_A][CMP_FIRST_HI]) begin
        u_lo    = state.first.hi;
        covered = cmp.lt[OPERAND_B][CMP_FIRST_HI] || cmp.eq[OPERAND_B][CMP_FIRST_HI];
        if (state.second.valid && !cmp.lt[OPERAND_B][CMP_SECOND_LO]) begin
          u_hi = state.second.lo;
        end
      end else if (state.second.valid && !cmp.lt[OPERAND_A][CMP_SECOND_LO] &&
                   cmp.lt[OPERAND_A][CMP_SECOND_HI]) begin
        u_lo    = state.second.hi;
        covered = cmp.lt[OPERAND_B][CMP_SECOND_HI] || cmp.eq[OPERAND_B][CMP_SECOND_HI];
      end else if (state.first.valid && cmp.lt[OPERAND_A][CMP_FIRST_LO]) begin
        if (!cmp.lt[OPERAND_B][CMP_FIRST_LO]) begin
          u_hi = state.first.lo;
        end
      end else if (state.second.valid && cmp.lt[OPERAND_A][CMP_SECOND_LO]) begin
        if (!cmp.lt[OPERAND_B][CMP_SECOND_LO]) begin
          u_hi = state.second.lo;
        end
      end
      if (covered) begin
        stat_ids[stats_used]   = chan_stat(c, STAT_CHAN_DUPLICATE);
        stat_valid[stats_used] = 1'b1;
        stats_used++;
      end else begin
        decision.plan       = PLAN_STORE;
        decision.end_kind   = END_AHEAD;
        decision.first_seq  = u_lo;
        decision.keep_first = msg_num_t'(span(s, u_lo)) + 1'b1;
        decision.keep_count = count_t'(span(u_lo, u_hi));
        decision.trimmed    = (u_lo != s) || (u_hi != e);
      end
    end

    // HANDED ON
    step               = '0;
    step.st            = st;
    step.issue         = issue;
    step.decision      = decision;
    step.evt           = evt;
    step.event_valid   = event_valid;
    step.park_valid    = park_valid;
    step.relabel_valid = relabel_valid;
    step.link_valid    = link_valid;
    step.stat_valid    = stat_valid;
    step.events        = {events[1], events[0]};
    step.parks         = {parks[1], parks[0]};
    step.links         = {links[1], links[0]};
    step.relabels      = {relabels[2], relabels[1], relabels[0]};
    step.stat_ids      = {stat_ids[3], stat_ids[2], stat_ids[1], stat_ids[0]};
    step.events_used   = 2'(events_used);
    step.parks_used    = 2'(parks_used);
    step.relabels_used = 2'(relabels_used);
    step.stats_used    = 3'(stats_used);
    step.session_mark  = session_mark;
    step.do_declare    = do_declare;
    step.declare_cap   = declare_cap;
    step.do_fill       = do_fill;
    step.above         = above;
    step.opened_now    = opened_now;
    step.third_break   = third_break;
    step.drop_chain    = drop_chain;
    step.hole_lo       = hole_lo;
    step.hole_hi       = hole_hi;
  end

endmodule
