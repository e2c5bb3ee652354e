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

  localparam owner_t QUEUED = '{kind: OWN_QUEUED, id: '0};
  localparam owner_t FREE = '{kind: OWN_FREE, id: '0};

  function automatic owner_t ahead_owner(input chan_t channel, input logic second);
    return '{kind: OWN_AHEAD, id: {second, channel}};
  endfunction

  function automatic owner_t writer_owner(input logic [3:0] tag);
    return '{kind: OWN_WRITER, id: 7'(tag)};
  endfunction

  function automatic logic [STAT_ID_W-1:0] chan_stat(input chan_t channel,
                                                     input int unsigned index);
    return STAT_ID_W'(CHAN_STAT_BASE + 16 * int'(channel) + index);
  endfunction

  function automatic logic [STAT_ID_W-1:0] port_stat(input logic [1:0] port,
                                                     input int unsigned index);
    return STAT_ID_W'(PORT_STAT_BASE + 16 * int'(port) + index);
  endfunction

  // Distance within one packet, which never exceeds a 16-bit count
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [16:0] span(input seq_t from, input seq_t to);
    return 17'(to[16:0] - from[16:0]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    chan_state_t       st;
    ticket_t           issue;
    int unsigned       events_used;
    int unsigned       parks_used;
    int unsigned       relabels_used;
    int unsigned       links_used;
    int unsigned       stats_used;
    chan_t             c;
    seq_t              s;
    seq_t              e;
    logic              hole;
    logic              line_ok;
    logic              new_session;
    logic              above;  // sequences were seen past the run being admitted
    logic              do_declare;
    logic              declare_cap;
    logic              do_fill;
    logic              added;
    logic              discard;
    logic              opened_now;
    logic              third_break;
    logic              drop_chain;
    seq_t              hole_lo;
    seq_t              hole_hi;
    seq_t              u_lo;
    seq_t              u_hi;
    logic              covered;
    logic        [6:0] cap;
    pages_t            ahead_pages;
    hole_evt_t         evt;
    park_t             pk;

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
    added = 1'b0;
    discard = 1'b0;
    opened_now = 1'b0;
    third_break = 1'b0;
    drop_chain = 1'b0;
    hole_lo = state.next;
    hole_hi = state.first.valid ? state.first.lo : state.high;
    cap = (cfg.ahead_cap > 16'(AHEAD_SHARE)) ? 7'(AHEAD_SHARE) : 7'(cfg.ahead_cap);
    ahead_pages = '0;
    u_lo = s;
    u_hi = e;
    covered = 1'b0;

    line_ok = cfg.enable && ((cfg.arb_mode == ARB_FIRST) ||
                             (cfg.arb_mode == ARB_A_ONLY && !op.line) ||
                             (cfg.arb_mode == ARB_B_ONLY && op.line));
    new_session = !state.started || (!cmp.current && !(state.prev_valid && cmp.previous));

    evt = '0;
    evt.channel = c;
    evt.session = state.session;

    decision.template_id = cfg.template_id;
    decision.first_seq = s;
    decision.ticket = issue;

    unique case (op.op)

      // HEADER DECISION
      OP_DECIDE: begin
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
            decision.end_kind   = behind ? END_QUEUED : END_NONE;
            decision.first_seq  = state.next;
            decision.ticket     = issue;
            decision.keep_first = msg_num_t'(span(s, state.next)) + 1'b1;
            issue               = issue + 1'b1;
            if (state.first.valid && !cmp.lt[OPERAND_B][CMP_FIRST_LO]) begin
              decision.keep_count = count_t'(span(state.next, state.first.lo));
              decision.trimmed = 1'b1;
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
      end

      // PACKET END
      OP_END: begin
        if (op.kind == END_ABORT) begin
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
        end else if (op.kind == END_HEARTBEAT) begin
          if (!op.aborted && state.started && cmp.current &&
              !(cmp.lt[OPERAND_A][CMP_HIGH] || cmp.eq[OPERAND_A][CMP_HIGH])) begin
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
        end else if (op.kind == END_SESSION && new_session) begin
          // SESSION CHANGE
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
              relabels[relabels_used] = '{
                  from : writer_owner(op.chain.tag),
                  to: ahead_owner(c, 1'b0)
              };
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
              relabels[relabels_used] = '{
                  from : writer_owner(op.chain.tag),
                  to: ahead_owner(c, 1'b0)
              };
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
              relabels[relabels_used] = '{
                  from : writer_owner(op.chain.tag),
                  to: ahead_owner(c, 1'b0)
              };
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
              relabels[relabels_used] = '{
                  from : writer_owner(op.chain.tag),
                  to: ahead_owner(c, 1'b1)
              };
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
              relabels[relabels_used] = '{
                  from : writer_owner(op.chain.tag),
                  to: ahead_owner(c, 1'b1)
              };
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
              relabels[relabels_used] = '{
                  from : writer_owner(op.chain.tag),
                  to: ahead_owner(c, 1'b1)
              };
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
          if (discard) begin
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
        drop_chain = discard && (op.chain.pages != '0);
      end

      // GAP DECLARATION
      OP_DECLARE: begin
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

      default: begin
      end
    endcase

    // LATE ABORT
    if (op.op == OP_ABORT || (op.op == OP_END && (op.kind == END_ABORT ||
        (op.kind == END_QUEUED && (op.aborted || op.full))))) begin
      logic    expected;
      logic    delivered;
      logic    old;
      logic    token;
      ticket_t abort_ticket;
      ticket_t since;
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
        evt.kind          = HOLE_ABORT;
        evt.lo            = op.a;
        evt.hi            = op.b;
        evt.delivered_any = delivered;
        if (old) begin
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
        events[events_used] = evt;
        event_valid[events_used] = 1'b1;
        events_used++;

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
