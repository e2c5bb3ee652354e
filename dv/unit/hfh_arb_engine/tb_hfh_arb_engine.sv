// Unit testbench of the arbitration decision engine against a behavioral model of its rules.
module tb_hfh_arb_engine;

  import hfh_pkg::*;
  import hfh_arb_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam hfh_cfg_t CFG = HFH_CFG;
  localparam int CHANNELS = CFG.channels;
  localparam int NPORTS = CFG.ports;
  localparam int DEFER_FREE_W = $clog2(DEFER_DEPTH + 1);
  localparam int TOKEN_FREE_W = $clog2(TOKEN_DEPTH + 1);
  localparam int S3_AFTER_ISSUE = 3;  // cycles from an operation's issue to its rules
  localparam int DONE_DELAY = 4;  // an item leaves the merge at least this long after its push
  localparam longint unsigned WATCHDOG = 400_000;

  typedef logic [63:0] u64;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int unsigned now;  // the engine's cycle count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) now <= 0;
    else now <= now + 1;
  end

  // DUT
  logic                              cfg_write;
  chan_t                             cfg_write_channel;
  cfg_word_t                         cfg_write_word;
  logic           [      NPORTS-1:0] head_valid;
  logic           [      NPORTS-1:0] head_ready;
  head_t                             head              [      NPORTS];
  logic           [      NPORTS-1:0] decision_valid;
  decision_t                         decision;
  logic           [      NPORTS-1:0] end_valid;
  logic           [      NPORTS-1:0] end_ready;
  end_req_t                          end_req           [      NPORTS];
  logic           [      NPORTS-1:0] store_end_valid;
  logic           [      NPORTS-1:0] store_end_ready;
  end_req_t                          store_end;
  logic                              abort_rpt_valid;
  logic                              abort_rpt_ready;
  abort_rpt_t                        abort_rpt;
  logic                              declare_cmd_valid;
  logic                              declare_cmd_ready;
  declare_cmd_t                      declare_cmd;
  logic                              hole_evt_valid;
  logic                              hole_evt_ready;
  hole_evt_t                         hole_evt;
  logic                              chan_read_valid;
  logic                              chan_read_ready;
  chan_t                             chan_read_channel;
  logic                              chan_read_done;
  chan_read_rsp_t                    chan_read_rsp;
  logic                              free_valid;
  page_t                             free_page;
  pages_t                            free_count;
  logic                              page_take;
  logic                              keep_write;
  logic                              keep_taken;
  page_t                             keep_page;
  keep_t                             keep;
  logic                              link_valid;
  link_t                             link;
  logic                              splice_valid;
  splice_t                           splice;
  logic           [             1:0] defer_push;
  defer_item_t                       defer_item        [           2];
  logic           [             1:0] defer_taken;
  logic           [DEFER_FREE_W-1:0] defer_free;
  logic                              token_push;
  token_item_t                       token;
  logic           [TOKEN_FREE_W-1:0] token_free;
  logic                              item_done_valid;
  item_done_t                        item_done;
  stat_inc_t                         stat_inc          [ENGINE_STATS];

  hfh_arb_engine #(
      .CFG(CFG)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_write        (cfg_write),
      .cfg_write_channel(cfg_write_channel),
      .cfg_write_word   (cfg_write_word),
      .head_valid       (head_valid),
      .head_ready       (head_ready),
      .head             (head),
      .decision_valid   (decision_valid),
      .decision         (decision),
      .end_valid        (end_valid),
      .end_ready        (end_ready),
      .end_req          (end_req),
      .store_end_valid  (store_end_valid),
      .store_end_ready  (store_end_ready),
      .store_end        (store_end),
      .abort_rpt_valid  (abort_rpt_valid),
      .abort_rpt_ready  (abort_rpt_ready),
      .abort_rpt        (abort_rpt),
      .declare_cmd_valid(declare_cmd_valid),
      .declare_cmd_ready(declare_cmd_ready),
      .declare_cmd      (declare_cmd),
      .hole_evt_valid   (hole_evt_valid),
      .hole_evt_ready   (hole_evt_ready),
      .hole_evt         (hole_evt),
      .chan_read_valid  (chan_read_valid),
      .chan_read_ready  (chan_read_ready),
      .chan_read_channel(chan_read_channel),
      .chan_read_done   (chan_read_done),
      .chan_read_rsp    (chan_read_rsp),
      .free_valid       (free_valid),
      .free_count       (free_count),
      .page_take        (page_take),
      .keep_write       (keep_write),
      .keep_taken       (keep_taken),
      .keep_page        (keep_page),
      .keep             (keep),
      .link_valid       (link_valid),
      .link             (link),
      .splice_valid     (splice_valid),
      .splice           (splice),
      .defer_push       (defer_push),
      .defer_item       (defer_item),
      .defer_taken      (defer_taken),
      .defer_free       (defer_free),
      .token_push       (token_push),
      .token            (token),
      .token_free       (token_free),
      .item_done_valid  (item_done_valid),
      .item_done        (item_done),
      .stat_inc         (stat_inc)
  );

  // ERRORS AND COVERAGE
  int errors = 0;
  int covered[string];

  function automatic void fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR @%0d: %s", now, what);
  endfunction

  function automatic void cover_rule(input string name);
    if (!covered.exists(name)) covered[name] = 0;
    covered[name]++;
  endfunction

  // MODEL STATE
  typedef struct {
    bit       started;
    bit       confirmed;
    bit       announced;
    bit       prev_valid;
    bit       lone_start;    // only the first start of the session has been decided
    bit       prev_unheld;   // the previous session was replaced before it took hold
    bit       start_line;
    bit       epoch;
    u64       session;
    u64       prev_session;
    u64       prev_end;
    u64       base;
    u64       next;
    u64       high;
    hole_id_t hole_id;
    bit       run_valid;
    u64       run_lo;
    u64       run_hi;
    int       run_first;
    int       run_last;
    int       run_pages;
    int       run_packets;
    ticket_t  ticket;
  } mstate_t;

  mstate_t   ms          [CHANNELS];
  cfg_word_t mcfg        [CHANNELS];
  int        pushed_items[CHANNELS];  // tokens and deferred items the model has pushed

  typedef struct {
    int ch;
    int cycle;
  } done_t;
  done_t done_plan[$];  // item_done pulses, each planned when its item is pushed

  // EXPECTED RESULTS
  typedef struct {
    int        port;
    decision_t d;
  } exp_dec_t;
  typedef struct {
    defer_item_t item;
    bit          taken;
  } exp_defer_t;
  typedef struct {
    keep_t keep;
    int    page;
    bit    taken;
  } exp_keep_t;

  exp_dec_t exp_dec[$];
  hole_evt_t exp_evt[$];
  token_item_t exp_tok[$];
  exp_defer_t exp_def[$];
  exp_keep_t exp_keep[$];
  link_t exp_link[$];
  splice_t exp_splice[$];
  chan_read_rsp_t exp_read[$];
  int exp_takes;  // page takes the model expects and the engine has not made yet
  int stat_exp[int];
  int stat_seen[int];

  // BUFFER MODEL
  int free_list[$];
  int hoard[$];  // pages held back to make the buffer full
  int chain_next[64];
  int packet_pages[64];

  function automatic int free_now();
    return free_list.size();
  endfunction

  // The engine refuses a first page unless more than four stay free, and an ahead page unless
  // more than the reserve do.
  function automatic bit page_any();
    return (free_now() - exp_takes) > NPORTS;
  endfunction

  function automatic bit page_ahead();
    return (free_now() - exp_takes) > int'(RESERVE_PAGES);
  endfunction

  function automatic int pending_at(input int ch, input int issue);
    int done;
    done = 0;
    foreach (done_plan[i]) begin
      if (done_plan[i].ch == ch && done_plan[i].cycle <= issue + S3_AFTER_ISSUE - 1) done++;
    end
    return pushed_items[ch] - done;
  endfunction

  // MODEL RESULT HELPERS
  function automatic hole_evt_t event_of(input int ch, input hole_kind_e kind, input u64 lo,
                                         input u64 hi, input u64 session);
    hole_evt_t e;
    e         = '0;
    e.kind    = kind;
    e.channel = chan_t'(ch);
    e.lo      = lo;
    e.hi      = hi;
    e.session = session;
    return e;
  endfunction

  function automatic void expect_stat(input int ch, input int index);
    int id;
    id = int'(chan_stat(chan_t'(ch), index));
    if (!stat_exp.exists(id)) stat_exp[id] = 0;
    stat_exp[id]++;
  endfunction

  function automatic void expect_port_stat(input int port, input int index);
    int id;
    id = int'(port_stat(port_t'(port), index));
    if (!stat_exp.exists(id)) stat_exp[id] = 0;
    stat_exp[id]++;
  endfunction

  function automatic token_item_t token_of(input int ch, input token_e kind, input u64 first,
                                           input ticket_t ticket, input bit epoch);
    token_item_t t;
    t                   = '0;
    t.ticket            = ticket;
    t.desc.token        = 1'b1;
    t.desc.token_kind   = kind;
    t.desc.channel      = chan_t'(ch);
    t.desc.template_id  = mcfg[ch].template_id;
    t.desc.origin       = ORIGIN_A;
    t.desc.epoch        = epoch;
    t.desc.first_seq    = first;
    t.desc.venue        = mcfg[ch].venue;
    t.desc.key_kind     = mcfg[ch].key_kind;
    t.desc.every_change = mcfg[ch].every_change;
    return t;
  endfunction

  function automatic void expect_token(input int ch, inout mstate_t st, input token_e kind,
                                       input u64 first);
    exp_tok.push_back(token_of(ch, kind, first, st.ticket, 1'b0));
    st.ticket++;
    pushed_items[ch]++;
  endfunction

  function automatic void expect_release(input int ch, inout mstate_t st, input int first_page,
                                         input int packets, input int port);
    exp_defer_t d;
    d.item = '{
        kind: DEFER_RELEASE,
        channel: chan_t'(ch),
        ticket: st.ticket,
        first_page: page_t'(first_page),
        packets: 7'(packets),
        port: port_t'(port)
    };
    d.taken = 1'b0;
    exp_def.push_back(d);
    st.ticket++;
    pushed_items[ch]++;
  endfunction

  function automatic void expect_keep(input int ch, input int page, input bit taken, input bit line,
                                      input tmpl_t tmpl, input u64 first, input int skip,
                                      input int count);
    exp_keep_t k;
    k.keep = '{
        channel: chan_t'(ch),
        origin: line ? ORIGIN_B : ORIGIN_A,
        template_id: tmpl,
        epoch: 1'b0,
        first_seq: first,
        skip: count_t'(skip),
        count: count_t'(count),
        venue: mcfg[ch].venue,
        key_kind: mcfg[ch].key_kind,
        every_change: mcfg[ch].every_change
    };
    k.page = page;
    k.taken = taken;
    exp_keep.push_back(k);
  endfunction

  function automatic void expect_splice(input int first, input int last, input int pages);
    exp_splice.push_back('{first_page: page_t'(first), last_page: page_t'(last),
                         pages: pages_t'(pages)});
  endfunction

  function automatic hole_evt_t announce_of(input int ch, input u64 session, input u64 first);
    hole_evt_t e;
    e             = event_of(ch, HOLE_SESSION, first, first, session);
    e.new_session = session;
    e.new_first   = first;
    return e;
  endfunction

  // Epochs of tokens, keeps and decisions are the state's after the operation, so they are set
  // when the operation's results are queued.
  int tok_mark;
  int keep_mark;

  function automatic void open_marks();
    tok_mark  = exp_tok.size();
    keep_mark = exp_keep.size();
  endfunction

  function automatic void close_marks(input bit epoch);
    for (int i = tok_mark; i < exp_tok.size(); i++) exp_tok[i].desc.epoch = epoch;
    for (int i = keep_mark; i < exp_keep.size(); i++) exp_keep[i].keep.epoch = epoch;
  endfunction

  function automatic string state_text(input int ch);
    return $sformatf(
        "{st%0d cf%0d an%0d ep%0d s%0h next %0d high %0d base %0d run%0d [%0d,%0d) id%0d t%0d}",
        ms[ch].started,
        ms[ch].confirmed,
        ms[ch].announced,
        ms[ch].epoch,
        ms[ch].session,
        ms[ch].next,
        ms[ch].high,
        ms[ch].base,
        ms[ch].run_valid,
        ms[ch].run_lo,
        ms[ch].run_hi,
        ms[ch].hole_id,
        ms[ch].ticket
    );
  endfunction

  // DECLARATION
  // [next, run_lo or high) goes with a gap token and the run follows in one release.
  function automatic void model_declare(input int ch, inout mstate_t st, input bit at_cap,
                                        input hole_id_t now3, input int port);
    hole_evt_t e;
    e = event_of(ch, HOLE_DECLARED, st.next, st.run_valid ? st.run_lo : st.high, st.session);
    e.at_cap = at_cap;
    e.token_sent = 1'b1;
    exp_evt.push_back(e);
    expect_token(ch, st, TOKEN_GAP, st.next);
    expect_stat(ch, STAT_CHAN_GAPS);
    if (at_cap) expect_stat(ch, STAT_CHAN_CAP);
    if (st.run_valid) begin
      expect_release(ch, st, st.run_first, st.run_packets, port);
      st.next      = st.run_hi;
      st.run_valid = 0;
      if (st.high > st.next) begin
        e         = event_of(ch, HOLE_OPEN, st.next, st.high, st.session);
        e.hole_id = now3;
        exp_evt.push_back(e);
        st.hole_id = now3;
      end
    end else begin
      st.next = st.high;
    end
  endfunction

  function automatic bit is_late(input mstate_t st, input hole_id_t now3, input int ch);
    hole_id_t age;
    age = now3 - st.hole_id;
    return (age < 24'h800000) && (int'(age) >= int'(mcfg[ch].wait_window));
  endfunction

  function automatic void model_replace(input int ch, inout mstate_t st, input head_t h,
                                        input bit same, inout decision_t d);
    hole_evt_t e;
    u64        e_seq;
    e_seq         = h.first + u64'(h.count);
    e             = event_of(ch, HOLE_SESSION, st.next, same ? st.next : st.high, st.session);
    e.new_session = h.session;
    e.new_first   = h.first;
    e.prev_valid  = 1'b1;
    e.token_sent  = 1'b1;
    exp_evt.push_back(e);
    expect_token(ch, st, TOKEN_SESSION, st.next);
    d.action   = DECIDE_FORWARD;
    d.end_kind = END_CONFIRM;
    d.ticket   = st.ticket;
    st.ticket++;
    if (st.run_valid) expect_splice(st.run_first, st.run_last, st.run_pages);
    if (!same) begin
      st.prev_valid   = 1;
      st.prev_session = st.session;
      st.prev_end     = st.high;
      st.prev_unheld  = !st.announced;
    end
    st.session    = h.session;
    st.start_line = h.line;
    st.lone_start = 0;
    st.base       = h.first;
    st.next       = e_seq;
    st.high       = e_seq;
    st.confirmed  = 0;
    st.announced  = 1;
    if (!same) st.epoch = !st.epoch;
    st.run_valid = 0;
    expect_stat(ch, STAT_CHAN_PACKETS);
    expect_stat(ch, STAT_CHAN_SESSIONS);
    cover_rule(same ? "head_restart_below_base" : "head_replace_unconfirmed");
  endfunction

  // A packet of the previous session on the line that started the current one, at or below the
  // previous end: the previous session comes back from that end, at the header when it never
  // took hold and at the packet's clean end when it did
  function automatic void model_resume(input int ch, inout mstate_t st, input head_t h,
                                       input bit at_end, input end_req_t r, input int port,
                                       inout decision_t d);
    hole_evt_t e;
    u64        e_seq;
    u64        resume_at;
    bit        stored_drop;
    e_seq         = h.first + u64'(h.count);
    resume_at     = st.prev_end;
    e             = event_of(ch, HOLE_SESSION, st.next, st.high, st.session);
    e.new_session = h.session;
    e.new_first   = resume_at;
    e.prev_valid  = 1'b1;
    e.token_sent  = 1'b1;
    exp_evt.push_back(e);
    expect_token(ch, st, TOKEN_SESSION, st.next);
    if (e_seq > resume_at && at_end) begin
      expect_keep(ch, r.first_page, 0, h.line, h.template_id, resume_at, int'(resume_at - h.first),
                  int'(e_seq - resume_at));
      packet_pages[r.first_page] = r.pages;
      expect_release(ch, st, r.first_page, 1, port);
    end else if (e_seq > resume_at) begin
      d.action    = DECIDE_FORWARD;
      d.ticket    = st.ticket;
      d.first_seq = resume_at;
      d.skip      = count_t'(resume_at - h.first);
      d.count     = count_t'(e_seq - resume_at);
      st.ticket++;
    end
    if (e_seq > resume_at) begin
      expect_stat(ch, STAT_CHAN_PACKETS);
      if (h.first < resume_at) expect_stat(ch, STAT_CHAN_TRIMMED);
    end else begin
      expect_stat(ch, STAT_CHAN_DUPLICATE);
    end
    // A dropped packet goes back with the old run in one splice, linked behind it
    stored_drop = at_end && e_seq <= resume_at && r.pages != 0;
    if (st.run_valid && stored_drop) begin
      exp_link.push_back('{from_page: page_t'(st.run_last), to_page: page_t'(r.first_page)});
      expect_splice(st.run_first, r.last_page, st.run_pages + r.pages);
      cover_rule("end_resume_drop_with_run");
    end else if (st.run_valid) begin
      expect_splice(st.run_first, st.run_last, st.run_pages);
    end else if (stored_drop) begin
      expect_splice(r.first_page, r.last_page, r.pages);
    end
    st.prev_session = st.session;
    st.prev_end     = st.high;
    st.prev_unheld  = !st.announced;
    st.session      = h.session;
    st.start_line   = h.line;
    st.lone_start   = 0;
    st.base         = h.first;
    st.next         = (e_seq > resume_at) ? e_seq : resume_at;
    st.high         = st.next;
    st.confirmed    = 1;
    st.announced    = 1;
    st.epoch        = !st.epoch;
    st.run_valid    = 0;
    expect_stat(ch, STAT_CHAN_SESSIONS);
    cover_rule({at_end ? "end" : "head", e_seq > resume_at ? "_resume" : "_resume_drop"});
  endfunction

  // HEADER
  function automatic void model_head(input int port, input head_t h, input int issue);
    int        ch;
    mstate_t   st;
    decision_t d;
    u64        s;
    u64        e_seq;
    bit        heartbeat;
    bit        current;
    bit        previous;
    bit        line_ok;
    bit        hole;
    hole_id_t  now3;
    cfg_word_t cfg;
    hole_evt_t ev;

    ch = int'(h.channel);
    st = ms[ch];
    cfg = mcfg[ch];
    s = h.first;
    e_seq = h.first + u64'(h.count);
    heartbeat = (h.count == 0);
    current = st.started && h.session == st.session;
    previous = st.prev_valid && h.session == st.prev_session;
    line_ok   = cfg.enable && (cfg.arb_mode == ARB_FIRST || (cfg.arb_mode == ARB_A_ONLY && !h.line) ||
                             (cfg.arb_mode == ARB_B_ONLY && h.line));
    hole = st.high > st.next;
    now3 = hole_id_t'(issue + S3_AFTER_ISSUE);
    open_marks();

    d              = '0;
    d.action       = DECIDE_DROP;
    d.end_kind     = END_NONE;
    d.first_seq    = s;
    d.count        = h.count;
    d.ticket       = st.ticket;
    d.venue        = cfg.venue;
    d.key_kind     = cfg.key_kind;
    d.every_change = cfg.every_change;

    // A header of a start whose first packet ended clean alone makes it take hold
    if (!h.short_packet && line_ok && current && st.confirmed && !st.announced) begin
      exp_evt.push_back(announce_of(ch, st.session, st.base));
      st.announced = 1;
      expect_stat(ch, STAT_CHAN_SESSIONS);
      cover_rule("head_start_takes_hold");
    end
    if (!h.short_packet && line_ok && current) st.lone_start = 0;

    if (h.short_packet) begin
      expect_stat(ch, STAT_CHAN_MALFORMED);
      cover_rule("head_short");
    end else if (!line_ok) begin
      expect_stat(ch, STAT_CHAN_DISABLED);
      expect_port_stat(port, STAT_PORT_DISABLED);
      cover_rule("head_disabled");
    end else if (!st.started) begin
      if (!heartbeat) begin
        d.action   = DECIDE_FORWARD;
        d.end_kind = END_CONFIRM;
        d.ticket   = st.ticket;
        st.ticket++;
        st.started    = 1;
        st.lone_start = 1;
        st.confirmed  = 0;
        st.announced  = 0;
        st.start_line = h.line;
        st.session    = h.session;
        st.base       = s;
        st.next       = e_seq;
        st.high       = e_seq;
        st.run_valid  = 0;
        expect_stat(ch, STAT_CHAN_PACKETS);
        cover_rule("head_first_start");
      end else begin
        d.end_kind = END_PROVISIONAL;
        cover_rule("head_heartbeat_no_session");
      end
    end else if (previous && st.prev_unheld && h.line == st.start_line && !heartbeat &&
                 s <= st.prev_end) begin
      model_resume(ch, st, h, 0, '0, port, d);
    end else if (previous && h.line == st.start_line && !heartbeat && s <= st.prev_end) begin
      d.end_kind = END_PROVISIONAL;
      if (page_any()) begin
        d.action = DECIDE_STORE;
        exp_takes++;
        cover_rule("head_resume_held_stored");
      end else begin
        cover_rule("head_resume_held_no_page");
      end
    end else if (previous) begin
      d.end_kind = (e_seq > st.prev_end) ? END_PREV_TAIL : END_NONE;
      if (!heartbeat) expect_stat(ch, STAT_CHAN_DUPLICATE);
      cover_rule(e_seq > st.prev_end ? "head_previous_tail" : "head_previous");
    end else if (!current) begin
      if (!st.confirmed && !heartbeat) begin
        model_replace(ch, st, h, 0, d);
      end else if (!heartbeat && page_any()) begin
        d.action   = DECIDE_STORE;
        d.end_kind = END_PROVISIONAL;
        exp_takes++;
        cover_rule("head_session_change_stored");
      end else begin
        d.end_kind = END_PROVISIONAL;
        cover_rule(heartbeat ? "head_session_change_heartbeat" : "head_session_change_no_page");
      end
    end else if (!st.confirmed && !heartbeat && st.base >= 64'h8000_0000 &&
                 e_seq <= st.base - 64'h8000_0000) begin
      model_replace(ch, st, h, 1, d);
    end else if (e_seq <= st.next) begin
      if (!heartbeat) expect_stat(ch, STAT_CHAN_DUPLICATE);
      cover_rule("head_duplicate");
    end else if (s <= st.next) begin
      if (hole && is_late(st, now3, ch)) begin
        d.action = DECIDE_RETRY;
        model_declare(ch, st, 0, now3, port);
        cover_rule("head_late_fill_retry");
      end else if (pending_at(ch, issue) > 0 && !page_any()) begin
        expect_stat(ch, STAT_CHAN_BUFFER_FULL);
        if (e_seq > st.high) st.high = e_seq;
        if (!hole) begin
          ev         = event_of(ch, HOLE_OPEN, st.next, e_seq, st.session);
          ev.hole_id = now3;
          exp_evt.push_back(ev);
          st.hole_id = now3;
        end
        cover_rule("head_behind_buffer_full");
      end else begin
        bit reached;
        u64 k;
        reached     = st.run_valid && e_seq >= st.run_lo;
        k           = reached ? st.run_lo : e_seq;
        d.first_seq = st.next;
        d.skip      = count_t'(st.next - s);
        d.count     = count_t'(k - st.next);
        d.ticket    = st.ticket;
        if (pending_at(ch, issue) > 0) begin
          exp_defer_t pk;
          d.action = DECIDE_STORE;
          d.behind = 1;
          exp_takes++;
          expect_keep(ch, 0, 1, h.line, h.template_id, st.next, int'(st.next - s),
                      int'(k - st.next));
          pk.item = '{
              kind: DEFER_PACKET,
              channel: chan_t'(ch),
              ticket: st.ticket,
              first_page: '0,
              packets: 7'd1,
              port: port_t'(port)
          };
          pk.taken = 1;
          exp_def.push_back(pk);
          pushed_items[ch]++;
          cover_rule("head_stored_behind");
        end else begin
          d.action   = DECIDE_FORWARD;
          d.end_kind = st.confirmed ? END_NONE : END_CONFIRM;
          cover_rule(st.confirmed ? "head_forward" : "head_forward_unconfirmed");
        end
        st.ticket++;
        expect_stat(ch, STAT_CHAN_PACKETS);
        if (s < st.next || k < e_seq) begin
          expect_stat(ch, STAT_CHAN_TRIMMED);
          cover_rule("head_trimmed");
        end
        if (reached) begin
          if (e_seq > st.high) st.high = e_seq;
          exp_evt.push_back(event_of(ch, HOLE_FILLED, st.next, st.run_lo, st.session));
          expect_release(ch, st, st.run_first, st.run_packets, port);
          st.next      = st.run_hi;
          st.run_valid = 0;
          if (st.high > st.next) begin
            ev         = event_of(ch, HOLE_OPEN, st.next, st.high, st.session);
            ev.hole_id = now3;
            exp_evt.push_back(ev);
            st.hole_id = now3;
            cover_rule("head_fill_reopens");
          end
          cover_rule("head_fill_reaches_run");
        end else begin
          if (e_seq >= st.high) begin
            if (hole) begin
              exp_evt.push_back(event_of(ch, HOLE_FILLED, st.next, st.high, st.session));
              cover_rule("head_fill_closes");
            end
            st.high = e_seq;
          end else if (hole) begin
            cover_rule("head_fill_partial");
          end
          st.next = e_seq;
        end
      end
    end else if (heartbeat) begin
      d.end_kind = END_PROVISIONAL;
      cover_rule("head_heartbeat_ahead");
    end else if (st.run_valid && s >= st.run_lo && e_seq <= st.run_hi) begin
      expect_stat(ch, STAT_CHAN_DUPLICATE);
      cover_rule("head_copy_of_run");
    end else begin
      bit keepable;
      keepable = !hole || !st.run_valid || (s >= st.run_lo && s <= st.run_hi && e_seq > st.run_hi);
      d.end_kind = END_PROVISIONAL;
      if (page_ahead()) begin
        d.action = DECIDE_STORE;
        exp_takes++;
        cover_rule(keepable ? "head_ahead_stored" : "head_ahead_stored_inside_hole");
      end else begin
        cover_rule("head_ahead_reserve");
      end
    end

    d.epoch = st.epoch;
    close_marks(st.epoch);
    exp_dec.push_back('{port: port, d: d});
    ms[ch] = st;
  endfunction

  // PACKET END
  function automatic void model_end(input int port, input end_req_t r, input int issue);
    int        ch;
    mstate_t   st;
    head_t     h;
    u64        s;
    u64        e_seq;
    bit        heartbeat;
    bit        current;
    bit        previous;
    bit        resumes;
    bit        hole;
    hole_id_t  now3;
    hole_evt_t ev;
    decision_t unused;

    h         = r.head;
    ch        = int'(h.channel);
    st        = ms[ch];
    s         = h.first;
    e_seq     = h.first + u64'(h.count);
    heartbeat = (h.count == 0);
    current   = st.started && h.session == st.session;
    previous  = st.prev_valid && h.session == st.prev_session;
    resumes   = st.started && previous && h.line == st.start_line && s <= st.prev_end;
    hole      = st.high > st.next;
    now3      = hole_id_t'(issue + S3_AFTER_ISSUE);
    unused    = '0;
    open_marks();

    if (r.kind == END_CONFIRM) begin
      if (!r.aborted && current) begin
        st.confirmed = 1;
        // A first packet that ends clean alone waits for its split report or the next header
        if (!st.announced && st.lone_start && !hole) begin
          cover_rule("end_confirm_holds");
        end else if (!st.announced) begin
          exp_evt.push_back(announce_of(ch, st.session, st.base));
          st.announced = 1;
          expect_stat(ch, STAT_CHAN_SESSIONS);
          cover_rule("end_confirm_announces");
        end
        cover_rule("end_confirm");
      end
    end else if (r.kind == END_PREV_TAIL) begin
      if (!r.aborted && previous && e_seq > st.prev_end) begin
        ev             = event_of(ch, HOLE_SESSION, st.prev_end, e_seq, st.prev_session);
        ev.new_session = st.session;
        exp_evt.push_back(ev);
        st.prev_end = e_seq;
        cover_rule("end_previous_tail");
      end
    end else if (r.aborted) begin
      if (r.pages != 0) expect_splice(r.first_page, r.last_page, r.pages);
      cover_rule("end_provisional_aborted");
    end else if (heartbeat) begin
      if (!st.started) begin
        model_start(ch, st, h, r, 0, port);
        cover_rule("end_heartbeat_starts");
      end else if (previous) begin
        model_old_tail(ch, st, e_seq);
        cover_rule("end_heartbeat_previous");
      end else if (!current) begin
        model_change(ch, st, h, r, 0, port);
        cover_rule("end_heartbeat_session_change");
      end else if (s > st.next) begin
        if (st.confirmed && !st.announced) begin
          exp_evt.push_back(announce_of(ch, st.session, st.base));
          st.announced = 1;
          expect_stat(ch, STAT_CHAN_SESSIONS);
          cover_rule("end_heartbeat_hole_takes_hold");
        end
        if (s > st.high) st.high = s;
        if (!hole) begin
          ev         = event_of(ch, HOLE_OPEN, st.next, s, st.session);
          ev.hole_id = now3;
          exp_evt.push_back(ev);
          st.hole_id = now3;
        end
        cover_rule("end_heartbeat_reveals_hole");
      end
    end else if ((r.no_page || r.pages == 0) && resumes && e_seq <= st.prev_end) begin
      model_resume(ch, st, h, 1, r, port, unused);
      cover_rule("end_resume_no_page");
    end else if (r.no_page || r.pages == 0) begin
      if (r.pages != 0) expect_splice(r.first_page, r.last_page, r.pages);
      if (current) begin
        bit keepable;
        keepable = !hole || !st.run_valid ||
            (s >= st.run_lo && s <= st.run_hi && e_seq > st.run_hi);
        if (e_seq <= st.next) begin
          expect_stat(ch, STAT_CHAN_DUPLICATE);
          cover_rule("end_no_page_duplicate");
        end else if (r.no_page || s <= st.next || keepable) begin
          expect_stat(ch, STAT_CHAN_BUFFER_FULL);
          cover_rule(s <= st.next ? "end_no_page_fill" : "end_buffer_full");
        end else begin
          cover_rule("end_dropped_raises_high");
        end
        model_raise(ch, st, e_seq, 1, now3);
      end else if (!previous) begin
        expect_stat(ch, STAT_CHAN_BUFFER_FULL);
        cover_rule("end_no_page_other_session");
      end else begin
        // A resume that would keep part of the packet has nothing to release
        if (resumes) begin
          expect_stat(ch, STAT_CHAN_BUFFER_FULL);
          cover_rule("end_resume_buffer_full");
        end
        model_old_tail(ch, st, e_seq);
      end
    end else if (!st.started) begin
      model_start(ch, st, h, r, 1, port);
      cover_rule("end_starts_session");
    end else if (resumes) begin
      model_resume(ch, st, h, 1, r, port, unused);
    end else if (previous) begin
      expect_splice(r.first_page, r.last_page, r.pages);
      expect_stat(ch, STAT_CHAN_DUPLICATE);
      model_old_tail(ch, st, e_seq);
      cover_rule("end_previous_session");
    end else if (!current) begin
      model_change(ch, st, h, r, 1, port);
      cover_rule("end_session_change");
    end else if (s <= st.next && e_seq > st.next && hole && is_late(st, now3, ch)) begin
      // A late fill declares the hole, then the packet is spliced back and raises high
      expect_splice(r.first_page, r.last_page, r.pages);
      if (st.run_valid && e_seq > st.high) st.high = e_seq;
      model_declare(ch, st, 0, now3, port);
      model_raise(ch, st, e_seq, 1, now3);
      cover_rule(st.high > st.next ? "end_late_fill_reopens" : "end_late_fill_declared");
    end else if (s <= st.next && e_seq > st.next) begin
      bit reached;
      u64 k;
      reached = st.run_valid && e_seq >= st.run_lo;
      k       = reached ? st.run_lo : e_seq;
      expect_keep(ch, r.first_page, 0, h.line, h.template_id, st.next, int'(st.next - s),
                  int'(k - st.next));
      packet_pages[r.first_page] = r.pages;
      expect_release(ch, st, r.first_page, 1, port);
      expect_stat(ch, STAT_CHAN_PACKETS);
      if (s < st.next || k < e_seq) begin
        expect_stat(ch, STAT_CHAN_TRIMMED);
        cover_rule("end_fill_trimmed");
      end
      if (reached) begin
        if (e_seq > st.high) st.high = e_seq;
        exp_evt.push_back(event_of(ch, HOLE_FILLED, st.next, st.run_lo, st.session));
        expect_release(ch, st, st.run_first, st.run_packets, port);
        st.next      = st.run_hi;
        st.run_valid = 0;
        if (st.high > st.next) begin
          ev         = event_of(ch, HOLE_OPEN, st.next, st.high, st.session);
          ev.hole_id = now3;
          exp_evt.push_back(ev);
          st.hole_id = now3;
          cover_rule("end_fill_reopens");
        end
        cover_rule("end_fill_reaches_run");
      end else begin
        if (e_seq >= st.high) begin
          if (hole) begin
            exp_evt.push_back(event_of(ch, HOLE_FILLED, st.next, st.high, st.session));
            cover_rule("end_fill_closes");
          end
          st.high = e_seq;
        end else begin
          cover_rule("end_fill_partial");
        end
        st.next = e_seq;
      end
      cover_rule("end_fill");
    end else if (s <= st.next) begin
      expect_splice(r.first_page, r.last_page, r.pages);
      if (e_seq <= st.next) expect_stat(ch, STAT_CHAN_DUPLICATE);
      model_raise(ch, st, e_seq, 1, now3);
      cover_rule("end_overtaken");
    end else if ((s - st.next) >= 64'h8000_0000 && !st.run_valid) begin
      ev            = event_of(ch, HOLE_DECLARED, st.next, s, st.session);
      ev.token_sent = 1'b1;
      exp_evt.push_back(ev);
      expect_token(ch, st, TOKEN_GAP, st.next);
      expect_stat(ch, STAT_CHAN_GAPS);
      model_release_packet(ch, st, h, r, port);
      st.next = e_seq;
      if (e_seq >= st.high) begin
        st.high = e_seq;
      end else begin
        ev         = event_of(ch, HOLE_OPEN, e_seq, st.high, st.session);
        ev.hole_id = now3;
        exp_evt.push_back(ev);
        st.hole_id = now3;
      end
      cover_rule("end_far_declared");
    end else if (!hole || !st.run_valid) begin
      bit was_hole;
      was_hole       = hole;
      st.run_valid   = 1;
      st.run_lo      = s;
      st.run_hi      = e_seq;
      st.run_first   = r.first_page;
      st.run_last    = r.last_page;
      st.run_pages   = r.pages;
      st.run_packets = 1;
      expect_keep(ch, r.first_page, 0, h.line, h.template_id, s, 0, h.count);
      expect_stat(ch, STAT_CHAN_PACKETS);
      packet_pages[r.first_page] = r.pages;
      if (e_seq > st.high) st.high = e_seq;
      if (r.pages >= cap_of(ch)) begin
        model_declare(ch, st, 1, now3, port);
        cover_rule("end_new_run_at_cap");
      end else if (!was_hole) begin
        ev         = event_of(ch, HOLE_OPEN, st.next, s, st.session);
        ev.hole_id = now3;
        exp_evt.push_back(ev);
        st.hole_id = now3;
        cover_rule("end_opens_hole");
      end else begin
        cover_rule("end_run_in_open_hole");
      end
    end else if (s >= st.run_lo && s <= st.run_hi && e_seq > st.run_hi) begin
      int skip;
      skip = int'(st.run_hi - s);
      exp_link.push_back('{from_page: page_t'(st.run_last), to_page: page_t'(r.first_page)});
      expect_keep(ch, r.first_page, 0, h.line, h.template_id, st.run_hi, skip,
                  int'(e_seq - st.run_hi));
      expect_stat(ch, STAT_CHAN_PACKETS);
      if (skip != 0) begin
        expect_stat(ch, STAT_CHAN_TRIMMED);
        cover_rule("end_append_trimmed");
      end
      packet_pages[r.first_page] = r.pages;
      st.run_hi                  = e_seq;
      st.run_last                = r.last_page;
      st.run_pages               = st.run_pages + r.pages;
      st.run_packets             = st.run_packets + 1;
      if (e_seq > st.high) st.high = e_seq;
      if (st.run_pages >= cap_of(ch)) begin
        model_declare(ch, st, 1, now3, port);
        cover_rule("end_append_at_cap");
      end
      cover_rule("end_append");
    end else begin
      expect_splice(r.first_page, r.last_page, r.pages);
      if (s >= st.run_lo && e_seq <= st.run_hi) expect_stat(ch, STAT_CHAN_DUPLICATE);
      if (e_seq > st.high) st.high = e_seq;
      cover_rule("end_inside_hole");
    end

    close_marks(st.epoch);
    ms[ch] = st;
  endfunction

  // A clean packet of the previous session past its reported end moves the end up
  function automatic void model_old_tail(input int ch, inout mstate_t st, input u64 e_seq);
    hole_evt_t ev;
    if (e_seq > st.prev_end) begin
      ev             = event_of(ch, HOLE_SESSION, st.prev_end, e_seq, st.prev_session);
      ev.new_session = st.session;
      exp_evt.push_back(ev);
      st.prev_end = e_seq;
      cover_rule("end_provisional_old_tail");
    end
  endfunction

  function automatic int cap_of(input int ch);
    return (mcfg[ch].ahead_cap > 16'(AHEAD_SHARE)) ? int'(AHEAD_SHARE) : int'(mcfg[ch].ahead_cap);
  endfunction

  function automatic void model_raise(input int ch, inout mstate_t st, input u64 e_seq,
                                      input bit open, input hole_id_t now3);
    hole_evt_t ev;
    bit        hole;
    hole = st.high > st.next;
    if (e_seq > st.high) st.high = e_seq;
    if (open && !hole && e_seq > st.next) begin
      ev         = event_of(ch, HOLE_OPEN, st.next, e_seq, st.session);
      ev.hole_id = now3;
      exp_evt.push_back(ev);
      st.hole_id = now3;
    end
  endfunction

  function automatic void model_release_packet(input int ch, inout mstate_t st, input head_t h,
                                               input end_req_t r, input int port);
    expect_keep(ch, r.first_page, 0, h.line, h.template_id, h.first, 0, h.count);
    packet_pages[r.first_page] = r.pages;
    expect_release(ch, st, r.first_page, 1, port);
    expect_stat(ch, STAT_CHAN_PACKETS);
  endfunction

  // The channel takes the packet's session, confirmed and announced
  function automatic void model_enter_session(input int ch, inout mstate_t st, input head_t h);
    st.started    = 1;
    st.confirmed  = 1;
    st.announced  = 1;
    st.start_line = h.line;
    st.session    = h.session;
    st.base       = h.first;
    st.next       = h.first + u64'(h.count);
    st.high       = st.next;
    st.run_valid  = 0;
    expect_stat(ch, STAT_CHAN_SESSIONS);
  endfunction

  function automatic void model_start(input int ch, inout mstate_t st, input head_t h,
                                      input end_req_t r, input bit with_packet, input int port);
    exp_evt.push_back(announce_of(ch, h.session, h.first));
    if (with_packet) model_release_packet(ch, st, h, r, port);
    model_enter_session(ch, st, h);
  endfunction

  function automatic void model_change(input int ch, inout mstate_t st, input head_t h,
                                       input end_req_t r, input bit with_packet, input int port);
    hole_evt_t ev;
    ev             = event_of(ch, HOLE_SESSION, st.next, st.high, st.session);
    ev.new_session = h.session;
    ev.new_first   = h.first;
    ev.prev_valid  = 1'b1;
    ev.token_sent  = 1'b1;
    exp_evt.push_back(ev);
    expect_token(ch, st, TOKEN_SESSION, st.next);
    if (st.run_valid) expect_splice(st.run_first, st.run_last, st.run_pages);
    st.prev_valid   = 1;
    st.prev_session = st.session;
    st.prev_end     = st.high;
    st.prev_unheld  = !st.announced;
    st.epoch        = !st.epoch;
    if (with_packet) model_release_packet(ch, st, h, r, port);
    model_enter_session(ch, st, h);
  endfunction

  // SPLIT REPORT
  function automatic void model_report(input abort_rpt_t r, input int issue);
    int        ch;
    mstate_t   st;
    hole_evt_t ev;
    hole_id_t  now3;
    bit        token;
    ch   = int'(r.channel);
    st   = ms[ch];
    now3 = hole_id_t'(issue + S3_AFTER_ISSUE);
    open_marks();
    if (r.malformed) expect_stat(ch, STAT_CHAN_MALFORMED);
    if (r.replay) begin
      ev               = event_of(ch, HOLE_REPLAY, r.first_missing, r.packet_end, st.session);
      ev.delivered_any = r.delivered_any;
      exp_evt.push_back(ev);
      cover_rule("report_replay");
    end else if (r.epoch != st.epoch) begin
      ev = event_of(ch, HOLE_ABORT, r.first_missing, r.packet_end, st.prev_session);
      ev.delivered_any = r.delivered_any;
      ev.declared_now = 1'b1;
      exp_evt.push_back(ev);
      if (r.delivered_any) expect_stat(ch, STAT_CHAN_ABORTS);
      cover_rule("report_old_session");
    end else if (st.started && !st.announced && st.lone_start && !r.delivered_any &&
                 r.first_missing == st.base && r.packet_end == st.next &&
                 r.packet_end == st.high) begin
      st.started   = 0;
      st.confirmed = 0;
      cover_rule("report_undo_first_start");
    end else if (r.packet_end > st.next) begin
      if (r.delivered_any) begin
        ev = event_of(ch, HOLE_ABORT, r.first_missing, r.first_missing, st.session);
        ev.delivered_any = 1'b1;
        ev.token_sent = 1'b1;
        exp_evt.push_back(ev);
        expect_token(ch, st, TOKEN_ABORT, r.first_missing);
        expect_stat(ch, STAT_CHAN_ABORTS);
      end
      cover_rule(r.delivered_any ? "report_ahead_delivered" : "report_ahead");
    end else begin
      if (st.started && !st.confirmed && !st.announced && !r.delivered_any &&
          r.first_missing == st.base && r.packet_end == st.next && r.packet_end == st.high) begin
        cover_rule("report_start_kept");
      end
      if (st.started && !st.announced) begin
        exp_evt.push_back(announce_of(ch, st.session, st.base));
        st.announced = 1;
        expect_stat(ch, STAT_CHAN_SESSIONS);
        cover_rule("report_announces");
      end
      ev = event_of(ch, HOLE_ABORT, r.first_missing, r.packet_end, st.session);
      ev.delivered_any = r.delivered_any;
      token = r.delivered_any || (r.packet_end != st.next);
      if (r.packet_end == st.next) begin
        st.next = r.first_missing;
        if (r.first_missing != r.packet_end) begin
          ev.hole_id = now3;
          st.hole_id = now3;
        end
        cover_rule(r.delivered_any ? "report_reopen_delivered" : "report_reopen");
      end else begin
        ev.declared_now = 1'b1;
        expect_stat(ch, STAT_CHAN_GAPS);
        cover_rule(r.delivered_any ? "report_declared_delivered" : "report_declared");
      end
      ev.token_sent = token;
      exp_evt.push_back(ev);
      if (token) expect_token(ch, st, r.delivered_any ? TOKEN_ABORT : TOKEN_GAP, r.first_missing);
      if (r.delivered_any) expect_stat(ch, STAT_CHAN_ABORTS);
    end
    close_marks(st.epoch);
    ms[ch] = st;
  endfunction

  // DECLARE AND READ
  function automatic void model_declare_cmd(input declare_cmd_t c, input int issue);
    int      ch;
    mstate_t st;
    ch = int'(c.channel);
    st = ms[ch];
    open_marks();
    if (st.high > st.next && c.hole_id == st.hole_id) begin
      model_declare(ch, st, 0, hole_id_t'(issue + S3_AFTER_ISSUE), 0);
      cover_rule("declare");
    end else begin
      exp_evt.push_back(event_of(ch, HOLE_NONE, st.next, st.next, st.session));
      cover_rule("declare_none");
    end
    close_marks(st.epoch);
    ms[ch] = st;
  endfunction

  function automatic void model_read(input int ch);
    chan_read_rsp_t r;
    r.next         = ms[ch].next;
    r.started      = ms[ch].started;
    r.hole         = ms[ch].high > ms[ch].next;
    r.ahead_pages  = ms[ch].run_valid ? 8'(ms[ch].run_pages) : 8'd0;
    r.buffer_pages = r.ahead_pages;
    exp_read.push_back(r);
  endfunction

  function automatic string event_text(input hole_evt_t e);
    return $sformatf(
        "%s ch%0d [%0d,%0d) s%0h id%0d ns%0h nf%0d pv%0d cap%0d tok%0d del%0d now%0d",
        e.kind.name(),
        e.channel,
        e.lo,
        e.hi,
        e.session,
        e.hole_id,
        e.new_session,
        e.new_first,
        e.prev_valid,
        e.at_cap,
        e.token_sent,
        e.delivered_any,
        e.declared_now
    );
  endfunction

  // The fields of a hole event that hfh_gap reads for its kind
  function automatic hole_evt_t event_fields(input hole_evt_t e);
    hole_evt_t m;
    m         = '0;
    m.kind    = e.kind;
    m.channel = e.channel;
    m.lo      = e.lo;
    m.hi      = e.hi;
    m.session = e.session;
    unique case (e.kind)
      HOLE_OPEN: m.hole_id = e.hole_id;
      HOLE_DECLARED: begin
        m.at_cap     = e.at_cap;
        m.token_sent = e.token_sent;
      end
      HOLE_ABORT: begin
        m.declared_now  = e.declared_now;
        m.token_sent    = e.token_sent;
        m.delivered_any = e.delivered_any;
        if (!e.declared_now && e.lo != e.hi) m.hole_id = e.hole_id;
      end
      HOLE_SESSION: begin
        m.new_session = e.new_session;
        m.token_sent  = e.token_sent;
        if (e.token_sent) begin
          m.new_first  = e.new_first;
          m.prev_valid = e.prev_valid;
        end
      end
      // hfh_gap reads no session from these, and a channel without one has none to give
      HOLE_REPLAY: begin
        m.delivered_any = e.delivered_any;
        m.session       = '0;
      end
      HOLE_NONE: m.session = '0;
      default: begin
      end
    endcase
    return m;
  endfunction

  // STIMULUS
  typedef struct {
    int ch;
    bit line;
    u64 s;
    int count;
    u64 session;
    bit short_packet;
    bit aborted;  // abort mark on the last word
    bit no_page;  // the store writer is refused a page
    int pages;  // pages of a stored packet
    int body;  // cycles from the decision to the last word
    bit report;  // hfh_split reports the packet cut short
    int delivered;  // messages delivered before the cut
    bit malformed;
    int at;  // cycle before which the port does not raise the header
  } pkt_t;

  typedef enum {
    PORT_IDLE,
    PORT_HEAD,
    PORT_WAIT,
    PORT_BODY,
    PORT_END
  } port_state_e;

  typedef struct {
    end_req_t r;
    int       due;
  } timed_end_t;

  typedef struct {
    abort_rpt_t r;
    int         due;
  } timed_report_t;

  pkt_t port_q[NPORTS][$];
  port_state_e port_state[NPORTS];
  pkt_t port_pkt[NPORTS];
  decision_t port_dec[NPORTS];
  page_t port_page[NPORTS];  // a store's first page, the free list head at its decision
  int port_left[NPORTS];
  timed_end_t writer_q[NPORTS][$];
  timed_report_t report_q[$];
  declare_cmd_t declare_q[$];
  int read_q[$];
  // Taken by the engine's input registers and not yet issued
  abort_rpt_t report_in[$];
  declare_cmd_t declare_in[$];
  int read_in[$];
  hole_id_t last_hole_id[CHANNELS];
  int decisions_seen[NPORTS];
  decide_e last_action[NPORTS];
  int token_queue;  // tokens in the merge's queue
  int defer_queue;  // items in the deferred queue
  int last_done;  // cycle of the latest planned item_done
  bit event_stall;  // hold hole events back
  bit random_ready;
  int item_delay;  // extra cycles before the merge sends an item
  int since_reset;  // cycles since reset ended
  int last_issue[CHANNELS];
  bit trace;
  // Headers and ends are issued a cycle before their ready, which leaves a flop
  logic [NPORTS-1:0] head_issued;
  logic [NPORTS-1:0] end_issued;
  logic [NPORTS-1:0] store_end_issued;
  bit taken_before[NPORTS];
  int store_shown;  // the writer whose end is shown, -1 for none
  bit report_issued;  // the engine issues a report, declaration or read this cycle
  bit declare_issued;
  bit read_issued;

  function automatic head_t head_of(input pkt_t p);
    head_t h;
    h              = '0;
    h.channel      = chan_t'(p.ch);
    h.line         = p.line;
    h.template_id  = tmpl_t'(p.ch % 8);
    h.short_packet = p.short_packet;
    h.first        = p.s;
    h.count        = count_t'(p.count);
    h.session      = p.session;
    return h;
  endfunction

  function automatic pkt_t packet(input int ch, input bit line, input u64 s, input int count,
                                  input u64 session);
    pkt_t p;
    p         = '{default: 0};
    p.ch      = ch;
    p.line    = line;
    p.s       = s;
    p.count   = count;
    p.session = session;
    p.pages   = 1;
    p.body    = 3;
    return p;
  endfunction

  task automatic send(input int port, input pkt_t p);
    port_q[port].push_back(p);
  endtask

  // The port's packet after its decision: ends, store-writer ends and split reports
  function automatic void packet_done(input int port);
    pkt_t      p;
    decision_t d;
    end_req_t  r;
    p = port_pkt[port];
    d = port_dec[port];
    r = '0;
    r.head = head_of(p);
    r.aborted = p.aborted;
    if (p.report && (d.action == DECIDE_FORWARD || (d.action == DECIDE_STORE && d.behind))) begin
      abort_rpt_t a;
      int         delivered;
      a               = '0;
      a.channel       = chan_t'(p.ch);
      delivered       = (p.delivered > int'(d.count)) ? int'(d.count) : p.delivered;
      a.first_missing = d.first_seq + u64'(delivered);
      a.packet_end    = d.first_seq + u64'(d.count);
      a.delivered_any = (delivered != 0);
      a.malformed     = p.malformed;
      a.epoch         = d.epoch;
      report_q.push_back('{r: a, due: now + 6});
    end
    if (d.action == DECIDE_STORE && !d.behind) begin
      int last;
      last = int'(port_page[port]);
      for (int i = 1; i < p.pages; i++) begin
        int extra;
        extra = free_list.pop_front();
        chain_next[last] = extra;
        last = extra;
      end
      r.kind       = END_PROVISIONAL;
      r.first_page = port_page[port];
      r.last_page  = page_t'(last);
      r.pages      = pages_t'(p.pages);
      r.no_page    = p.no_page;
      writer_q[port].push_back('{r: r, due: now + 2});
    end
    if (d.end_kind == END_CONFIRM || d.end_kind == END_PREV_TAIL ||
        (d.end_kind == END_PROVISIONAL && d.action == DECIDE_DROP)) begin
      r.kind = d.end_kind;
      end_req[port] = r;
      port_state[port] = PORT_END;
    end else begin
      port_state[port] = PORT_IDLE;
    end
  endfunction

  // PAGE CHAINS
  // A run is one chain of packets, each of packet_pages pages.
  function automatic void free_chain(input int first, input int pages);
    int page;
    page = first;
    for (int i = 0; i < pages; i++) begin
      free_list.push_back(page);
      page = chain_next[page];
    end
  endfunction

  function automatic void free_run(input int first, input int packets);
    int page;
    page = first;
    for (int i = 0; i < packets; i++) begin
      int pages;
      int next_packet;
      pages = packet_pages[page];
      for (int j = 0; j < pages; j++) begin
        next_packet = chain_next[page];
        free_list.push_back(page);
        page = next_packet;
      end
    end
  endfunction

  typedef struct {
    int          ch;
    int          due;
    bit          deferred;
    defer_item_t item;
  } merge_item_t;
  merge_item_t merge_items[$];

  function automatic void merge_push(input int ch, input bit deferred, input defer_item_t item);
    int due;
    due = now + DONE_DELAY + item_delay + ($urandom % 6);
    if (due <= last_done) due = last_done + 1;
    last_done = due;
    merge_items.push_back('{ch: ch, due: due, deferred: deferred, item: item});
    done_plan.push_back('{ch: ch, cycle: due});
    if (deferred) defer_queue++;
    else token_queue++;
  endfunction

  // DRIVER AND MONITOR
  // Inputs are driven just after the falling edge and sampled, with the engine's answers, one
  // unit later, which is what the next rising edge takes.
  always @(negedge clk) begin
    if (!rst_n) begin
      since_reset       = 0;
      taken_before      = '{default: 0};
      store_shown       = -1;
      head_valid        = '0;
      end_valid         = '0;
      store_end_valid   = '0;
      abort_rpt_valid   = 1'b0;
      declare_cmd_valid = 1'b0;
      chan_read_valid   = 1'b0;
      item_done_valid   = 1'b0;
      hole_evt_ready    = 1'b0;
    end else begin
      // DRIVE
      for (int p = 0; p < NPORTS; p++) begin
        if (port_state[p] == PORT_IDLE && port_q[p].size() != 0 && port_q[p][0].at <= int'(now)) begin
          port_pkt[p]   = port_q[p].pop_front();
          port_state[p] = PORT_HEAD;
        end
        head_valid[p] = (port_state[p] == PORT_HEAD);
        if (port_state[p] == PORT_HEAD) head[p] = head_of(port_pkt[p]);
        end_valid[p] = (port_state[p] == PORT_END);
      end
      // The buffer shows one store end at a time, like the buffer in the unit
      if (store_shown < 0) begin
        for (int p = NPORTS - 1; p >= 0; p--) begin
          if (writer_q[p].size() != 0 && writer_q[p][0].due <= now) store_shown = p;
        end
      end
      store_end_valid = '0;
      if (store_shown >= 0) begin
        store_end_valid[store_shown] = 1'b1;
        store_end = writer_q[store_shown][0].r;
      end
      abort_rpt_valid = (report_q.size() != 0) && (report_q[0].due <= now);
      if (report_q.size() != 0) abort_rpt = report_q[0].r;
      declare_cmd_valid = (declare_q.size() != 0);
      if (declare_q.size() != 0) declare_cmd = declare_q[0];
      chan_read_valid = (read_q.size() != 0);
      if (read_q.size() != 0) chan_read_channel = chan_t'(read_q[0]);
      hole_evt_ready  = !event_stall && (!random_ready || ($urandom % 4 != 0));
      item_done_valid = 1'b0;
      foreach (merge_items[i]) begin
        if (merge_items[i].due == now) begin
          item_done_valid   = 1'b1;
          item_done.channel = chan_t'(merge_items[i].ch);
        end
      end
      free_valid = (free_list.size() != 0);
      free_page  = (free_list.size() != 0) ? page_t'(free_list[0]) : '0;
      free_count = pages_t'(free_list.size());
      token_free = TOKEN_FREE_W'(int'(TOKEN_DEPTH) - token_queue);
      defer_free = DEFER_FREE_W'(int'(DEFER_DEPTH) - defer_queue);

      #1;

      // Reports, declarations and reads are issued from the engine's input registers, so the
      // model follows the issue inside the engine rather than the handshake
      if (abort_rpt_valid && abort_rpt_ready) report_in.push_back(report_q.pop_front().r);
      if (declare_cmd_valid && declare_cmd_ready) declare_in.push_back(declare_q.pop_front());
      if (chan_read_valid && chan_read_ready) read_in.push_back(read_q.pop_front());
      head_issued      = u_dut.u_issue.head_taken;
      end_issued       = u_dut.u_issue.end_taken;
      store_end_issued = u_dut.u_issue.store_end_taken;
      report_issued  = u_dut.u_issue.report_take;
      declare_issued = u_dut.u_issue.declare_take;
      read_issued    = u_dut.u_issue.read_take;
      if (report_issued && !(abort_rpt_valid && abort_rpt_ready)) cover_rule("report_held");
      if (declare_issued && !(declare_cmd_valid && declare_cmd_ready)) cover_rule("declare_held");
      if (report_issued && report_in.size() == 0) fail("report issued that was never taken");
      if (declare_issued && declare_in.size() == 0) fail("declaration issued that was never taken");
      if (read_issued && read_in.size() == 0) fail("read issued that was never taken");

      // Nothing is taken in the first cycle after a reset
      if (since_reset == 0 && (head_issued != '0 || end_issued != '0 || store_end_issued != '0 ||
                               abort_rpt_ready || declare_cmd_ready || chan_read_ready ||
                               report_issued || declare_issued || read_issued)) begin
        fail("an operation taken in the first cycle after reset");
      end
      if (since_reset == 0 && head_valid != '0) cover_rule("access_after_reset");
      since_reset++;

      // ENGINE RESULTS
      if (decision_valid != '0) begin
        int p;
        p = 0;
        for (int i = 0; i < NPORTS; i++) if (decision_valid[i]) p = i;
        if (!$onehot(decision_valid)) fail("two decisions in one cycle");
        if (exp_dec.size() == 0) begin
          fail($sformatf("unexpected decision on port %0d", p));
        end else begin
          exp_dec_t  x;
          decision_t seen;
          x = exp_dec.pop_front();
          seen = decision;
          // Only a forwarded or stored-behind packet takes a ticket
          if (!(x.d.action == DECIDE_FORWARD || x.d.behind)) seen.ticket = x.d.ticket;
          if (x.port != p || seen != x.d) begin
            fail($sformatf("decision port %0d %p, expected port %0d %p", p, seen, x.port, x.d));
          end
          if (port_state[p] != PORT_WAIT) fail($sformatf("decision for idle port %0d", p));
          port_dec[p] = decision;
          port_page[p] = free_page;
          last_action[p] = decision.action;
          decisions_seen[p]++;
          if (decision.action == DECIDE_RETRY) begin
            port_state[p] = PORT_HEAD;
          end else begin
            port_state[p] = PORT_BODY;
            port_left[p]  = port_pkt[p].body;
          end
        end
        if ((decision.action == DECIDE_STORE) != page_take) fail("page take without a store");
      end else if (page_take) begin
        fail("page take without a decision");
      end
      if (token_push) begin
        if (exp_tok.size() == 0) fail("unexpected token");
        else begin
          token_item_t x;
          x = exp_tok.pop_front();
          if (token != x) fail($sformatf("token %p, expected %p", token, x));
        end
        merge_push(int'(token.desc.channel), 0, '0);
      end
      for (int i = 0; i < 2; i++) begin
        if (defer_push[i]) begin
          defer_item_t seen;
          seen = defer_item[i];
          if (defer_taken[i]) seen.first_page = free_page;
          if (exp_def.size() == 0) fail("unexpected deferred item");
          else begin
            exp_defer_t x;
            x = exp_def.pop_front();
            if (x.taken) x.item.first_page = free_page;
            if (seen != x.item || defer_taken[i] != x.taken) begin
              fail($sformatf(
                   "deferred item %p taken %0b, expected %p taken %0b",
                   defer_item[i],
                   defer_taken[i],
                   x.item,
                   x.taken
                   ));
            end
          end
          merge_push(int'(seen.channel), 1, seen);
        end
      end
      if (keep_write) begin
        if (exp_keep.size() == 0) fail("unexpected keep write");
        else begin
          exp_keep_t x;
          x = exp_keep.pop_front();
          if (x.taken) x.page = int'(free_page);
          if (keep != x.keep || keep_taken != x.taken ||
              int'(keep_taken ? free_page : keep_page) != x.page) begin
            fail($sformatf(
                 "keep page %0d taken %0b %p, expected page %0d taken %0b %p",
                 keep_page,
                 keep_taken,
                 keep,
                 x.page,
                 x.taken,
                 x.keep
                 ));
          end
        end
        if (page_take) packet_pages[free_page] = 1;
      end
      if (link_valid) begin
        if (exp_link.size() == 0) fail("unexpected link");
        else begin
          link_t x;
          x = exp_link.pop_front();
          if (link != x) fail($sformatf("link %p, expected %p", link, x));
          chain_next[link.from_page] = int'(link.to_page);
        end
      end
      if (splice_valid) begin
        if (exp_splice.size() == 0) fail("unexpected splice");
        else begin
          splice_t x;
          x = exp_splice.pop_front();
          if (splice != x) fail($sformatf("splice %p, expected %p", splice, x));
          free_chain(int'(splice.first_page), int'(splice.pages));
        end
      end
      for (int i = 0; i < ENGINE_STATS; i++) begin
        if (stat_inc[i].valid) begin
          int id;
          id = int'(stat_inc[i].id);
          if (!stat_seen.exists(id)) stat_seen[id] = 0;
          stat_seen[id]++;
        end
      end
      if (chan_read_done) begin
        if (exp_read.size() == 0) fail("unexpected read response");
        else begin
          chan_read_rsp_t x;
          x = exp_read.pop_front();
          if (chan_read_rsp != x) fail($sformatf("read %p, expected %p", chan_read_rsp, x));
        end
      end
      if (page_take) begin
        if (!free_valid) fail("page taken from an empty list");
        else void'(free_list.pop_front());
        exp_takes--;
      end

      // OPERATIONS TAKEN, IN ISSUE ORDER
      // Two operations of one channel two or three cycles apart meet in the pipeline.
      begin
        int taken_channel;
        taken_channel = -1;
        for (int p = 0; p < NPORTS; p++) begin
          if (head_issued[p]) taken_channel = int'(head[p].channel);
          if (end_issued[p]) taken_channel = int'(end_req[p].head.channel);
          if (store_end_issued[p]) taken_channel = int'(store_end.head.channel);
        end
        if (report_issued) taken_channel = int'(report_in[0].channel);
        if (declare_issued) taken_channel = int'(declare_in[0].channel);
        if (read_issued) taken_channel = read_in[0];
        if (taken_channel >= 0) begin
          int gap;
          gap = int'(now) - last_issue[taken_channel];
          if (gap == 1) fail("two operations of one channel in consecutive cycles");
          if (gap == 2) cover_rule("same_channel_two_apart");
          if (gap == 3) cover_rule("same_channel_three_apart");
          last_issue[taken_channel] = int'(now);
        end
      end
      if (trace) begin
        for (int p = 0; p < NPORTS; p++) begin
          if (head_issued[p])
            $display(
                "%0d head p%0d ch%0d [%0d,+%0d) s%0h %s",
                now,
                p,
                head[p].channel,
                head[p].first,
                head[p].count,
                head[p].session,
                state_text(
                    int'(head[p].channel)
                )
            );
          if (end_issued[p])
            $display(
                "%0d end p%0d %s ch%0d [%0d,+%0d) ab%0d %s",
                now,
                p,
                end_req[p].kind.name(),
                end_req[p].head.channel,
                end_req[p].head.first,
                end_req[p].head.count,
                end_req[p].aborted,
                state_text(
                    int'(end_req[p].head.channel)
                )
            );
          if (store_end_issued[p])
            $display(
                "%0d store end p%0d ch%0d [%0d,+%0d) s%0h ab%0d np%0d pg%0d %s",
                now,
                p,
                store_end.head.channel,
                store_end.head.first,
                store_end.head.count,
                store_end.head.session,
                store_end.aborted,
                store_end.no_page,
                store_end.pages,
                state_text(
                    int'(store_end.head.channel)
                )
            );
        end
        if (report_issued)
          $display(
              "%0d report ch%0d k%0d e%0d d%0d r%0d ep%0d %s",
              now,
              report_in[0].channel,
              report_in[0].first_missing,
              report_in[0].packet_end,
              report_in[0].delivered_any,
              report_in[0].replay,
              report_in[0].epoch,
              state_text(
                  int'(report_in[0].channel)
              )
          );
        if (declare_issued)
          $display(
              "%0d declare ch%0d id%0d %s",
              now,
              declare_in[0].channel,
              declare_in[0].hole_id,
              state_text(
                  int'(declare_in[0].channel)
              )
          );
      end
      for (int p = 0; p < NPORTS; p++) begin
        if (head_issued[p]) begin
          if (!head_valid[p]) fail("head issued without valid");
          model_head(p, head[p], now);
        end
        if (end_issued[p]) model_end(p, end_req[p], now);
        if (store_end_issued[p]) model_end(p, store_end, now);
        if ((head_ready[p] || end_ready[p] || store_end_ready[p]) && !taken_before[p]) begin
          fail($sformatf("ready on port %0d without an issue in the cycle before", p));
        end
        taken_before[p] = head_issued[p] || end_issued[p] || store_end_issued[p];
        if (head_ready[p]) begin
          if (!head_valid[p]) fail("head ready without valid");
          port_state[p] = PORT_WAIT;
        end
        if (end_ready[p]) port_state[p] = PORT_IDLE;
        if (store_end_ready[p]) begin
          void'(writer_q[p].pop_front());
          store_shown = -1;
        end
      end
      if (report_issued) model_report(report_in.pop_front(), now);
      if (declare_issued) model_declare_cmd(declare_in.pop_front(), now);
      if (read_issued) model_read(read_in.pop_front());

      // HOLE EVENTS
      if (hole_evt_valid && hole_evt_ready) begin
        if (exp_evt.size() == 0) fail($sformatf("unexpected hole event %p", hole_evt));
        else begin
          hole_evt_t x;
          x = exp_evt.pop_front();
          if (event_fields(hole_evt) != event_fields(x)) begin
            fail($sformatf("hole event %s, expected %s", event_text(hole_evt), event_text(x)));
          end
        end
        if (hole_evt.kind == HOLE_OPEN ||
            (hole_evt.kind == HOLE_ABORT && !hole_evt.declared_now)) begin
          last_hole_id[hole_evt.channel] = hole_evt.hole_id;
        end
      end

      // PORT BODIES AND THE MERGE
      for (int p = 0; p < NPORTS; p++) begin
        if (port_state[p] == PORT_BODY) begin
          if (port_left[p] == 0) packet_done(p);
          else port_left[p]--;
        end
      end
      for (int i = merge_items.size() - 1; i >= 0; i--) begin
        if (merge_items[i].due == now) begin
          if (merge_items[i].deferred) begin
            defer_queue--;
            if (merge_items[i].item.kind == DEFER_RELEASE) begin
              free_run(int'(merge_items[i].item.first_page), int'(merge_items[i].item.packets));
            end else begin
              free_chain(int'(merge_items[i].item.first_page), 1);
            end
          end else begin
            token_queue--;
          end
          merge_items.delete(i);
        end
      end
    end
  end

  // TEST HELPERS
  function automatic cfg_word_t cfg_of(input bit enable, input arb_mode_e mode, input int window,
                                       input int cap);
    cfg_word_t c;
    c              = '0;
    c.enable       = enable;
    c.arb_mode     = mode;
    c.template_id  = 3'd2;
    c.venue        = 3'd5;
    c.key_kind     = KEY_TICKER;
    c.every_change = 1'b1;
    c.wait_window  = 16'(window);
    c.ahead_cap    = 16'(cap);
    return c;
  endfunction

  task automatic configure(input int ch, input cfg_word_t c);
    @(negedge clk);
    cfg_write         = 1'b1;
    cfg_write_channel = chan_t'(ch);
    cfg_write_word    = c;
    mcfg[ch]          = c;
    @(negedge clk);
    cfg_write = 1'b0;
  endtask

  function automatic bit quiet();
    bit busy;
    busy = (exp_dec.size() != 0) || (exp_evt.size() != 0) || (exp_tok.size() != 0) ||
        (exp_def.size() != 0) || (exp_keep.size() != 0) || (exp_link.size() != 0) ||
        (exp_splice.size() != 0) || (exp_read.size() != 0) || (report_q.size() != 0) ||
        (declare_q.size() != 0) || (read_q.size() != 0) || (report_in.size() != 0) ||
        (declare_in.size() != 0) || (read_in.size() != 0);
    for (int p = 0; p < NPORTS; p++) begin
      busy |= (port_q[p].size() != 0) || (port_state[p] != PORT_IDLE) || (writer_q[p].size() != 0);
    end
    return !busy;
  endfunction

  task automatic settle();
    int waited;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while ((!quiet() || waited < 8) && waited < 5000);
    if (!quiet()) fail("the engine did not settle");
    repeat (2) @(negedge clk);
  endtask

  task automatic drain_items();
    int waited;
    waited = 0;
    while (merge_items.size() != 0 && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    repeat (2) @(negedge clk);
  endtask

  task automatic read_check(input int ch);
    read_q.push_back(ch);
    settle();
  endtask

  task automatic expect_action(input int port, input decide_e action, input string what);
    if (last_action[port] != action) begin
      fail($sformatf("%s: port %0d decided %s", what, port, last_action[port].name()));
    end
  endtask

  task automatic declare_now(input int ch);
    declare_q.push_back('{channel: chan_t'(ch), hole_id: last_hole_id[ch]});
    settle();
  endtask

  task automatic hoard_pages(input int keep_free);
    while (free_list.size() > keep_free) hoard.push_back(free_list.pop_front());
  endtask

  task automatic return_hoard();
    while (hoard.size() != 0) free_list.push_back(hoard.pop_front());
  endtask

  // DIRECTED TESTS
  localparam u64 S1 = 64'h0000_1111_0000_0001;
  localparam u64 S2 = 64'h0000_2222_0000_0002;
  localparam u64 S3 = 64'h0000_3333_0000_0003;

  task automatic start_channel(input int ch, input u64 session, input u64 s);
    send(0, packet(ch, 0, s, 10, session));
    settle();
  endtask

  task automatic test_basic();
    pkt_t p;
    configure(1, cfg_of(1, ARB_FIRST, 200, 8));
    // First start, confirm, in-sequence, duplicate, trim
    start_channel(1, S1, 100);
    expect_action(0, DECIDE_FORWARD, "first start");
    send(1, packet(1, 1, 100, 10, S1));  // B copy: duplicate
    settle();
    expect_action(1, DECIDE_DROP, "duplicate");
    send(0, packet(1, 0, 110, 10, S1));
    settle();
    send(1, packet(1, 1, 115, 10, S1));  // overlap: trimmed head
    settle();
    expect_action(1, DECIDE_FORWARD, "trimmed");
    read_check(1);
    // Short packet and disabled lines
    p = packet(1, 0, 125, 5, S1);
    p.short_packet = 1;
    send(2, p);
    settle();
    configure(2, cfg_of(0, ARB_FIRST, 200, 8));
    send(0, packet(2, 0, 5, 5, S1));
    configure(3, cfg_of(1, ARB_A_ONLY, 200, 8));
    send(1, packet(3, 1, 5, 5, S1));
    settle();
    send(1, packet(3, 0, 5, 5, S1));
    settle();
    expect_action(1, DECIDE_FORWARD, "A-only A line");
    configure(4, cfg_of(1, ARB_B_ONLY, 200, 8));
    send(2, packet(4, 0, 5, 5, S1));
    settle();
    expect_action(2, DECIDE_DROP, "B-only A line");
  endtask

  // A hole, the ahead packets stored, appended, copies, then a fill that reaches the run
  task automatic test_hole_fill();
    pkt_t p;
    configure(5, cfg_of(1, ARB_FIRST, 2000, 20));
    start_channel(5, S1, 1000);
    send(0, packet(5, 0, 1020, 10, S1));  // ahead: stored, opens [1010, 1020)
    settle();
    expect_action(0, DECIDE_STORE, "ahead store");
    p = packet(5, 0, 1030, 10, S1);
    p.pages = 2;
    send(0, p);  // appends
    settle();
    send(1, packet(5, 1, 1025, 10, S1));  // copy of the run: duplicate
    settle();
    send(1, packet(5, 1, 1035, 10, S1));  // extends the run, trimmed
    settle();
    send(2, packet(5, 1, 1060, 5, S1));  // beyond a second break: dropped, raises high
    settle();
    send(2, packet(5, 1, 1012, 3, S1));  // inside the hole
    settle();
    read_check(5);
    send(3, packet(5, 1, 1005, 10, S1));  // fills [1010, 1015)
    settle();
    send(3, packet(5, 1, 1015, 10, S1));  // reaches the run at 1020, reopens [1045, 1065)
    settle();
    read_check(5);
    drain_items();
    // The reopened hole is filled partly, then closed
    send(0, packet(5, 0, 1045, 5, S1));
    settle();
    send(0, packet(5, 0, 1050, 20, S1));
    settle();
    read_check(5);
    drain_items();
  endtask

  // Window expiry: a declaration by hfh_gap, a stale declaration, and a fill that arrives late
  task automatic test_declare();
    configure(6, cfg_of(1, ARB_FIRST, 40, 20));
    start_channel(6, S1, 0);
    send(0, packet(6, 0, 20, 10, S1));
    settle();
    declare_now(6);  // declares [10, 20), releases [20, 30)
    declare_now(6);  // stale: HOLE_NONE
    drain_items();
    send(0, packet(6, 0, 40, 10, S1));  // opens [30, 40)
    settle();
    repeat (60) @(negedge clk);
    send(1, packet(6, 1, 30, 10, S1));  // too late: declares first, then retries as a duplicate
    settle();
    expect_action(1, DECIDE_DROP, "retried late fill");
    drain_items();
    // A fill one cycle before the window runs out fills silently
    configure(7, cfg_of(1, ARB_FIRST, 12, 20));
    start_channel(7, S1, 0);
    send(0, packet(7, 0, 20, 10, S1));
    settle();
    send(1, packet(7, 1, 10, 10, S1));
    settle();
    drain_items();
  endtask

  // A fill decided one cycle before the window runs out fills silently, one cycle later it is
  // declared first
  task automatic test_window_edge();
    pkt_t p;
    configure(17, cfg_of(1, ARB_FIRST, 50, 20));
    configure(18, cfg_of(1, ARB_FIRST, 50, 20));
    start_channel(17, S1, 0);
    start_channel(18, S1, 0);
    send(0, packet(17, 0, 20, 10, S1));
    send(1, packet(18, 0, 20, 10, S1));
    settle();
    p = packet(17, 1, 10, 10, S1);
    p.at = int'(last_hole_id[17]) + 50 - 1 - S3_AFTER_ISSUE;
    send(2, p);
    p = packet(18, 1, 10, 10, S1);
    p.at = int'(last_hole_id[18]) + 50 - S3_AFTER_ISSUE;
    send(3, p);
    settle();
    if (decisions_seen[3] == 0) fail("window edge: no decision");
    expect_action(2, DECIDE_FORWARD, "fill one cycle before the window ends");
    expect_action(3, DECIDE_DROP, "fill as the window ends, retried");
    drain_items();
  endtask

  // Items of the channel outstanding in the merge: the next packet is stored behind them
  task automatic test_behind();
    configure(8, cfg_of(1, ARB_FIRST, 2000, 20));
    start_channel(8, S1, 0);
    send(0, packet(8, 0, 20, 10, S1));
    settle();
    send(1, packet(8, 1, 10, 10, S1));  // reaches the run: release pushed after the packet
    // The next packet comes while the release is pending, and its copy right behind
    send(2, packet(8, 0, 30, 10, S1));
    send(3, packet(8, 1, 30, 10, S1));
    settle();
    drain_items();
    // Behind with no page at all
    send(0, packet(8, 0, 50, 10, S1));  // opens [40, 50)
    settle();
    item_delay = 300;
    send(1, packet(8, 1, 40, 10, S1));
    settle();
    item_delay = 0;
    hoard_pages(3);
    send(2, packet(8, 0, 60, 10, S1));  // behind the release, buffer full: dropped, hole opens
    settle();
    return_hoard();
    drain_items();
    hoard_pages(8);
    send(3, packet(8, 0, 80, 10, S1));  // ahead, only the reserve is free: dropped
    settle();
    expect_action(3, DECIDE_DROP, "ahead store into the reserve");
    hoard_pages(4);
    send(3, packet(8, 0, 5, 10, S2));  // session change, no first page
    settle();
    expect_action(3, DECIDE_DROP, "session change with no page");
    return_hoard();
    send(2, packet(8, 0, 60, 10, S1));  // fills it
    settle();
    drain_items();
  endtask

  // Provisional ends: aborted, no page, session change, far ahead, cap
  task automatic test_provisional();
    pkt_t p;
    configure(9, cfg_of(1, ARB_FIRST, 4000, 3));
    start_channel(9, S1, 0);
    p = packet(9, 0, 20, 10, S1);
    p.aborted = 1;
    send(0, p);  // aborted ahead packet: pages back, nothing else
    settle();
    p = packet(9, 0, 20, 10, S1);
    p.no_page = 1;
    send(0, p);  // writer refused: buffer full, hole opens
    settle();
    send(1, packet(9, 1, 10, 20, S1));  // fills it all
    settle();
    p = packet(9, 0, 40, 10, S1);
    p.pages = 2;
    send(0, p);
    settle();
    p = packet(9, 0, 50, 10, S1);
    send(0, p);  // the run reaches the cap of 3: declared at once
    settle();
    drain_items();
    send(0, packet(9, 0, 64'h1_0000_0000, 10, S1));  // 2^32 ahead: declared at once
    settle();
    drain_items();
    // A cap of one page: the packet that opens the hole declares it at once
    configure(27, cfg_of(1, ARB_FIRST, 4000, 1));
    start_channel(27, S1, 0);
    send(0, packet(27, 0, 20, 10, S1));
    settle();
    drain_items();
    // Heartbeats
    send(0, packet(9, 0, 64'h1_0000_0020, 0, S1));  // reveals [..0a, ..20)
    settle();
    send(1, packet(9, 1, 64'h1_0000_0030, 0, S1));  // raises high
    settle();
    send(1, packet(9, 1, 64'h1_0000_000a, 40, S1));  // fills it
    settle();
    // Session change from a confirmed session, by a heartbeat and by a stored packet
    configure(10, cfg_of(1, ARB_FIRST, 4000, 20));
    start_channel(10, S1, 500);
    send(0, packet(10, 0, 530, 10, S1));  // a run to flush
    settle();
    send(1, packet(10, 1, 7, 5, S2));  // session change, stored
    settle();
    send(1, packet(10, 1, 600, 5, S1));  // previous session, past its end: prev tail
    settle();
    send(2, packet(10, 0, 515, 5, S1));  // previous session inside: duplicate
    settle();
    send(2, packet(10, 0, 20, 0, S3));  // heartbeat of another session: change
    settle();
    drain_items();
    // Beyond a second break with only the reserve free: no page, and still beyond it at its end,
    // so it only raises high and no shortage is counted
    configure(29, cfg_of(1, ARB_FIRST, 4000, 20));
    start_channel(29, S1, 0);
    send(0, packet(29, 0, 20, 10, S1));
    settle();
    hoard_pages(8);
    send(1, packet(29, 1, 40, 10, S1));
    settle();
    expect_action(1, DECIDE_DROP, "second break into the reserve");
    return_hoard();
    send(1, packet(29, 1, 10, 10, S1));  // reaches the run, reopens [30, 50)
    settle();
    drain_items();
  endtask

  // Unconfirmed starts: undone, replaced, restarted below base; late aborts both ways
  task automatic test_sessions();
    pkt_t p;
    configure(11, cfg_of(1, ARB_FIRST, 300, 20));
    p = packet(11, 0, 100, 10, S1);
    p.aborted = 1;
    p.report = 1;
    p.delivered = 0;
    send(0, p);  // first start aborts before delivering: undone
    settle();
    read_check(11);
    p = packet(11, 0, 64'h100_0000_0064, 10, S1);  // corrupted sequence, aborted
    p.aborted = 1;
    send(0, p);
    settle();
    p = packet(11, 1, 100, 10, S1);  // below the base: first start again
    p.body = 40;
    send(1, p);
    p = packet(11, 0, 110, 10, S2);  // another session while unconfirmed: replaces
    p.at = now + 12;
    send(2, p);
    settle();
    send(2, packet(11, 0, 120, 10, S2));
    settle();
    drain_items();
    // A lagging line's old session replaces the start, then carries the new session itself: on
    // channel 20 its copy of the first packet resumes the start with nothing kept, on channel 21
    // a packet past the start's end resumes it trimmed
    for (int c = 20; c <= 21; c++) begin
      configure(c, cfg_of(1, ARB_FIRST, 300, 20));
      p = packet(c, 0, 1, 10, S1);
      p.body = 40;
      send(0, p);
      p = packet(c, 1, 7000, 2, S2);
      p.at = now + 12;
      send(1, p);
      settle();
      send(1, packet(c, 1, (c == 20) ? 1 : 5, 10, S1));
      settle();
      send(0, packet(c, 0, (c == 20) ? 11 : 15, 5, S1));
      send(2, packet(c, 0, 7002, 3, S2));
      settle();
    end
    drain_items();
    // B's copy of the first packet is decided while A's is still arriving, so the start can no
    // longer be undone and A's clean end reports it
    configure(40, cfg_of(1, ARB_FIRST, 300, 20));
    p = packet(40, 0, 1, 10, S1);
    p.body = 40;
    send(0, p);
    p = packet(40, 1, 1, 10, S1);
    p.at = now + 12;
    send(1, p);
    settle();
    drain_items();
    // A heartbeat before any session, an in-sequence packet while the start is unconfirmed, and
    // a late abort that makes the unannounced start take hold
    configure(25, cfg_of(1, ARB_FIRST, 300, 20));
    send(0, packet(25, 0, 40, 0, S1));
    settle();
    configure(26, cfg_of(1, ARB_FIRST, 300, 20));
    p = packet(26, 0, 100, 10, S1);
    p.body = 40;
    p.report = 1;
    p.delivered = 5;
    p.aborted = 1;
    send(0, p);
    p = packet(26, 1, 110, 10, S1);
    p.at = now + 12;
    p.body = 80;
    send(1, p);
    settle();
    drain_items();
    // Late aborts: next == e reopens, next > e declares, old session
    configure(12, cfg_of(1, ARB_FIRST, 300, 20));
    start_channel(12, S1, 0);
    p = packet(12, 0, 10, 10, S1);
    p.report = 1;
    p.delivered = 4;
    send(0, p);
    settle();
    send(1, packet(12, 1, 10, 10, S1));  // the other line fills the reopened [14, 20)
    settle();
    drain_items();
    p = packet(12, 0, 20, 10, S1);
    p.report = 1;
    p.delivered = 3;
    p.body = 20;
    send(0, p);
    p = packet(12, 1, 30, 10, S1);  // admitted before the report: next > e
    p.at = now + 12;
    send(1, p);
    settle();
    drain_items();
    p = packet(12, 0, 40, 10, S1);
    p.report = 1;
    p.delivered = 0;
    p.malformed = 1;
    send(0, p);  // nothing delivered, reopened: no token
    settle();
    send(1, packet(12, 1, 40, 10, S1));
    settle();
    // Report of a packet of a replaced session
    p = packet(12, 0, 50, 10, S1);
    p.report = 1;
    p.delivered = 2;
    p.body = 30;
    send(0, p);
    p = packet(12, 1, 3, 4, S2);  // session change, stored
    p.at = now + 12;
    send(1, p);
    settle();
    drain_items();
    // A replay report
    report_q.push_back('{
                       r: '{
                           channel: chan_t'(12),
                           first_missing: 64'd3,
                           packet_end: 64'd7,
                           delivered_any: 1'b1,
                           malformed: 1'b1,
                           replay: 1'b1,
                           epoch: 1'b0
                       },
                       due: now});
    settle();
  endtask

  // A starts S1 and it takes hold, then B's last packet of S2 replaces it. B's packets of S1 then
  // resume it at their clean ends: with nothing kept (41), trimmed at the previous end (42), after
  // an aborted one (43), with a run of S2 to give back (44, and 46 cut by the writer), without
  // pages (45), and after A's copy has moved the previous end past the packet (47).
  task automatic test_held_resume();
    pkt_t p;
    for (int c = 41; c <= 47; c++) begin
      configure(c, cfg_of(1, ARB_FIRST, 4000, 20));
      send(0, packet(c, 0, 1, 3, S1));
      settle();
      send(0, packet(c, 0, 4, 3, S1));
      settle();
      send(1, packet(c, 1, 7000, 2, S2));
      settle();
      if (c == 44 || c == 46) begin
        send(1, packet(c, 1, 7005, 3, S2));
        settle();
      end
      case (c)
        41, 44: send(1, packet(c, 1, 1, 3, S1));
        42: send(1, packet(c, 1, 4, 6, S1));
        43: begin
          p = packet(c, 1, 1, 3, S1);
          p.aborted = 1;
          send(1, p);
          settle();
          send(1, packet(c, 1, 4, 3, S1));
        end
        45: begin
          hoard_pages(3);
          send(1, packet(c, 1, 4, 6, S1));
          settle();
          send(1, packet(c, 1, 1, 3, S1));
          settle();
          return_hoard();
        end
        46: begin
          p = packet(c, 1, 1, 3, S1);
          p.no_page = 1;
          p.pages = 2;
          send(1, p);
        end
        default: begin
          p = packet(c, 1, 4, 6, S1);
          p.body = 40;
          send(1, p);
          p = packet(c, 0, 7, 5, S1);
          p.at = now + 4;
          send(0, p);
        end
      endcase
      settle();
      send(0, packet(c, 0, 7, 8, S1));
      send(1, packet(c, 1, 7, 8, S1));
      settle();
      read_check(c);
    end
    drain_items();
  endtask

  // Cases the proofs found: each is set up so that its operations meet in the stated order
  task automatic test_proof_cases();
    pkt_t p;
    // A stored ahead packet and a heartbeat of S1 end after S2 has taken over: [184, 190) of S1
    // is reported
    configure(30, cfg_of(1, ARB_FIRST, 4000, 20));
    start_channel(30, S1, 174);
    p = packet(30, 0, 185, 3, S1);
    p.body = 40;
    send(0, p);
    p = packet(30, 1, 190, 0, S1);
    p.body = 60;
    send(1, p);
    p = packet(30, 0, 7, 5, S2);
    p.at = now + 4;
    send(2, p);
    settle();
    drain_items();
    // A first start aborts with nothing delivered after the other line's copy was dropped as its
    // duplicate: the start stays and [39, 41) reopens for the copy that follows
    configure(31, cfg_of(1, ARB_FIRST, 4000, 20));
    p = packet(31, 0, 39, 2, S1);
    p.aborted = 1;
    p.report = 1;
    p.body = 40;
    send(0, p);
    p = packet(31, 1, 38, 3, S1);
    p.at = now + 4;
    send(1, p);
    settle();
    send(2, packet(31, 0, 38, 3, S1));
    settle();
    read_check(31);
    // A first start is cut at k = 179, and before its report the other line's [173, 174) is
    // decided. On channels 32 and 33 it lies less than 2^31 below and is a duplicate, so the report
    // reopens the rest. On channels 22 and 23 the first packet is 2^32 higher, the other line
    // restarts the session below it, and the report declares nothing. The second round of each
    // delivers two messages before the cut, so a TOKEN_ABORT still goes out.
    for (int round = 0; round < 4; round++) begin
      int ch;
      u64 above;
      ch = (round < 2) ? 32 + round : 20 + round;
      above = (round < 2) ? 0 : 64'h1_0000_0000;
      configure(ch, cfg_of(1, ARB_FIRST, 4000, 20));
      p = packet(ch, 0, above + u64'(179 - 2 * (round % 2)), 3 + 2 * (round % 2), S1);
      p.aborted = 1;
      p.report = 1;
      p.delivered = 2 * (round % 2);
      p.body = 40;
      send(0, p);
      p = packet(ch, 1, 173, 1, S1);
      p.at = now + 4;
      send(1, p);
      settle();
      send(2, packet(ch, 1, 174, 10, S1));
      settle();
      read_check(ch);
      drain_items();
    end
    // Ahead packets that next reaches before they end, with no hole open: released in order from
    // next, the first one trimmed. A third one ends while a hole is open and fills part of it.
    configure(34, cfg_of(1, ARB_FIRST, 4000, 20));
    start_channel(34, S1, 100);
    p = packet(34, 0, 112, 8, S1);
    p.body = 40;
    send(0, p);
    p = packet(34, 1, 110, 4, S1);
    p.at = now + 4;
    send(1, p);
    settle();
    drain_items();
    p = packet(34, 0, 121, 4, S1);
    p.body = 40;
    send(0, p);
    p = packet(34, 1, 120, 1, S1);
    p.at = now + 4;
    send(1, p);
    settle();
    drain_items();
    p = packet(34, 0, 126, 4, S1);
    p.body = 40;
    send(0, p);
    p = packet(34, 1, 125, 2, S1);
    p.at = now + 4;
    send(1, p);
    p = packet(34, 0, 140, 0, S1);
    p.at = now + 8;
    send(2, p);
    settle();
    drain_items();
    // Stored packets that end covering next while a hole is open are fills. The first reaches
    // the run [140, 150) and reopens [150, 170), the second closes a hole with no run.
    configure(35, cfg_of(1, ARB_FIRST, 4000, 20));
    start_channel(35, S1, 100);
    fill_at_end(35, 25, 60, 1);
    read_check(35);
    drain_items();
    configure(36, cfg_of(1, ARB_FIRST, 4000, 20));
    start_channel(36, S1, 100);
    fill_at_end(36, 10, 40, 0);
    read_check(36);
    drain_items();
    // The same two after the window has run out: the hole is declared and the packet spliced
    // back, and the second one leaves [128, 130) open
    configure(37, cfg_of(1, ARB_FIRST, 12, 20));
    start_channel(37, S1, 100);
    fill_at_end(37, 25, 60, 0);
    read_check(37);
    drain_items();
    configure(38, cfg_of(1, ARB_FIRST, 12, 20));
    start_channel(38, S1, 100);
    fill_at_end(38, 10, 60, 0);
    read_check(38);
    drain_items();
  endtask

  // From next = 110, [120, 120 + count) is stored ahead with a long body and a header fill moves
  // next to 125. A count above 20 ends past a run [140, 150), otherwise a heartbeat at 128 opens
  // the hole. With above set, a dropped packet raises high to 170.
  task automatic fill_at_end(input int ch, input int count, input int body, input bit above);
    pkt_t p;
    p = packet(ch, 0, 120, count, S1);
    p.body = body;
    send(0, p);
    p = packet(ch, 1, 110, 15, S1);
    p.at = now + 4;
    send(1, p);
    p = packet(ch, 0, (count > 20) ? 140 : 128, (count > 20) ? 10 : 0, S1);
    p.at = now + 8;
    send(2, p);
    if (above) begin
      p = packet(ch, 1, 160, 10, S1);
      p.at = now + 16;
      send(3, p);
    end
    settle();
  endtask

  // Same-channel operations back to back, and four ports at once
  task automatic test_back_to_back();
    configure(13, cfg_of(1, ARB_FIRST, 300, 20));
    configure(14, cfg_of(1, ARB_FIRST, 300, 20));
    configure(15, cfg_of(1, ARB_FIRST, 300, 20));
    configure(16, cfg_of(1, ARB_FIRST, 300, 20));
    start_channel(13, S1, 0);
    start_channel(14, S1, 0);
    start_channel(15, S1, 0);
    start_channel(16, S1, 0);
    for (int round = 0; round < 20; round++) begin
      int base;
      base = 10 + 10 * round;
      // Two behind the last: ports 0 and 1 on one channel
      send(0, packet(13, 0, u64'(base), 10, S1));
      send(1, packet(13, 1, u64'(base), 10, S1));
      // Three behind: 0 and 3 on one channel, two others between
      send(0, packet(14, 0, u64'(base), 10, S1));
      send(1, packet(15, 1, u64'(base), 10, S1));
      send(2, packet(16, 0, u64'(base), 10, S1));
      send(3, packet(14, 1, u64'(base + 5), 10, S1));
      settle();
      send(3, packet(14, 1, u64'(base + 15), 0, S1));
      send(2, packet(15, 1, u64'(base + 5), 10, S1));
      send(1, packet(16, 0, u64'(base + 5), 10, S1));
      send(0, packet(15, 0, u64'(base + 10), 5, S1));
      settle();
      send(0, packet(16, 1, u64'(base + 15), 10, S1));
      send(1, packet(15, 1, u64'(base + 15), 10, S1));
      send(2, packet(14, 1, u64'(base + 15), 10, S1));
      send(3, packet(13, 1, u64'(base + 10), 10, S1));
      settle();
    end
    drain_items();
  endtask

  // Random traffic on a few channels against the model
  task automatic test_random(input int ops);
    int chans[4] = '{20, 21, 22, 23};
    u64 next_seq[4];
    u64 sessions[4];
    random_ready = 1;
    for (int i = 0; i < 4; i++) begin
      configure(chans[i], cfg_of(1, ARB_FIRST, 30 + 40 * i, 3 + i));
      next_seq[i] = 1000;
      sessions[i] = S1 + u64'(i);
    end
    for (int n = 0; n < ops; n++) begin
      int   i;
      int   port;
      pkt_t p;
      int   roll;
      i    = $urandom % 4;
      port = $urandom % NPORTS;
      roll = $urandom % 100;
      p    = packet(chans[i], port[0], next_seq[i], 1 + $urandom % 8, sessions[i]);
      if (roll < 15) p.s = next_seq[i] - u64'($urandom % 12);
      else if (roll < 30) p.s = next_seq[i] + u64'($urandom % 30);
      else if (roll < 33) p.count = 0;
      else if (roll < 35) p.session = sessions[i] + 64'h100;
      else if (roll < 37) p.session = sessions[i] - 64'h100;
      if (roll >= 37) next_seq[i] = p.s + u64'(p.count);
      if ($urandom % 20 == 0) p.aborted = 1;
      if ($urandom % 15 == 0) begin
        p.report = 1;
        p.delivered = $urandom % (p.count + 1);
        p.malformed = $urandom % 2;
      end
      if ($urandom % 30 == 0) p.no_page = 1;
      p.pages = 1 + $urandom % 2;
      p.body  = $urandom % 12;
      send(port, p);
      if (p.session != sessions[i] && p.count != 0 && !p.aborted) sessions[i] = p.session;
      if ($urandom % 10 == 0)
        declare_q.push_back('{channel: chan_t'(chans[i]), hole_id: last_hole_id[chans[i]]});
      if ($urandom % 25 == 0) read_q.push_back(chans[i]);
      repeat ($urandom % 4) @(negedge clk);
      while (port_q[port].size() > 2) @(negedge clk);
      if (free_list.size() < 36) begin
        settle();
        drain_items();
      end
      if (free_list.size() < 24) fail("random test ran short of pages");
    end
    settle();
    drain_items();
    random_ready = 0;
  endtask

  // Event FIFO full: hfh_gap holds its ready low while holes open and fill
  task automatic test_event_stall();
    configure(24, cfg_of(1, ARB_FIRST, 3000, 20));
    start_channel(24, S1, 0);
    event_stall = 1;
    for (int round = 0; round < 8; round++) begin
      send(0, packet(24, 0, u64'(20 + 20 * round), 10, S1));
      repeat (12) @(negedge clk);
      send(1, packet(24, 1, u64'(10 + 20 * round), 10, S1));
      repeat (12) @(negedge clk);
    end
    repeat (50) @(negedge clk);
    event_stall = 0;
    settle();
    drain_items();
  endtask

  // A host read while the hole event FIFO is full: it produces no event, so it is answered with
  // hfh_gap still holding its ready low
  task automatic test_read_stalled();
    int waited;
    configure(25, cfg_of(1, ARB_FIRST, 3000, 20));
    start_channel(25, S1, 0);
    event_stall = 1;
    for (int round = 0; round < 8; round++) begin
      send(0, packet(25, 0, u64'(20 + 20 * round), 10, S1));
      repeat (12) @(negedge clk);
      send(1, packet(25, 1, u64'(10 + 20 * round), 10, S1));
      repeat (12) @(negedge clk);
    end
    read_q.push_back(25);
    waited = 0;
    while ((read_q.size() != 0 || read_in.size() != 0 || exp_read.size() != 0) && waited < 40) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= 40) fail("read not answered while the event FIFO is full");
    event_stall = 0;
    settle();
    drain_items();
  endtask

  // Reset in mid-traffic: everything the engine held is gone, and the first cycle after the
  // reset takes nothing
  task automatic test_reset();
    pkt_t p;
    configure(28, cfg_of(1, ARB_FIRST, 300, 20));
    start_channel(28, S1, 0);
    for (int i = 0; i < 6; i++) begin
      p = packet(28, i % 2, u64'(20 + 10 * i), 10, S1);
      p.body = 8;
      send(i % NPORTS, p);
    end
    report_q.push_back('{
                       r: '{
                           channel: chan_t'(28),
                           first_missing: 64'd3,
                           packet_end: 64'd7,
                           delivered_any: 1'b1,
                           malformed: 1'b0,
                           replay: 1'b0,
                           epoch: 1'b0
                       },
                       due: now});
    repeat (9) @(negedge clk);
    rst_n = 1'b0;
    for (int c = 0; c < CHANNELS; c++) begin
      ms[c] = '{default: '0};
      mcfg[c] = '0;
      pushed_items[c] = 0;
      last_issue[c] = -100;
    end
    for (int q = 0; q < NPORTS; q++) begin
      port_q[q].delete();
      writer_q[q].delete();
      port_state[q] = PORT_IDLE;
    end
    exp_dec.delete();
    exp_evt.delete();
    exp_tok.delete();
    exp_def.delete();
    exp_keep.delete();
    exp_link.delete();
    exp_splice.delete();
    exp_read.delete();
    report_q.delete();
    declare_q.delete();
    read_q.delete();
    report_in.delete();
    declare_in.delete();
    read_in.delete();
    merge_items.delete();
    done_plan.delete();
    hoard.delete();
    free_list.delete();
    for (int page = 0; page < 64; page++) begin
      free_list.push_back(page);
      chain_next[page] = page;
    end
    exp_takes = 0;
    token_queue = 0;
    defer_queue = 0;
    stat_exp = stat_seen;
    repeat (3) @(negedge clk);
    // An unconfigured channel's header waits at the port as the reset ends
    send(0, packet(29, 0, 5, 5, S1));
    @(posedge clk);
    #1 rst_n = 1'b1;
    settle();
    read_check(28);
    configure(28, cfg_of(1, ARB_FIRST, 300, 20));
    start_channel(28, S2, 500);
    send(1, packet(28, 1, 520, 10, S2));
    settle();
    send(2, packet(28, 0, 510, 10, S2));
    settle();
    read_check(28);
    drain_items();
  endtask

  // CHECKS AT THE END
  task automatic final_checks();
    foreach (stat_exp[id]) begin
      if (!stat_seen.exists(id) || stat_seen[id] != stat_exp[id]) begin
        fail($sformatf(
             "statistic %0d counted %0d, expected %0d",
             id,
             stat_seen.exists(
                 id
             ) ? stat_seen[id] : 0,
             stat_exp[id]
             ));
      end
    end
    foreach (stat_seen[id]) begin
      if (!stat_exp.exists(id)) fail($sformatf("statistic %0d counted unexpectedly", id));
    end
    begin
      int held;
      held = 0;
      for (int c = 0; c < CHANNELS; c++)
      if (ms[c].started && ms[c].run_valid) held += ms[c].run_pages;
      if (free_list.size() + held != 64) begin
        fail($sformatf("%0d pages free and %0d in runs at the end", free_list.size(), held));
      end
    end
  endtask

  string RULES[$] = {"head_short",
                     "head_disabled",
                     "head_first_start",
                     "head_heartbeat_no_session",
                     "head_previous",
                     "head_previous_tail",
                     "head_replace_unconfirmed",
                     "head_restart_below_base",
                     "head_session_change_stored",
                     "head_session_change_heartbeat",
                     "head_duplicate",
                     "head_late_fill_retry",
                     "head_behind_buffer_full",
                     "head_stored_behind",
                     "head_forward",
                     "head_forward_unconfirmed",
                     "head_trimmed",
                     "head_fill_reaches_run",
                     "head_fill_reopens",
                     "head_fill_closes",
                     "head_fill_partial",
                     "head_heartbeat_ahead",
                     "head_copy_of_run",
                     "head_ahead_stored",
                     "head_ahead_stored_inside_hole",
                     "head_ahead_reserve",
                     "head_session_change_no_page",
                     "head_resume",
                     "head_resume_drop",
                     "head_resume_held_stored",
                     "head_resume_held_no_page",
                     "end_resume",
                     "end_resume_drop",
                     "end_resume_drop_with_run",
                     "end_resume_no_page",
                     "end_resume_buffer_full",
                     "head_start_takes_hold",
                     "end_confirm",
                     "end_confirm_holds",
                     "end_confirm_announces",
                     "end_previous_tail",
                     "end_provisional_aborted",
                     "end_heartbeat_session_change",
                     "end_heartbeat_reveals_hole",
                     "end_buffer_full",
                     "end_no_page_fill",
                     "end_no_page_duplicate",
                     "end_dropped_raises_high",
                     "end_previous_session",
                     "end_provisional_old_tail",
                     "end_session_change",
                     "end_overtaken",
                     "end_fill",
                     "end_fill_trimmed",
                     "end_fill_reaches_run",
                     "end_fill_reopens",
                     "end_fill_closes",
                     "end_fill_partial",
                     "end_late_fill_declared",
                     "end_late_fill_reopens",
                     "end_far_declared",
                     "end_new_run_at_cap",
                     "end_opens_hole",
                     "end_run_in_open_hole",
                     "end_append",
                     "end_append_trimmed",
                     "end_append_at_cap",
                     "end_inside_hole",
                     "report_replay",
                     "report_old_session",
                     "report_undo_first_start",
                     "report_start_kept",
                     "report_ahead",
                     "report_ahead_delivered",
                     "report_announces",
                     "report_reopen",
                     "report_reopen_delivered",
                     "report_declared_delivered",
                     "declare",
                     "declare_none",
                     "report_held",
                     "declare_held",
                     "same_channel_two_apart",
                     "same_channel_three_apart",
                     "access_after_reset"};

  initial begin
    int unsigned seed;
    longint unsigned limit;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    for (int p = 0; p < 64; p++) begin
      free_list.push_back(p);
      chain_next[p] = p;
    end
    for (int c = 0; c < CHANNELS; c++) begin
      ms[c] = '{default: '0};
      mcfg[c] = '0;
      pushed_items[c] = 0;
      last_hole_id[c] = '0;
      last_issue[c] = -100;
    end
    for (int p = 0; p < NPORTS; p++) begin
      port_state[p] = PORT_IDLE;
      head[p] = '0;
      end_req[p] = '0;
      decisions_seen[p] = 0;
      last_action[p] = DECIDE_DROP;
    end
    store_end = '0;
    store_shown = -1;
    abort_rpt = '0;
    declare_cmd = '0;
    chan_read_channel = '0;
    item_done = '0;
    cfg_write = 1'b0;
    cfg_write_channel = '0;
    cfg_write_word = '0;
    exp_takes = 0;
    token_queue = 0;
    defer_queue = 0;
    last_done = 0;
    event_stall = 0;
    random_ready = 0;
    item_delay = 0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    fork
      begin
        test_basic();
        test_hole_fill();
        test_declare();
        test_window_edge();
        test_behind();
        test_provisional();
        test_sessions();
        test_held_resume();
        test_proof_cases();
        test_back_to_back();
        test_event_stall();
        test_read_stalled();
        test_reset();
        test_random(3000);
      end
      begin
        limit = WATCHDOG;
        repeat (limit) @(negedge clk);
        fail("watchdog");
      end
    join_any
    disable fork;

    final_checks();
    foreach (RULES[i]) begin
      if (!covered.exists(RULES[i])) fail($sformatf("rule not covered: %s", RULES[i]));
    end
    foreach (covered[name]) $display("covered %-32s %0d", name, covered[name]);
    if (errors != 0) begin
      $display("FAIL: %0d errors, seed %0d", errors, seed);
    end else begin
      $display("PASS tb_hfh_arb_engine seed %0d", seed);
    end
    $finish;
  end

endmodule
