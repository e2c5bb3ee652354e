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

  // OPERATION AND PACKET
  logic is_head;
  logic is_end;
  logic is_report;
  logic is_declare;
  logic heartbeat;
  logic hole;
  logic s_le_next;
  logic e_le_next;
  logic reached;  // the packet reaches the buffered run
  logic copy;  // the packet lies inside the buffered run
  logic appends;  // it starts inside or at the end of the run and goes past it
  logic keepable;  // an ahead packet that the rules at its end keep
  logic trimmed;

  assign is_head = (op.kind == OP_HEAD);
  assign is_end = (op.kind == OP_END);
  assign is_report = (op.kind == OP_REPORT);
  assign is_declare = (op.kind == OP_DECLARE);
  assign heartbeat = (op.count == '0);
  assign hole = flags.hole;
  assign s_le_next = flags.s_lt_next || flags.s_eq_next;
  assign e_le_next = flags.e_lt_next || flags.e_eq_next;
  assign reached = state.run_valid && !flags.e_lt_run_lo;
  assign copy = state.run_valid && !flags.s_lt_run_lo && !flags.e_gt_run_hi;
  assign appends = state.run_valid && !flags.s_lt_run_lo && !flags.s_gt_run_hi && flags.e_gt_run_hi;
  assign keepable = !hole || !state.run_valid || appends;

  // HEADER CLASSES
  logic h_valid;  // a header that gets past the malformed and disabled checks
  logic h_short;
  logic h_disabled;
  logic h_first;  // first start of a channel with no session
  logic h_quiet;  // heartbeat of a channel with no session
  logic h_previous;  // dropped, a resume that keeps nothing included
  logic h_resume;  // an unheld previous session on the line that started the current one
  logic h_resume_drop;  // and it ends at or below the previous session's end
  logic h_resume_held;  // a previous session that took hold, stored and decided at the end
  logic h_replace;  // another session while the start is unconfirmed
  logic h_restart;  // the same session 2^31 or more below the start
  logic h_change;  // provisional session change
  logic h_duplicate;
  logic h_late;  // a fill after the window ran out
  logic h_full;  // behind the channel's items with no page
  logic h_admit;
  logic h_behind;
  logic h_forward;
  logic h_fill_close;
  logic h_ahead;  // provisional ahead packet or heartbeat
  logic h_copy;

  always_comb begin
    logic current;
    logic other;
    logic covers;
    logic resumable;
    current = state.started && flags.current;
    other = state.started && !flags.current && !flags.previous;
    covers = current && !(!state.confirmed && !heartbeat && flags.e_far_below) && !e_le_next;
    h_short = is_head && op.short_packet;
    h_disabled = is_head && !op.short_packet && !line_ok;
    h_valid = is_head && !op.short_packet && line_ok;
    h_first = h_valid && !state.started && !heartbeat;
    h_quiet = h_valid && !state.started && heartbeat;
    resumable = state.started && flags.previous && (op.line == state.start_line) && !heartbeat &&
        !flags.s_gt_prev_end;
    h_previous = h_valid && state.started && flags.previous &&
        !(resumable && (flags.e_gt_prev_end || !state.prev_unheld));
    h_resume = h_valid && resumable && state.prev_unheld;
    h_resume_drop = h_resume && !flags.e_gt_prev_end;
    h_resume_held = h_valid && resumable && !state.prev_unheld;
    h_replace = h_valid && other && !state.confirmed && !heartbeat;
    h_change = h_valid && other && !(!state.confirmed && !heartbeat);
    h_restart = h_valid && current && !state.confirmed && !heartbeat && flags.e_far_below;
    h_duplicate  = h_valid && current && !(!state.confirmed && !heartbeat && flags.e_far_below) &&
        e_le_next;
    h_late = h_valid && covers && s_le_next && hole && flags.late;
    h_full = h_valid && covers && s_le_next && !(hole && flags.late) && pending && !page_any;
    h_admit = h_valid && covers && s_le_next && !(hole && flags.late) && !(pending && !page_any);
    h_behind = h_admit && pending;
    h_forward = h_admit && !pending;
    h_fill_close = h_admit && !reached && hole && !flags.e_lt_high;
    h_ahead = h_valid && covers && !s_le_next && (heartbeat || !copy);
    h_copy = h_valid && covers && !s_le_next && !heartbeat && copy;
  end

  // END CLASSES
  logic e_confirm;  // a clean end that confirms the current session
  logic e_tail;  // the previous session's reported end moves up
  logic e_old_tail;  // a provisional packet of the previous session ends past it
  logic e_aborted;
  logic e_quiet_start;  // heartbeat starting a channel with no session
  logic e_quiet_change;  // heartbeat changing the session
  logic e_quiet_hole;  // heartbeat ahead of next
  logic e_no_page;  // no pages, current session
  logic e_no_page_other;
  logic e_pageless;  // no pages, any session
  logic e_start;
  logic e_previous;
  logic e_change;
  logic e_resume;  // the previous session comes back at the packet's end
  logic e_resume_drop;  // and the packet ends at or below the previous session's end
  logic e_resume_full;  // no pages for what a resume would keep
  logic e_fill;  // next has moved into the packet
  logic e_fill_close;
  logic e_late;  // a fill after the window ran out
  logic e_overtaken;  // next has moved to or past e
  logic e_far;  // 2^31 or more ahead with no run
  logic e_new_run;
  logic e_append;
  logic e_inside;  // inside the hole or beyond a second break
  logic e_cap;

  always_comb begin
    logic provisional;
    logic clean;
    logic stored;
    logic current;
    logic other;
    logic resume_fit;
    provisional = is_end && (op.end_kind == END_PROVISIONAL);
    clean = provisional && !op.aborted;
    stored = clean && !heartbeat && !(op.no_page || op.pages == '0);
    current = state.started && flags.current;
    other = state.started && !flags.current && !flags.previous;
    e_confirm = is_end && (op.end_kind == END_CONFIRM) && !op.aborted && current;
    e_tail          = is_end && (op.end_kind == END_PREV_TAIL) && !op.aborted && state.started &&
        flags.previous && flags.e_gt_prev_end;
    e_aborted = provisional && op.aborted;
    e_quiet_start = clean && heartbeat && !state.started;
    e_quiet_change = clean && heartbeat && other;
    e_quiet_hole = clean && heartbeat && current && !s_le_next;
    e_pageless = clean && !heartbeat && (op.no_page || op.pages == '0);
    e_no_page = e_pageless && current;
    e_no_page_other = e_pageless && !current && !(state.started && flags.previous);
    resume_fit = clean && !heartbeat && state.started && flags.previous &&
        (op.line == state.start_line) && !flags.s_gt_prev_end;
    e_resume = resume_fit && !(e_pageless && flags.e_gt_prev_end);
    e_resume_drop = e_resume && !flags.e_gt_prev_end;
    e_resume_full = resume_fit && e_pageless && flags.e_gt_prev_end;
    e_old_tail = clean && state.started && flags.previous && flags.e_gt_prev_end && !e_resume;
    e_start = stored && !state.started;
    e_previous = stored && state.started && flags.previous && !e_resume;
    e_change = stored && other;
    e_fill = stored && current && s_le_next && !e_le_next && !(hole && flags.late);
    e_fill_close = e_fill && !reached && hole && !flags.e_lt_high;
    e_late = stored && current && s_le_next && !e_le_next && hole && flags.late;
    e_overtaken = stored && current && s_le_next && e_le_next;
    e_far = stored && current && !s_le_next && flags.far_ahead && !state.run_valid;
    e_new_run       = stored && current && !s_le_next && !(flags.far_ahead && !state.run_valid) &&
        (!hole || !state.run_valid);
    e_append = stored && current && !s_le_next && hole && state.run_valid && appends;
    e_inside = stored && current && !s_le_next && hole && state.run_valid && !appends;
    e_cap = (e_new_run && flags.cap_new) || (e_append && flags.cap_ext);
  end

  // REPORT AND DECLARE CLASSES
  logic r_replay;
  logic r_old;  // a packet of a replaced session
  logic r_undo;
  logic r_ahead;  // e above next, left by a restart below the first start
  logic r_abort;
  logic r_reopen;  // nothing after the packet was admitted
  logic r_token;
  logic d_declare;
  logic d_none;

  assign r_replay = is_report && op.replay;
  assign r_old = is_report && !op.replay && (op.epoch != state.epoch);
  assign r_undo = is_report && !op.replay && (op.epoch == state.epoch) && state.started &&
      !state.announced && state.lone_start && !op.delivered_any &&
      flags.s_eq_base && flags.e_eq_next && flags.e_eq_high;
  assign r_ahead = is_report && !op.replay && (op.epoch == state.epoch) && !flags.e_lt_next &&
      !flags.e_eq_next;
  assign r_abort = is_report && !op.replay && (op.epoch == state.epoch) && !r_undo && !r_ahead;
  assign r_reopen = r_abort && flags.e_eq_next;
  assign r_token = r_abort && (op.delivered_any || !flags.e_eq_next) || r_ahead && op.delivered_any;
  assign d_declare = is_declare && hole && flags.hole_match;
  assign d_none = is_declare && !(hole && flags.hole_match);

  // STEPS SHARED BY THE CLASSES
  logic session_token;  // a session token goes ahead of the new session
  logic new_session;  // the channel takes the operation's session
  logic announce;  // the current session is reported before anything else
  logic hold_note;  // a header of a start whose first packet ended clean makes it take hold
  logic start_note;  // a session started at a packet end is reported
  logic declare;  // [next, run_lo or high) goes with a gap token
  logic run_release;  // the run goes out as one release
  logic packet_release;  // the stored packet goes out as a run of one
  logic ticketed;  // the decision takes a ticket
  logic open_missing;  // [next, e) opens as a hole
  logic open_ahead;  // [next, s) opens as a hole
  logic open_above;  // what lies past the released run opens again
  logic open_far;  // [e, high) stays open after a far packet
  logic open_late;  // [high, e) opens after a late fill with no run
  logic raise_high;  // high = max(high, e)
  logic raise_start;  // high = max(high, s)
  logic move_e;  // next = e
  logic move_run;  // next = run_hi
  logic move_high;  // next = high
  logic run_gone;
  logic resume;  // the previous session comes back, at a header or an end
  logic resume_drop;  // with nothing of the packet kept
  logic resume_keep;  // with the packet's [prev_end, e) kept

  always_comb begin
    resume = h_resume || e_resume;
    resume_drop = h_resume_drop || e_resume_drop;
    resume_keep = resume && !resume_drop;
    session_token = h_replace || h_restart || resume || e_change || e_quiet_change;
    new_session = h_first || session_token || e_start || e_quiet_start;
    // A first packet that ends clean alone is not reported yet, because hfh_split may still find
    // it malformed, and the start must then be undone without a trace.
    hold_note = h_valid && state.started && flags.current && state.confirmed && !state.announced;
    announce = state.started && !state.announced &&
        (e_confirm && !(state.lone_start && !hole) || e_quiet_hole && state.confirmed ||
         r_abort || hold_note);
    start_note = e_start || e_quiet_start;
    declare = h_late || e_late || d_declare || e_cap;
    run_release     = (h_admit || e_fill) && reached ||
        (h_late || e_late || d_declare) && state.run_valid || e_cap;
    packet_release = e_start || e_change || e_far || e_fill || e_resume && !e_resume_drop;
    ticketed = h_first || h_admit || h_replace || h_restart || h_resume && !h_resume_drop;
    raise_high     = h_admit || h_full || e_no_page || e_overtaken || e_far || e_new_run ||
        e_append || e_inside || e_fill || e_late;
    raise_start = e_quiet_hole && flags.s_gt_high;
    open_missing = (h_full || e_no_page) && !hole && !e_le_next;
    open_ahead = (e_quiet_hole || e_new_run && !flags.cap_new) && !hole;
    open_above     = ((h_admit || e_fill) && reached || e_late && state.run_valid) &&
        (flags.high_gt_run_hi || flags.e_gt_run_hi) ||
        (h_late || d_declare) && state.run_valid && flags.high_gt_run_hi ||
        e_cap && flags.e_lt_high;
    open_far = e_far && flags.e_lt_high;
    open_late = e_late && !state.run_valid && !flags.e_lt_high && !flags.e_eq_high;
    move_e = new_session || (h_admit || e_fill) && !reached || e_far || e_cap;
    move_run = (h_admit || e_fill) && reached || (h_late || e_late || d_declare) && state.run_valid;
    move_high = (h_late || e_late || d_declare) && !state.run_valid;
    run_gone = new_session || run_release;
  end

  // TICKETS
  // A token always comes first, then the decided packet, then a release.
  logic [1:0] releases;
  ticket_t    ticket_first;  // after the token

  assign releases = 2'(run_release) + 2'(packet_release);
  assign ticket_first = state.ticket + ticket_t'(token_push);

  // DECISION
  assign decide = is_head;
  assign behind = h_behind;
  assign decision_ticket = ticket_first;
  // Every ahead packet is stored whatever the header-time state, because a fill or declaration
  // before its last beat can change its class. One that is dropped at its end is spliced back.
  assign page_take = h_behind || ((h_change && !heartbeat || h_resume_held) && page_any) ||
      (h_ahead && !heartbeat && page_ahead);

  always_comb begin
    if (h_first || h_forward || h_replace || h_restart || h_resume && !h_resume_drop) begin
      action = DECIDE_FORWARD;
    end else if (page_take) begin
      action = DECIDE_STORE;
    end else if (h_late) begin
      action = DECIDE_RETRY;
    end else begin
      action = DECIDE_DROP;
    end
    if (h_first || h_replace || h_restart || h_forward && !state.confirmed) begin
      end_kind = END_CONFIRM;
    end else if (h_previous && flags.e_gt_prev_end) begin
      end_kind = END_PREV_TAIL;
    end else if (h_quiet || h_change || h_ahead || h_resume_held) begin
      end_kind = END_PROVISIONAL;
    end else begin
      end_kind = END_NONE;
    end
  end

  // KEPT RANGE
  // Of an admitted packet, of a packet appended to the run, or the whole packet.
  always_comb begin
    kept_first = op.first;
    kept_skip  = '0;
    kept_count = op.count;
    if (h_admit || e_fill) begin
      kept_first = state.next;
      kept_skip  = flags.next_minus_s;
      kept_count = reached ? flags.run_lo_minus_next : flags.e_minus_next;
    end else if (e_append) begin
      kept_first = state.run_hi;
      kept_skip  = flags.run_hi_minus_s;
      kept_count = flags.e_minus_run_hi;
    end else if (resume_keep) begin
      kept_first = state.prev_end;
      kept_skip  = flags.prev_end_minus_s;
      kept_count = flags.e_minus_prev_end;
    end
  end

  assign trimmed = (h_admit || e_fill) && (flags.s_lt_next || reached && !flags.e_eq_run_lo) ||
      e_append && (flags.run_hi_minus_s != '0) ||
      resume_keep && flags.s_lt_prev_end;

  // TOKEN
  assign token_push = session_token || declare || e_far || r_token;
  assign token_kind   = session_token ? TOKEN_SESSION :
      ((is_report && op.delivered_any) ? TOKEN_ABORT : TOKEN_GAP);
  assign token_first = is_report ? op.first : state.next;
  assign token_ticket = state.ticket;

  // DEFERRED ITEMS
  // A packet stored behind or released at its end goes first, and the run it reaches follows it.
  // A new run or an appended one that reached the cap is released from the packet's pages.
  always_comb begin
    page_t            run_page;
    logic  [PAGE_W:0] run_count;
    run_page         = e_new_run ? op.first_page : state.run_first;
    run_count        = e_new_run ? 7'd1 : (e_append ? state.run_packets + 1'b1 : state.run_packets);

    defer_push[0]    = h_behind || run_release || packet_release;
    defer_push[1]    = (h_behind || packet_release) && run_release;
    defer_kind[0]    = h_behind ? DEFER_PACKET : DEFER_RELEASE;
    defer_kind[1]    = DEFER_RELEASE;
    defer_ticket[0]  = h_behind ? ticket_first : ticket_first + ticket_t'(h_admit);
    defer_ticket[1]  = ticket_first + 1'b1;
    defer_taken      = {1'b0, h_behind};
    defer_page[0]    = packet_release ? op.first_page : run_page;
    defer_page[1]    = state.run_first;
    defer_packets[0] = (h_behind || packet_release) ? 7'd1 : run_count;
    defer_packets[1] = state.run_packets;
  end

  // BUFFER COMMANDS
  assign keep_write = h_behind || e_new_run || e_append || packet_release;
  assign keep_taken = h_behind;
  assign keep_page  = op.first_page;
  assign link       = '{from_page: state.run_last, to_page: op.first_page};

  // A resume that drops its stored packet while the old session holds a run gives both back in
  // one splice, with the packet linked behind the run, because there is one splice a cycle.
  logic splice_run;
  logic splice_packet;

  assign splice_run = session_token && state.run_valid;
  assign splice_packet = (op.pages != '0) &&
      (e_aborted || e_pageless || e_previous || e_overtaken || e_late || e_inside || e_resume_drop);
  assign splice_valid = splice_run || splice_packet;
  assign link_valid = e_append || splice_run && splice_packet;

  always_comb begin
    splice.first_page = splice_run ? state.run_first : op.first_page;
    splice.last_page  = splice_packet ? op.last_page : state.run_last;
    if (!splice_run) begin
      splice.pages = op.pages;
    end else if (splice_packet) begin
      splice.pages = flags.run_pages_sum;
    end else begin
      splice.pages = state.run_pages;
    end
  end

  // STATISTICS
  // Slot 0 carries the packet's own count, slot 1 trims, sessions and the port counter, slot 2
  // declared ranges and a session count beside a trim, and slot 3 the cap and malformed reports.
  always_comb begin
    logic packets;
    logic duplicate;
    logic buffer_full;
    logic aborts;
    logic session_moved;
    packets = ticketed || e_new_run || e_append || packet_release;
    // A packet with no pages is a duplicate once next has reached its end. Otherwise it counts a
    // shortage when its writer was refused a page or when a stored copy would have been kept.
    duplicate   = (h_previous || h_duplicate) && !heartbeat || h_copy || e_previous ||
        (e_overtaken || e_no_page) && e_le_next || e_inside && copy || e_resume_drop;
    buffer_full = h_full || e_no_page && !e_le_next && (op.no_page || s_le_next || keepable) ||
        e_no_page_other || e_resume_full;
    aborts = (r_old || r_abort || r_ahead) && op.delivered_any;
    session_moved = trimmed && (announce || session_token);

    stat_valid[0] = packets || duplicate || buffer_full || aborts || h_short || h_disabled;
    if (packets) begin
      stat_index[0] = 4'(STAT_CHAN_PACKETS);
    end else if (duplicate) begin
      stat_index[0] = 4'(STAT_CHAN_DUPLICATE);
    end else if (buffer_full) begin
      stat_index[0] = 4'(STAT_CHAN_BUFFER_FULL);
    end else if (aborts) begin
      stat_index[0] = 4'(STAT_CHAN_ABORTS);
    end else if (h_short) begin
      stat_index[0] = 4'(STAT_CHAN_MALFORMED);
    end else begin
      stat_index[0] = 4'(STAT_CHAN_DISABLED);
    end

    stat_port = h_disabled;
    stat_valid[1] = trimmed || h_disabled || announce || session_token || start_note;
    stat_index[1] = trimmed ? 4'(STAT_CHAN_TRIMMED) :
        (h_disabled ? 4'(STAT_PORT_DISABLED) : 4'(STAT_CHAN_SESSIONS));

    // A trim meets a session count only at a header that declares nothing
    stat_valid[2] = declare || e_far || r_abort && !flags.e_eq_next || session_moved;
    stat_index[2] = session_moved ? 4'(STAT_CHAN_SESSIONS) : 4'(STAT_CHAN_GAPS);

    stat_valid[3] = e_cap || is_report && op.malformed;
    stat_index[3] = e_cap ? 4'(STAT_CHAN_CAP) : 4'(STAT_CHAN_MALFORMED);
  end

  // HOLE EVENTS
  // Slot 0 holds what comes first: the report of an unannounced session, a fill or a
  // declaration. Slot 1 holds what follows: a new hole, a session token or a late abort.
  always_comb begin
    hole_evt_t first_event;
    hole_evt_t second_event;
    logic      prev_note;
    logic      filled;

    prev_note               = e_tail || e_old_tail;
    filled                  = (h_admit || e_fill) && reached || h_fill_close || e_fill_close;

    first_event             = '0;
    first_event.channel     = op.channel;
    first_event.hole_id     = now;
    first_event.session     = state.session;
    first_event.new_session = state.session;
    first_event.lo          = state.next;
    first_event.hi          = state.next;
    if (announce) begin
      first_event.kind = HOLE_SESSION;
      first_event.lo   = state.base;
      first_event.hi   = state.base;
    end else if (start_note) begin
      first_event.kind        = HOLE_SESSION;
      first_event.session     = op.session;
      first_event.new_session = op.session;
      first_event.lo          = op.first;
      first_event.hi          = op.first;
    end else if (prev_note) begin
      first_event.kind    = HOLE_SESSION;
      first_event.session = state.prev_session;
      first_event.lo      = state.prev_end;
      first_event.hi      = op.last;
    end else if (filled) begin
      first_event.kind = HOLE_FILLED;
      first_event.hi   = reached ? state.run_lo : state.high;
    end else if (declare || e_far) begin
      first_event.kind       = HOLE_DECLARED;
      first_event.at_cap     = e_cap;
      first_event.token_sent = 1'b1;
      if (e_far || e_new_run) begin
        first_event.hi = op.first;
      end else if (state.run_valid) begin
        first_event.hi = state.run_lo;
      end else begin
        first_event.hi = state.high;
      end
    end else begin
      first_event.kind = HOLE_NONE;
    end
    first_event.new_first = first_event.lo;
    event_valid[0] = announce || start_note || prev_note || filled || declare || e_far || d_none;

    second_event = '0;
    second_event.channel = op.channel;
    second_event.hole_id = now;
    second_event.session = r_old ? state.prev_session : state.session;
    second_event.new_session = op.session;
    second_event.new_first = resume ? state.prev_end : op.first;
    second_event.delivered_any = op.delivered_any;
    second_event.lo = state.next;
    second_event.hi = op.last;
    if (session_token) begin
      second_event.kind       = HOLE_SESSION;
      second_event.hi         = h_restart ? state.next : state.high;
      second_event.prev_valid = 1'b1;
      second_event.token_sent = 1'b1;
    end else if (is_report) begin
      second_event.kind         = r_replay ? HOLE_REPLAY : HOLE_ABORT;
      second_event.lo           = op.first;
      second_event.hi           = r_ahead ? op.first : op.last;
      second_event.declared_now = r_old || r_abort && !flags.e_eq_next;
      second_event.token_sent   = r_token;
    end else if (open_above) begin
      second_event.kind = HOLE_OPEN;
      second_event.lo = e_cap ? op.last : state.run_hi;
      second_event.hi   = ((h_admit || e_fill || e_late) && flags.e_gt_run_hi && !flags.e_lt_high) ?
          op.last : state.high;
    end else if (open_far) begin
      second_event.kind = HOLE_OPEN;
      second_event.lo   = op.last;
      second_event.hi   = state.high;
    end else if (open_late) begin
      second_event.kind = HOLE_OPEN;
      second_event.lo   = state.high;
    end else begin
      second_event.kind = HOLE_OPEN;
      second_event.hi   = open_ahead ? op.first : op.last;
    end
    event_valid[1] = session_token || r_replay || r_old || r_abort || r_ahead && op.delivered_any ||
        open_above || open_far || open_late ||
        open_missing || open_ahead;

    events[0] = first_event;
    events[1] = second_event;
  end

  // NEW STATE
  always_comb begin
    chan_state_t st;
    st = state;

    if (new_session) begin
      st.started   = 1'b1;
      st.session   = op.session;
      st.base      = op.first;
      st.confirmed = !(h_first || h_replace || h_restart);
      st.announced = !h_first;
    end else if (r_undo) begin
      st.started   = 1'b0;
      st.confirmed = 1'b0;
    end else if (e_confirm || announce) begin
      st.confirmed = state.confirmed || e_confirm;
      st.announced = state.announced || announce;
    end
    // Any header of the session decided after its first start, even a duplicate, keeps the
    // start from being undone, because that packet may carry what the start covered.
    st.lone_start = h_first || state.lone_start && !new_session &&
        !(h_valid && state.started && flags.current);

    // A restart in the same session keeps the generation, so a report of a packet decided before
    // it is still taken as one of the current session.
    if (session_token && !h_restart) begin
      st.epoch = !state.epoch;
    end
    if (session_token && !h_restart) begin
      st.prev_valid   = 1'b1;
      st.prev_session = state.session;
      st.prev_unheld  = !state.announced;
    end
    if (new_session) begin
      st.start_line = op.line;
    end

    if (session_token && !h_restart) begin
      st.prev_end = state.high;
    end else if (e_tail || e_old_tail) begin
      st.prev_end = op.last;
    end

    if (resume_drop) begin
      st.next = state.prev_end;
    end else if (move_e) begin
      st.next = op.last;
    end else if (move_run) begin
      st.next = state.run_hi;
    end else if (move_high) begin
      st.next = state.high;
    end else if (r_reopen) begin
      st.next = op.first;
    end

    if (resume_drop) begin
      st.high = state.prev_end;
    end else if (new_session || raise_high && !flags.e_lt_high) begin
      st.high = op.last;
    end else if (raise_start) begin
      st.high = op.first;
    end

    // A reopened report has e == next, so k == e reads from k against next
    if (open_missing || open_ahead || open_above || open_far || open_late ||
        r_reopen && !flags.s_eq_next) begin
      st.hole_id = now;
    end

    if (e_new_run) begin
      st.run_lo    = op.first;
      st.run_first = op.first_page;
    end
    if (e_new_run || e_append) begin
      st.run_hi   = op.last;
      st.run_last = op.last_page;
    end
    if (e_new_run) begin
      st.run_pages   = op.pages;
      st.run_packets = 7'd1;
    end else if (e_append) begin
      st.run_pages   = flags.run_pages_sum;
      st.run_packets = state.run_packets + 1'b1;
    end
    st.run_valid = e_new_run && !flags.cap_new || state.run_valid && !(run_gone || e_cap);

    st.ticket = state.ticket + ticket_t'(token_push) + ticket_t'(ticketed) + ticket_t'(releases);
    state_next = st;
  end

endmodule
