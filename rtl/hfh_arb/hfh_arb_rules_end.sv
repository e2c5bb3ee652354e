// Sequencing rules of a packet end: stored packets, heartbeats and session changes.
module hfh_arb_rules_end (
    // Each rule module reads only the fields of its own kind of operation
    /* verilator lint_off UNUSEDSIGNAL */
    input hfh_arb_pkg::op_t op,
    input hfh_arb_pkg::chan_state_t state,
    input hfh_arb_pkg::compare_t cmp,
    input hfh_pkg::chan_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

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
    int unsigned                 links_used;
    int unsigned                 stats_used;
    chan_t                       c;
    seq_t                        s;
    logic                        hole;
    logic                        new_session;
    logic                        above;  // sequences were seen past the run being admitted
    logic                        do_declare;
    logic                        declare_cap;
    logic                        do_fill;
    logic                        added;
    logic                        discard;
    logic                        opened_now;
    logic                        third_break;
    logic                        drop_chain;
    seq_t                        hole_lo;
    seq_t                        hole_hi;
    logic        [          6:0] cap;
    pages_t                      ahead_pages;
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
    hole = cmp.high_above_next;
    do_declare = 1'b0;
    declare_cap = 1'b0;
    do_fill = 1'b0;
    above = 1'b0;
    added = 1'b0;
    discard = 1'b0;
    opened_now = 1'b0;
    third_break = 1'b0;
    drop_chain = 1'b0;
    hole_lo = state.next;
    hole_hi = state.first.valid ? state.first.lo : state.high;
    cap = (cfg.ahead_cap > 16'(AHEAD_SHARE)) ? 7'(AHEAD_SHARE) : 7'(cfg.ahead_cap);
    ahead_pages = '0;

    new_session = !state.started || (!cmp.current && !(state.prev_valid && cmp.previous));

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


    if (op.kind == END_CONFIRM) begin
      // An aborted one is left to the split report, or to the late abort below if nothing was kept
      if (!op.aborted && state.started && cmp.current) begin
        st.confirmed = 1'b1;
        if (!state.announced) begin
          events[events_used]      = first_session_note(c, state.session, state.prev_end);
          event_valid[events_used] = 1'b1;
          events_used++;
          st.announced           = 1'b1;
          stat_ids[stats_used]   = chan_stat(c, STAT_CHAN_SESSIONS);
          stat_valid[stats_used] = 1'b1;
          stats_used++;
        end
      end
    end else if (op.kind == END_ABORT) begin
      // Handled below with the split reports
    end else if (op.kind == END_QUEUED) begin
      if (op.aborted || op.full) begin
        // Nothing of it was delivered: a late abort below
        discard = 1'b1;
        if (op.full) begin
          stat_ids[stats_used]   = chan_stat(c, STAT_CHAN_BUFFER_FULL);
          stat_valid[stats_used] = 1'b1;
          stats_used++;
        end
      end else begin
        pk                     = '0;
        pk.kind                = PARK_LIST;
        pk.channel             = c;
        pk.ticket              = op.ticket;
        pk.page                = op.chain.first;
        pk.packets             = 7'd1;
        pk.pages               = op.chain.pages;
        pk.seq                 = op.a;
        parks[parks_used]      = pk;
        park_valid[parks_used] = 1'b1;
        parks_used++;
        relabels[relabels_used] = '{from : writer_owner(op.chain.tag), to: QUEUED};
        relabel_valid[relabels_used] = 1'b1;
        relabels_used++;
      end
    end else if (op.kind == END_HEARTBEAT && state.started && cmp.current) begin
      if (!op.aborted && !(cmp.lt[OPERAND_A][CMP_HIGH] || cmp.eq[OPERAND_A][CMP_HIGH])) begin
        st.high = s;
        if (!hole) begin
          opened_now = 1'b1;
          hole_hi    = s;
        end
      end
    end else if (op.kind == END_OLD_TAIL ||
                 (op.kind != END_SESSION && state.started && !cmp.current) ||
                 (op.kind == END_SESSION && state.started && !cmp.current &&
                  state.prev_valid && cmp.previous)) begin
      // A packet of the previous session reports what lies past the reported end
      discard = (op.kind != END_OLD_TAIL);
      if (!op.aborted && state.prev_valid && cmp.previous &&
          !(cmp.lt[OPERAND_C][CMP_PREV_END] || cmp.eq[OPERAND_C][CMP_PREV_END])) begin
        evt.kind                 = HOLE_SESSION;
        evt.lo                   = state.prev_end;
        evt.hi                   = op.c;
        evt.session              = state.prev_session;
        evt.new_session          = state.session;
        events[events_used]      = evt;
        event_valid[events_used] = 1'b1;
        events_used++;
        st.prev_end = op.c;
      end
    end else if (op.aborted) begin
      discard = 1'b1;
    end else if ((op.kind == END_SESSION || !state.started) && new_session) begin
      // SESSION CHANGE
      // A stored packet or heartbeat that finds no session, because a first start was undone
      // after its decision, starts one as a provisional session change would.
      // The old session is reported first if its start has not taken hold yet. Only a heartbeat
      // can find it so, and a heartbeat opens no hole here, so two events still suffice.
      if (state.started && !state.announced) begin
        events[events_used]      = first_session_note(c, state.session, state.prev_end);
        event_valid[events_used] = 1'b1;
        events_used++;
      end
      evt.kind                 = HOLE_SESSION;
      evt.lo                   = state.started ? state.next : s;
      evt.hi                   = state.started ? state.high : s;
      evt.session              = state.started ? state.session : '0;
      evt.new_session          = op.session;
      evt.new_first            = s;
      evt.prev_valid           = state.started;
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

      st.prev_valid   = state.started;
      st.prev_session = state.session;
      st.prev_end     = state.high;
      st.session      = op.session;
      st.started      = 1'b1;
      st.confirmed    = 1'b1;
      st.announced    = 1'b1;
      st.first        = '0;
      st.second       = '0;
      st.next         = s;
      st.high         = op.full ? op.c : s;
      if (op.full) begin
        opened_now = (op.c != s);
        hole_lo    = s;
        hole_hi    = op.c;
        discard    = 1'b1;
      end else if (op.chain.pages != '0) begin
        pk                     = '0;
        pk.kind                = PARK_LIST;
        pk.channel             = c;
        pk.ticket              = issue;
        pk.page                = op.chain.first;
        pk.packets             = 7'd1;
        pk.pages               = op.chain.pages;
        pk.seq                 = op.a;
        parks[parks_used]      = pk;
        park_valid[parks_used] = 1'b1;
        parks_used++;
        issue = issue + 1'b1;
        relabels[relabels_used] = '{from : writer_owner(op.chain.tag), to: QUEUED};
        relabel_valid[relabels_used] = 1'b1;
        relabels_used++;
        st.next = op.b;
        st.high = op.c;
        opened_now = cmp.c_above_b;
        hole_lo = op.b;
        hole_hi = op.c;
        stat_ids[stats_used] = chan_stat(c, STAT_CHAN_PACKETS);
        stat_valid[stats_used] = 1'b1;
        stats_used++;
      end
      stat_ids[stats_used]   = chan_stat(c, STAT_CHAN_SESSIONS);
      stat_valid[stats_used] = 1'b1;
      stats_used++;
    end else if (op.full) begin
      // No pages: the range will come back as a hole
      discard = 1'b1;
      if (!(cmp.lt[OPERAND_C][CMP_HIGH] || cmp.eq[OPERAND_C][CMP_HIGH])) begin
        st.high = op.c;
        if (!hole && !(cmp.lt[OPERAND_C][CMP_NEXT] || cmp.eq[OPERAND_C][CMP_NEXT])) begin
          opened_now = 1'b1;
          hole_hi    = op.c;
        end
      end
      stat_ids[stats_used]   = chan_stat(c, STAT_CHAN_BUFFER_FULL);
      stat_valid[stats_used] = 1'b1;
      stats_used++;
    end else begin
      // STORED PACKET TAKES EFFECT
      if (!(cmp.lt[OPERAND_C][CMP_HIGH] || cmp.eq[OPERAND_C][CMP_HIGH])) begin
        st.high = op.c;
      end
      if (cmp.lt[OPERAND_B][CMP_NEXT] || cmp.eq[OPERAND_B][CMP_NEXT] ||
          cmp.lt[OPERAND_A][CMP_NEXT]) begin
        // A packet that next has moved into cannot be released from its middle, so its
        // new part becomes a hole for the other line to fill
        discard = 1'b1;
        if (!hole && !(cmp.lt[OPERAND_C][CMP_NEXT] || cmp.eq[OPERAND_C][CMP_NEXT])) begin
          opened_now = 1'b1;
          hole_hi    = op.c;
        end
      end else if (cmp.eq[OPERAND_A][CMP_NEXT]) begin
        if (hole && cmp.late) begin
          do_declare = 1'b1;
          discard = 1'b1;
          above = cmp.high_above_first || !(cmp.lt[OPERAND_C][CMP_FIRST_HI] ||
                                            cmp.eq[OPERAND_C][CMP_FIRST_HI]);
        end else if (state.first.valid && !cmp.lt[OPERAND_B][CMP_FIRST_LO] &&
                     !cmp.eq[OPERAND_B][CMP_FIRST_LO]) begin
          discard = 1'b1;
        end else begin
          // In sequence now: released in turn, ahead of a run it reaches
          pk                           = '0;
          pk.kind                      = PARK_LIST;
          pk.channel                   = c;
          pk.ticket                    = issue;
          pk.page                      = op.chain.first;
          pk.packets                   = 7'd1;
          pk.pages                     = op.chain.pages;
          pk.seq                       = op.a;
          relabels[relabels_used]      = '{from : writer_owner(op.chain.tag), to: QUEUED};
          relabel_valid[relabels_used] = 1'b1;
          relabels_used++;
          st.next = op.b;
          if (state.first.valid && cmp.eq[OPERAND_B][CMP_FIRST_LO]) begin
            links[links_used] = '{page: op.chain.last, target: state.first.head};
            link_valid[links_used] = 1'b1;
            links_used++;
            pk.packets = state.first.packets + 1'b1;
            pk.pages = op.chain.pages + state.first.pages;
            do_fill = 1'b1;
            above = cmp.high_above_first || !(cmp.lt[OPERAND_C][CMP_FIRST_HI] ||
                                              cmp.eq[OPERAND_C][CMP_FIRST_HI]);
          end else if (!state.first.valid && hole &&
                       !cmp.lt[OPERAND_B][CMP_HIGH] && !cmp.c_above_b) begin
            evt.kind = HOLE_FILLED;
            evt.lo = state.next;
            evt.hi = state.high;
            events[events_used] = evt;
            event_valid[events_used] = 1'b1;
            events_used++;
          end else if (!state.first.valid && !hole && cmp.c_above_b) begin
            opened_now = 1'b1;
            hole_lo    = op.b;
            hole_hi    = op.c;
          end
          parks[parks_used] = pk;
          park_valid[parks_used] = 1'b1;
          parks_used++;
          issue = issue + 1'b1;
          added = 1'b1;
        end
      end else begin
        // Still ahead: becomes or joins a buffered run
        added = 1'b1;
        if (!state.first.valid) begin
          st.first = '{
              valid: 1'b1,
              lo: op.a,
              hi: op.b,
              head: op.chain.first,
              tail: op.chain.last,
              packets: 7'd1,
              pages: op.chain.pages
          };
          relabels[relabels_used] = '{from : writer_owner(op.chain.tag), to: ahead_owner(c, 1'b0)};
          relabel_valid[relabels_used] = 1'b1;
          relabels_used++;
          above = cmp.lt[OPERAND_B][CMP_HIGH] || cmp.c_above_b;
          if (!hole) begin
            opened_now = 1'b1;
            hole_hi    = op.a;
          end
        end else if (cmp.eq[OPERAND_B][CMP_FIRST_LO]) begin
          links[links_used] = '{page: op.chain.last, target: state.first.head};
          link_valid[links_used] = 1'b1;
          links_used++;
          st.first.lo = op.a;
          st.first.head = op.chain.first;
          st.first.packets = state.first.packets + 1'b1;
          st.first.pages = state.first.pages + op.chain.pages;
          above = cmp.high_above_first || !(cmp.lt[OPERAND_C][CMP_FIRST_HI] ||
                                            cmp.eq[OPERAND_C][CMP_FIRST_HI]);
          relabels[relabels_used] = '{from : writer_owner(op.chain.tag), to: ahead_owner(c, 1'b0)};
          relabel_valid[relabels_used] = 1'b1;
          relabels_used++;
        end else if (cmp.eq[OPERAND_A][CMP_FIRST_HI] &&
                     !(state.second.valid && !cmp.lt[OPERAND_B][CMP_SECOND_LO] &&
                       !cmp.eq[OPERAND_B][CMP_SECOND_LO])) begin
          links[links_used] = '{page: state.first.tail, target: op.chain.first};
          link_valid[links_used] = 1'b1;
          links_used++;
          st.first.hi = op.b;
          st.first.tail = op.chain.last;
          st.first.packets = state.first.packets + 1'b1;
          st.first.pages = state.first.pages + op.chain.pages;
          above = cmp.lt[OPERAND_B][CMP_HIGH] || cmp.c_above_b;
          relabels[relabels_used] = '{from : writer_owner(op.chain.tag), to: ahead_owner(c, 1'b0)};
          relabel_valid[relabels_used] = 1'b1;
          relabels_used++;
          if (state.second.valid && cmp.eq[OPERAND_B][CMP_SECOND_LO]) begin
            // The packet closes the break: the two runs become one
            links[links_used] = '{page: op.chain.last, target: state.second.head};
            link_valid[links_used] = 1'b1;
            links_used++;
            st.first.hi = state.second.hi;
            st.first.tail = state.second.tail;
            st.first.packets = state.first.packets + state.second.packets + 1'b1;
            st.first.pages = state.first.pages + state.second.pages + op.chain.pages;
            st.second = '0;
            above = cmp.high_above_second || !(cmp.lt[OPERAND_C][CMP_SECOND_HI] ||
                                               cmp.eq[OPERAND_C][CMP_SECOND_HI]);
            relabels[relabels_used] = '{from : ahead_owner(c, 1'b1), to: ahead_owner(c, 1'b0)};
            relabel_valid[relabels_used] = 1'b1;
            relabels_used++;
          end
        end else if (!state.second.valid && !cmp.lt[OPERAND_A][CMP_FIRST_HI]) begin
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
        end else if (state.second.valid && cmp.eq[OPERAND_B][CMP_SECOND_LO] &&
                     !cmp.lt[OPERAND_A][CMP_FIRST_HI]) begin
          links[links_used] = '{page: op.chain.last, target: state.second.head};
          link_valid[links_used] = 1'b1;
          links_used++;
          st.second.lo = op.a;
          st.second.head = op.chain.first;
          st.second.packets = state.second.packets + 1'b1;
          st.second.pages = state.second.pages + op.chain.pages;
          relabels[relabels_used] = '{from : writer_owner(op.chain.tag), to: ahead_owner(c, 1'b1)};
          relabel_valid[relabels_used] = 1'b1;
          relabels_used++;
        end else if (state.second.valid && cmp.eq[OPERAND_A][CMP_SECOND_HI]) begin
          links[links_used] = '{page: state.second.tail, target: op.chain.first};
          link_valid[links_used] = 1'b1;
          links_used++;
          st.second.hi = op.b;
          st.second.tail = op.chain.last;
          st.second.packets = state.second.packets + 1'b1;
          st.second.pages = state.second.pages + op.chain.pages;
          relabels[relabels_used] = '{from : writer_owner(op.chain.tag), to: ahead_owner(c, 1'b1)};
          relabel_valid[relabels_used] = 1'b1;
          relabels_used++;
        end else if (state.second.valid && !cmp.lt[OPERAND_A][CMP_SECOND_HI]) begin
          // A third break: the current hole is declared now and the runs move down
          do_declare  = 1'b1;
          third_break = 1'b1;
        end else begin
          added   = 1'b0;
          discard = 1'b1;
        end
      end

      if (added) begin
        stat_ids[stats_used]   = chan_stat(c, STAT_CHAN_PACKETS);
        stat_valid[stats_used] = 1'b1;
        stats_used++;
        if (op.trimmed) begin
          stat_ids[stats_used]   = chan_stat(c, STAT_CHAN_TRIMMED);
          stat_valid[stats_used] = 1'b1;
          stats_used++;
        end
      end
      if (discard && !cmp.a_eq_b) begin
        stat_ids[stats_used]   = chan_stat(c, STAT_CHAN_DUPLICATE);
        stat_valid[stats_used] = 1'b1;
        stats_used++;
      end

      // Ahead cap, checked after each store
      ahead_pages = st.first.pages + st.second.pages;
      if (added && !do_declare && !do_fill && st.first.valid && (7'(ahead_pages) >= cap) &&
          !cmp.eq[OPERAND_A][CMP_NEXT]) begin
        // A hole opened by this store is declared at once, with no open event of its own
        do_declare  = 1'b1;
        declare_cap = 1'b1;
        hole_hi     = st.first.lo;
      end
    end
    drop_chain         = discard && (op.chain.pages != '0);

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
