// Sequencing rules of one engine operation, written into fixed result slots.
module hfh_arb_rules #(
    parameter type hole_evt_t = hfh_pkg::hole_evt_t
) (
    // The rules read a few fields of each input struct
    /* verilator lint_off UNUSEDSIGNAL */
    input hfh_arb_pkg::engine_op_t op,
    /* verilator lint_on UNUSEDSIGNAL */
    input hfh_arb_pkg::chan_state_t state,
    input hfh_arb_pkg::engine_flags_t flags,
    // The rules read a few fields of each input struct
    /* verilator lint_off UNUSEDSIGNAL */
    input hfh_arb_pkg::cfg_word_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic line_ok,
    input logic pending,  // tokens or deferred items still ahead in the merge
    input logic page_any,  // a first page is free for any store
    input logic page_ahead,  // and for an ahead store
    input hfh_pkg::hole_id_t now,

    output hfh_arb_pkg::chan_state_t state_next,

    output logic                   decide,
    output hfh_arb_pkg::decide_e   action,
    output hfh_arb_pkg::end_kind_e end_kind,
    output logic                   behind,
    output hfh_arb_pkg::ticket_t   decision_ticket,
    output hfh_pkg::seq_t          kept_first,
    output hfh_pkg::count_t        kept_skip,
    output hfh_pkg::count_t        kept_count,
    output logic                   page_take,

    output logic      [1:0] event_valid,
    output hole_evt_t       events     [2],

    output logic                 token_push,
    output hfh_pkg::token_e      token_kind,
    output hfh_pkg::seq_t        token_first,
    output hfh_arb_pkg::ticket_t token_ticket,

    output logic [1:0] defer_push,
    output hfh_arb_pkg::defer_kind_e defer_kind[2],
    output hfh_arb_pkg::ticket_t defer_ticket[2],
    output logic [1:0] defer_taken,  // first page is the page taken
    output hfh_arb_pkg::page_t defer_page[2],
    output logic [hfh_arb_pkg::PAGE_W:0] defer_packets[2],

    output logic               keep_write,
    output logic               keep_taken,  // keep_page is the page taken
    output hfh_arb_pkg::page_t keep_page,

    output logic               link_valid,
    output hfh_arb_pkg::link_t link,

    output logic                 splice_valid,
    output hfh_arb_pkg::splice_t splice,

    output logic [3:0] stat_valid,
    output logic [3:0] stat_index[4],
    output logic       stat_port       // slot 1 names the port counter
);

  import hfh_pkg::*;
  import hfh_arb_pkg::*;

  // CLASSES OF THE OPERATION
  logic heartbeat;
  logic s_le_next;
  logic e_le_next;
  logic reached;  // the packet reaches the buffered run
  logic copy;  // the packet lies inside the buffered run
  logic appends;  // the packet starts inside or at the end of the run and goes past it
  logic would_store;  // an ahead packet that the rules keep

  assign heartbeat = (op.count == '0);
  assign s_le_next = flags.s_lt_next || flags.s_eq_next;
  assign e_le_next = flags.e_lt_next || flags.e_eq_next;
  assign reached = state.run_valid && !flags.e_lt_run_lo;
  assign copy = state.run_valid && !flags.s_lt_run_lo && !flags.e_gt_run_hi;
  assign appends = state.run_valid && !flags.s_lt_run_lo && !flags.s_gt_run_hi && flags.e_gt_run_hi;
  assign would_store = !flags.hole || !state.run_valid || appends;

  always_comb begin
    chan_state_t st;
    ticket_t     ticket;
    hole_evt_t   first_event;
    hole_evt_t   second_event;
    logic        declare;  // declare [next, run_lo or high) and release the run after its token
    logic        declare_cap;
    logic        release_run;  // the run follows the packet decided now
    logic        open_above;  // after a fill or declaration, [next, high) opens again
    logic        replace;  // a first start that replaces the current start
    logic        replace_same;  // of the same session
    logic        change;  // provisional session change taking effect
    logic        start_end;  // a provisional packet starting a channel with no session
    logic        release_packet;  // the stored packet is released as a run of one
    logic        splice_packet;
    logic        splice_run;
    logic        raise_high;
    logic        open_missing;  // open [next, high) if no hole was open
    logic        defer_second;  // the next deferred item goes in slot 1

    st              = state;
    ticket          = state.ticket;
    decide          = (op.kind == OP_HEAD);
    action          = DECIDE_DROP;
    end_kind        = END_NONE;
    behind          = 1'b0;
    decision_ticket = state.ticket;
    kept_first      = op.first;
    kept_skip       = '0;
    kept_count      = op.count;
    page_take       = 1'b0;
    event_valid     = '0;
    token_push      = 1'b0;
    token_kind      = TOKEN_GAP;
    token_first     = state.next;
    token_ticket    = state.ticket;
    defer_push      = '0;
    defer_taken     = '0;
    for (int i = 0; i < 2; i++) begin
      defer_kind[i]    = DEFER_RELEASE;
      defer_ticket[i]  = state.ticket;
      defer_page[i]    = state.run_first;
      defer_packets[i] = state.run_packets;
    end
    keep_write = 1'b0;
    keep_taken = 1'b0;
    keep_page = op.first_page;
    link_valid = 1'b0;
    link = '{from_page: state.run_last, to_page: op.first_page};
    splice_valid = 1'b0;
    splice = '{first_page: op.first_page, last_page: op.last_page, pages: op.pages};
    stat_valid = '0;
    stat_index = '{
        4'(STAT_CHAN_PACKETS),
        4'(STAT_CHAN_TRIMMED),
        4'(STAT_CHAN_GAPS),
        4'(STAT_CHAN_CAP)
    };
    stat_port = 1'b0;

    declare = 1'b0;
    declare_cap = 1'b0;
    release_run = 1'b0;
    open_above = 1'b0;
    replace = 1'b0;
    replace_same = 1'b0;
    change = 1'b0;
    start_end = 1'b0;
    release_packet = 1'b0;
    splice_packet = 1'b0;
    splice_run = 1'b0;
    raise_high = 1'b0;
    open_missing = 1'b0;
    defer_second = 1'b0;

    first_event = '0;
    first_event.channel = op.channel;
    first_event.session = state.session;
    first_event.lo = state.next;
    first_event.hi = state.next;
    second_event = first_event;

    unique case (op.kind)
      // HEADER
      OP_HEAD: begin
        if (op.short_packet) begin
          stat_valid[0] = 1'b1;
          stat_index[0] = 4'(STAT_CHAN_MALFORMED);
        end else if (!line_ok) begin
          stat_valid[1:0] = 2'b11;
          stat_index[0]   = 4'(STAT_CHAN_DISABLED);
          stat_index[1]   = 4'(STAT_PORT_DISABLED);
          stat_port       = 1'b1;
        end else if (!state.started) begin
          if (!heartbeat) begin
            // First start, cut-through and without a token
            action          = DECIDE_FORWARD;
            end_kind        = END_CONFIRM;
            decision_ticket = ticket;
            ticket          = ticket + 1'b1;
            st.started      = 1'b1;
            st.confirmed    = 1'b0;
            st.announced    = 1'b0;
            st.session      = op.session;
            st.base         = op.first;
            st.next         = op.last;
            st.high         = op.last;
            st.run_valid    = 1'b0;
            stat_valid[0]   = 1'b1;
          end else begin
            end_kind = END_PROVISIONAL;
          end
        end else if (flags.previous) begin
          end_kind      = flags.e_gt_prev_end ? END_PREV_TAIL : END_NONE;
          stat_valid[0] = !heartbeat;
          stat_index[0] = 4'(STAT_CHAN_DUPLICATE);
        end else if (!flags.current) begin
          if (!state.confirmed && !heartbeat) begin
            replace = 1'b1;
          end else if (!heartbeat && page_any) begin
            action    = DECIDE_STORE;
            end_kind  = END_PROVISIONAL;
            page_take = 1'b1;
          end else begin
            end_kind = END_PROVISIONAL;
          end
        end else if (!state.confirmed && !heartbeat && flags.e_le_base) begin
          replace      = 1'b1;
          replace_same = 1'b1;
        end else if (e_le_next) begin
          stat_valid[0] = !heartbeat;
          stat_index[0] = 4'(STAT_CHAN_DUPLICATE);
        end else if (s_le_next) begin
          if (flags.hole && flags.late) begin
            // The window ran out before this fill: declare first, then decide the copy again
            action  = DECIDE_RETRY;
            declare = 1'b1;
          end else if (pending && !page_any) begin
            stat_valid[0] = 1'b1;
            stat_index[0] = 4'(STAT_CHAN_BUFFER_FULL);
            raise_high    = 1'b1;
            open_missing  = 1'b1;
          end else begin
            if (pending) begin
              action          = DECIDE_STORE;
              behind          = 1'b1;
              page_take       = 1'b1;
              keep_write      = 1'b1;
              keep_taken      = 1'b1;
              defer_push      = 2'b01;
              defer_taken     = 2'b01;
              defer_kind[0]   = DEFER_PACKET;
              defer_ticket[0] = ticket;
              defer_second    = 1'b1;
            end else begin
              action   = DECIDE_FORWARD;
              end_kind = state.confirmed ? END_NONE : END_CONFIRM;
            end
            decision_ticket = ticket;
            ticket          = ticket + 1'b1;
            kept_first      = state.next;
            kept_skip       = flags.next_minus_s;
            kept_count      = reached ? flags.run_lo_minus_next : flags.e_minus_next;
            stat_valid[1:0] = {flags.s_lt_next || (reached && !flags.e_eq_run_lo), 1'b1};
            if (reached) begin
              // The unkept tail past the run still raises high, so it opens again above the run
              if (!flags.e_lt_high) begin
                st.high = op.last;
              end
              first_event.kind = HOLE_FILLED;
              first_event.hi   = state.run_lo;
              event_valid[0]   = 1'b1;
              release_run      = 1'b1;
            end else begin
              st.next = op.last;
              if (!flags.e_lt_high) begin
                st.high          = op.last;
                first_event.kind = HOLE_FILLED;
                first_event.hi   = state.high;
                event_valid[0]   = flags.hole;
              end
            end
          end
        end else if (heartbeat) begin
          end_kind = END_PROVISIONAL;
        end else if (copy) begin
          stat_valid[0] = 1'b1;
          stat_index[0] = 4'(STAT_CHAN_DUPLICATE);
        end else begin
          // Ahead of next: stored when the rules at its end can keep it
          end_kind = END_PROVISIONAL;
          if (would_store && page_ahead) begin
            action    = DECIDE_STORE;
            page_take = 1'b1;
          end
        end
      end

      // PACKET END
      OP_END: begin
        unique case (op.end_kind)
          END_CONFIRM: begin
            if (!op.aborted && flags.current) begin
              st.confirmed = 1'b1;
              if (!state.announced) begin
                first_event.kind        = HOLE_SESSION;
                first_event.lo          = state.base;
                first_event.hi          = state.base;
                first_event.new_session = state.session;
                first_event.new_first   = state.base;
                event_valid[0]          = 1'b1;
                st.announced            = 1'b1;
                stat_valid[1]           = 1'b1;
                stat_index[1]           = 4'(STAT_CHAN_SESSIONS);
              end
            end
          end
          END_PREV_TAIL: begin
            if (!op.aborted && flags.previous && flags.e_gt_prev_end) begin
              first_event.kind        = HOLE_SESSION;
              first_event.lo          = state.prev_end;
              first_event.hi          = op.last;
              first_event.session     = state.prev_session;
              first_event.new_session = state.session;
              event_valid[0]          = 1'b1;
              st.prev_end             = op.last;
            end
          end
          default: begin
            if (op.aborted) begin
              splice_packet = 1'b1;
            end else if (heartbeat) begin
              if (!state.started) begin
                start_end = 1'b1;
              end else
              if (flags.previous) begin
              end else if (!flags.current) begin
                change = 1'b1;
              end else if (!s_le_next) begin
                // A heartbeat ahead of next reveals a hole
                if (flags.s_gt_high) begin
                  st.high = op.first;
                end
                second_event.kind    = HOLE_OPEN;
                second_event.hi      = op.first;
                second_event.hole_id = now;
                event_valid[1]       = !flags.hole;
                if (!flags.hole) begin
                  st.hole_id = now;
                end
              end
            end else if (op.no_page || op.pages == '0) begin
              // Dropped for lack of pages, or dropped at its header where it could not be kept
              splice_packet = 1'b1;
              if (flags.current) begin
                raise_high    = 1'b1;
                open_missing  = 1'b1;
                stat_valid[0] = op.no_page || (!s_le_next && would_store);
                stat_index[0] = 4'(STAT_CHAN_BUFFER_FULL);
              end else begin
                stat_valid[0] = !flags.previous;
                stat_index[0] = 4'(STAT_CHAN_BUFFER_FULL);
              end
            end else if (!state.started) begin
              start_end      = 1'b1;
              release_packet = 1'b1;
            end else if (flags.previous) begin
              splice_packet = 1'b1;
              stat_valid[0] = 1'b1;
              stat_index[0] = 4'(STAT_CHAN_DUPLICATE);
            end else if (!flags.current) begin
              change         = 1'b1;
              release_packet = 1'b1;
            end else if (s_le_next) begin
              splice_packet = 1'b1;
              raise_high    = 1'b1;
              open_missing  = 1'b1;
              stat_valid[0] = e_le_next;
              stat_index[0] = 4'(STAT_CHAN_DUPLICATE);
            end else if (flags.far_ahead && !state.run_valid) begin
              // No buffer could hold what fills [next, s), so it is declared now
              first_event.kind       = HOLE_DECLARED;
              first_event.hi         = op.first;
              first_event.token_sent = 1'b1;
              event_valid[0]         = 1'b1;
              token_push             = 1'b1;
              token_ticket           = ticket;
              ticket                 = ticket + 1'b1;
              stat_valid[2]          = 1'b1;
              release_packet         = 1'b1;
              st.next                = op.last;
              if (!flags.e_lt_high) begin
                st.high = op.last;
              end
              second_event.kind    = HOLE_OPEN;
              second_event.lo      = op.last;
              second_event.hi      = state.high;
              second_event.hole_id = now;
              event_valid[1]       = flags.e_lt_high;
              if (flags.e_lt_high) begin
                st.hole_id = now;
              end
            end else if (!flags.hole || !state.run_valid) begin
              // The packet becomes the run
              st.run_valid   = 1'b1;
              st.run_lo      = op.first;
              st.run_hi      = op.last;
              st.run_first   = op.first_page;
              st.run_last    = op.last_page;
              st.run_pages   = op.pages;
              st.run_packets = 7'd1;
              keep_write     = 1'b1;
              stat_valid[0]  = 1'b1;
              if (!flags.e_lt_high) begin
                st.high = op.last;
              end
              if (flags.cap_new) begin
                declare     = 1'b1;
                declare_cap = 1'b1;
              end else if (!flags.hole) begin
                second_event.kind    = HOLE_OPEN;
                second_event.hi      = op.first;
                second_event.hole_id = now;
                event_valid[1]       = 1'b1;
                st.hole_id           = now;
              end
            end else if (appends) begin
              // Appended to the run behind its last packet, trimmed at the run's end
              link_valid      = 1'b1;
              st.run_hi       = op.last;
              st.run_last     = op.last_page;
              st.run_pages    = flags.run_pages_sum;
              st.run_packets  = state.run_packets + 1'b1;
              keep_write      = 1'b1;
              kept_first      = state.run_hi;
              kept_skip       = flags.run_hi_minus_s;
              kept_count      = flags.e_minus_run_hi;
              stat_valid[1:0] = {flags.run_hi_minus_s != '0, 1'b1};
              if (!flags.e_lt_high) begin
                st.high = op.last;
              end
              if (flags.cap_ext) begin
                declare     = 1'b1;
                declare_cap = 1'b1;
              end
            end else begin
              splice_packet = 1'b1;
              raise_high    = 1'b1;
              stat_valid[0] = copy;
              stat_index[0] = 4'(STAT_CHAN_DUPLICATE);
            end
          end
        endcase
      end

      // SPLIT REPORT
      OP_REPORT: begin
        stat_valid[3] = op.malformed;
        stat_index[3] = 4'(STAT_CHAN_MALFORMED);
        second_event.lo = op.first;
        second_event.hi = op.last;
        second_event.delivered_any = op.delivered_any;
        if (op.replay) begin
          second_event.kind = HOLE_REPLAY;
          event_valid[1]    = 1'b1;
        end else if (op.epoch != state.epoch) begin
          // A packet of a session that has since been replaced, covered by the session token
          second_event.kind         = HOLE_ABORT;
          second_event.session      = state.prev_session;
          second_event.declared_now = 1'b1;
          event_valid[1]            = 1'b1;
          stat_valid[0]             = op.delivered_any;
          stat_index[0]             = 4'(STAT_CHAN_ABORTS);
        end else if (state.started && !state.confirmed && !state.announced &&
                     !op.delivered_any && flags.s_eq_base && flags.e_eq_next && flags.e_eq_high) begin
          // The first packet delivered nothing: the channel has no session again
          st.started = 1'b0;
        end else begin
          if (state.started && !state.announced) begin
            first_event.kind        = HOLE_SESSION;
            first_event.lo          = state.base;
            first_event.hi          = state.base;
            first_event.new_session = state.session;
            first_event.new_first   = state.base;
            event_valid[0]          = 1'b1;
            st.announced            = 1'b1;
            stat_valid[1]           = 1'b1;
            stat_index[1]           = 4'(STAT_CHAN_SESSIONS);
          end
          second_event.kind = HOLE_ABORT;
          event_valid[1]    = 1'b1;
          if (flags.e_eq_next) begin
            // Nothing after the packet was admitted, so its rest waits in a fresh window
            st.next = op.first;
            if (!flags.s_eq_e) begin
              second_event.hole_id = now;
              st.hole_id           = now;
            end
          end else begin
            second_event.declared_now = 1'b1;
            stat_valid[2]             = 1'b1;
          end
          token_push              = op.delivered_any || !flags.e_eq_next;
          token_kind              = op.delivered_any ? TOKEN_ABORT : TOKEN_GAP;
          token_first             = op.first;
          token_ticket            = ticket;
          ticket                  = ticket + ticket_t'(token_push);
          second_event.token_sent = token_push;
          stat_valid[0]           = op.delivered_any;
          stat_index[0]           = 4'(STAT_CHAN_ABORTS);
        end
      end

      // WINDOW EXPIRY
      OP_DECLARE: begin
        if (flags.hole && flags.hole_match) begin
          declare = 1'b1;
        end else begin
          first_event.kind = HOLE_NONE;
          event_valid[0]   = 1'b1;
        end
      end

      default: begin
      end
    endcase

    // FIRST START THAT REPLACES THE CURRENT ONE
    // The current start is reported first when it never was, then its open range leaves with the
    // session token ahead of the new first packet.
    if (replace) begin
      first_event.kind         = HOLE_SESSION;
      first_event.lo           = state.base;
      first_event.hi           = state.base;
      first_event.new_session  = state.session;
      first_event.new_first    = state.base;
      event_valid[0]           = !state.announced;
      second_event.kind        = HOLE_SESSION;
      second_event.lo          = state.next;
      second_event.hi          = replace_same ? state.next : state.high;
      second_event.new_session = op.session;
      second_event.new_first   = op.first;
      second_event.prev_valid  = 1'b1;
      second_event.token_sent  = 1'b1;
      event_valid[1]           = 1'b1;
      token_push               = 1'b1;
      token_kind               = TOKEN_SESSION;
      token_ticket             = ticket;
      action                   = DECIDE_FORWARD;
      end_kind                 = END_CONFIRM;
      decision_ticket          = ticket + 1'b1;
      ticket                   = ticket + ticket_t'(2);
      splice_run               = state.run_valid;
      if (!replace_same) begin
        st.prev_valid   = 1'b1;
        st.prev_session = state.session;
        st.prev_end     = state.high;
      end
      st.session      = op.session;
      st.base         = op.first;
      st.next         = op.last;
      st.high         = op.last;
      st.confirmed    = 1'b0;
      st.announced    = 1'b1;
      st.epoch        = !state.epoch;
      st.run_valid    = 1'b0;
      stat_valid[1:0] = 2'b11;
      stat_index[1]   = 4'(STAT_CHAN_SESSIONS);
    end

    // PROVISIONAL START OR SESSION CHANGE
    if (start_end) begin
      first_event.kind        = HOLE_SESSION;
      first_event.session     = op.session;
      first_event.lo          = op.first;
      first_event.hi          = op.first;
      first_event.new_session = op.session;
      first_event.new_first   = op.first;
      event_valid[0]          = 1'b1;
    end
    if (change) begin
      first_event.kind         = HOLE_SESSION;
      first_event.lo           = state.base;
      first_event.hi           = state.base;
      first_event.new_session  = state.session;
      first_event.new_first    = state.base;
      event_valid[0]           = !state.announced;
      second_event.kind        = HOLE_SESSION;
      second_event.lo          = state.next;
      second_event.hi          = state.high;
      second_event.new_session = op.session;
      second_event.new_first   = op.first;
      second_event.prev_valid  = 1'b1;
      second_event.token_sent  = 1'b1;
      event_valid[1]           = 1'b1;
      token_push               = 1'b1;
      token_kind               = TOKEN_SESSION;
      token_ticket             = ticket;
      ticket                   = ticket + 1'b1;
      splice_run               = state.run_valid;
      st.prev_valid            = 1'b1;
      st.prev_session          = state.session;
      st.prev_end              = state.high;
      st.epoch                 = !state.epoch;
    end
    if (start_end || change) begin
      st.started    = 1'b1;
      st.confirmed  = 1'b1;
      st.announced  = 1'b1;
      st.session    = op.session;
      st.base       = op.first;
      st.next       = op.last;
      st.high       = op.last;
      st.run_valid  = 1'b0;
      stat_valid[1] = 1'b1;
      stat_index[1] = 4'(STAT_CHAN_SESSIONS);
    end

    // RELEASE OF A STORED PACKET
    if (release_packet) begin
      keep_write       = 1'b1;
      defer_push[0]    = 1'b1;
      defer_ticket[0]  = ticket;
      defer_page[0]    = op.first_page;
      defer_packets[0] = 7'd1;
      ticket           = ticket + 1'b1;
      stat_valid[0]    = 1'b1;
    end

    // DECLARATION
    // The range below the run, or below high when nothing is buffered, goes with a gap token, and
    // the run follows the token in one release.
    if (declare) begin
      first_event.kind       = HOLE_DECLARED;
      first_event.hi         = st.run_valid ? st.run_lo : st.high;
      first_event.at_cap     = declare_cap;
      first_event.token_sent = 1'b1;
      event_valid[0]         = 1'b1;
      token_push             = 1'b1;
      token_kind             = TOKEN_GAP;
      token_ticket           = ticket;
      ticket                 = ticket + 1'b1;
      release_run            = st.run_valid;
      stat_valid[2]          = 1'b1;
      stat_valid[3]          = declare_cap;
      stat_index[3]          = 4'(STAT_CHAN_CAP);
      if (!st.run_valid) begin
        st.next = state.high;
      end
    end

    // RUN RELEASE
    // A run reached by a fill or left by a declaration moves next to its end, and what was seen
    // past it opens as a new hole with a fresh window.
    if (release_run) begin
      if (defer_second) begin
        defer_push[1]    = 1'b1;
        defer_ticket[1]  = ticket;
        defer_page[1]    = st.run_first;
        defer_packets[1] = st.run_packets;
      end else begin
        defer_push[0]    = 1'b1;
        defer_ticket[0]  = ticket;
        defer_page[0]    = st.run_first;
        defer_packets[0] = st.run_packets;
      end
      ticket       = ticket + 1'b1;
      st.next      = st.run_hi;
      st.run_valid = 1'b0;
      if (declare_cap) begin
        open_above = flags.e_lt_high;
      end else if (declare) begin
        open_above = flags.high_gt_run_hi;
      end else begin
        open_above = flags.high_gt_run_hi || flags.e_gt_run_hi;
      end
      second_event.kind    = HOLE_OPEN;
      second_event.lo      = st.run_hi;
      second_event.hi      = st.high;
      second_event.hole_id = now;
      event_valid[1]       = open_above;
      if (open_above) begin
        st.hole_id = now;
      end
    end

    // HIGHEST END AND MISSING RANGE
    if (raise_high && !flags.e_lt_high) begin
      st.high = op.last;
    end
    if (open_missing && !flags.hole && !e_le_next) begin
      second_event.kind    = HOLE_OPEN;
      second_event.hi      = op.last;
      second_event.hole_id = now;
      event_valid[1]       = 1'b1;
      st.hole_id           = now;
    end

    if (splice_packet) begin
      splice_valid = (op.pages != '0);
    end
    if (splice_run) begin
      splice_valid = 1'b1;
      splice = '{first_page: state.run_first, last_page: state.run_last, pages: state.run_pages};
    end

    st.ticket  = ticket;
    state_next = st;
    events[0]  = first_event;
    events[1]  = second_event;
  end

endmodule
