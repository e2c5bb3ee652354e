// Decision engine: one operation a cycle over five stages against the channel state register file.
module hfh_arb_engine #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    parameter type hole_evt_t = hfh_pkg::hole_evt_t,
    parameter type declare_cmd_t = hfh_pkg::declare_cmd_t,
    parameter type abort_rpt_t = hfh_pkg::abort_rpt_t,
    localparam int unsigned PORTS = CFG.ports,
    localparam int unsigned CHANNELS = CFG.channels,
    localparam int unsigned DEFER_FREE_W = $clog2(hfh_arb_pkg::DEFER_DEPTH + 1),
    localparam int unsigned TOKEN_FREE_W = $clog2(hfh_arb_pkg::TOKEN_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                   cfg_write,
    input hfh_pkg::chan_t         cfg_write_channel,
    input hfh_arb_pkg::cfg_word_t cfg_write_word,

    // Headers and packet ends
    input  logic                   [PORTS-1:0] head_valid,
    output logic                   [PORTS-1:0] head_ready,
    // The engine forms e from s and count itself
    /* verilator lint_off UNUSEDSIGNAL */
    input  hfh_arb_pkg::head_t                 head           [PORTS],
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                   [PORTS-1:0] decision_valid,
    output hfh_arb_pkg::decision_t             decision,
    input  logic                   [PORTS-1:0] end_valid,
    output logic                   [PORTS-1:0] end_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  hfh_arb_pkg::end_req_t              end_req        [PORTS],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   [PORTS-1:0] store_end_valid,
    output logic                   [PORTS-1:0] store_end_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  hfh_arb_pkg::end_req_t              store_end      [PORTS],
    /* verilator lint_on UNUSEDSIGNAL */

    // hfh_split and hfh_gap
    input  logic         abort_rpt_valid,
    output logic         abort_rpt_ready,
    input  abort_rpt_t   abort_rpt,
    input  logic         declare_cmd_valid,
    output logic         declare_cmd_ready,
    input  declare_cmd_t declare_cmd,
    output logic         hole_evt_valid,
    input  logic         hole_evt_ready,
    output hole_evt_t    hole_evt,

    // Host reads of a channel's state
    input  logic                    chan_read_valid,
    output logic                    chan_read_ready,
    input  hfh_pkg::chan_t          chan_read_channel,
    output logic                    chan_read_done,
    output hfh_pkg::chan_read_rsp_t chan_read_rsp,

    // Buffer
    input  logic                 free_valid,
    input  hfh_arb_pkg::page_t   free_page,
    input  hfh_arb_pkg::pages_t  free_count,
    output logic                 page_take,
    output logic                 keep_write,
    output hfh_arb_pkg::page_t   keep_page,
    output hfh_arb_pkg::keep_t   keep,
    output logic                 link_valid,
    output hfh_arb_pkg::link_t   link,
    output logic                 splice_valid,
    output hfh_arb_pkg::splice_t splice,

    output logic                     [             1:0] defer_push,
    output hfh_arb_pkg::defer_item_t                    defer_item[2],
    input  logic                     [DEFER_FREE_W-1:0] defer_free,

    // Merge
    output logic                                        token_push,
    output hfh_arb_pkg::token_item_t                    token,
    input  logic                     [TOKEN_FREE_W-1:0] token_free,
    input  logic                                        item_done_valid,
    // The reduced build indexes fewer channels than the field can name
    /* verilator lint_off UNUSEDSIGNAL */
    input  hfh_arb_pkg::item_done_t                     item_done,
    /* verilator lint_on UNUSEDSIGNAL */

    output hfh_pkg::stat_inc_t stat_inc[hfh_arb_pkg::ENGINE_STATS]
);

  import hfh_pkg::*;
  import hfh_arb_pkg::*;

  localparam int unsigned CHAN_IDX_W = clog2_min1(CHANNELS);
  localparam int unsigned PORT_IDX_W = clog2_min1(PORTS);
  localparam int unsigned ENDS = 2 * PORTS;
  localparam int unsigned END_IDX_W = clog2_min1(ENDS);
  localparam int unsigned STATE_W = $bits(chan_state_t);
  localparam int unsigned CFG_W = $bits(cfg_word_t);
  localparam int unsigned EVENT_ENTRY_W = $bits(hole_evt_t) + 1;
  localparam int unsigned EVENT_PTR_W = clog2_min1(EVENT_DEPTH);
  localparam int unsigned EVENT_COUNT_W = $clog2(EVENT_DEPTH + 1);

  // Four writers may take a page in the cycle between the page check in S3 and the take in S4, so
  // a store that may use the reserve starts only while more than that many pages are free.
  localparam int unsigned WRITER_TAKES = PORTS;

  if (ENGINE_STATS < 4) begin : g_stat_slots
    $error("hfh_arb_engine: the rules fill four statistics slots");
  end

  typedef logic [CHAN_IDX_W-1:0] index_t;

  // Configuration fields that go out with decisions, kept ranges and tokens
  typedef struct packed {
    tmpl_t     template_id;
    venue_t    venue;
    key_kind_e key_kind;
    logic      every_change;
  } out_cfg_t;

  // The reduced build indexes fewer channels than the field can name
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic index_t index_of(input chan_t channel);
    return channel[CHAN_IDX_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // PIPELINE REGISTERS
  logic s1_valid;
  engine_op_t s1_op;
  logic s2_valid;
  engine_op_t s2_op;
  chan_state_t s2_state;
  logic s2_take_s4;  // the op ahead of this one, same channel, is in S4 now
  logic s2_line_ok;
  hole_id_t s2_limit;  // now at S3 less the wait window
  logic [6:0] s2_cap;
  out_cfg_t s2_cfg;
  logic s3_valid;
  engine_op_t s3_op;
  chan_state_t s3_state;
  engine_flags_t s3_flags;
  logic s3_line_ok;
  out_cfg_t s3_cfg;

  logic s4_valid;
  engine_op_e s4_kind;
  port_t s4_port;
  chan_t s4_channel;
  logic s4_line;
  tmpl_t s4_template;
  chan_state_t s4_state;
  logic s4_hole;
  tmpl_t s4_cfg_template;
  venue_t s4_venue;
  key_kind_e s4_key_kind;
  logic s4_every_change;
  logic s4_decide;
  decide_e s4_action;
  end_kind_e s4_end_kind;
  logic s4_behind;
  ticket_t s4_decision_ticket;
  seq_t s4_kept_first;
  count_t s4_kept_skip;
  count_t s4_kept_count;
  logic s4_page_take;
  logic s4_token_push;
  token_e s4_token_kind;
  seq_t s4_token_first;
  ticket_t s4_token_ticket;
  logic [1:0] s4_defer_push;
  defer_kind_e s4_defer_kind[2];
  ticket_t s4_defer_ticket[2];
  logic [1:0] s4_defer_taken;
  page_t s4_defer_page[2];
  logic [PAGE_W:0] s4_defer_packets[2];
  logic s4_keep_write;
  logic s4_keep_taken;
  page_t s4_keep_page;
  logic s4_link_valid;
  link_t s4_link;
  logic s4_splice_valid;
  splice_t s4_splice;
  logic [3:0] s4_stat_valid;
  logic [STAT_ID_W-1:0] s4_stat_id[4];

  // CYCLE COUNT
  // Holes are named by the count in S3 of the operation that opens them. The copy two ahead gives
  // S1 the count that its operation will see in S3.
  hole_id_t now;
  hole_id_t now_ahead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now       <= '0;
      now_ahead <= hole_id_t'(2);
    end else begin
      now       <= now + 1'b1;
      now_ahead <= now_ahead + 1'b1;
    end
  end

  // ROOM FOR RESULTS
  // Every operation in S1 to S3 may still push two hole events, one token and two deferred items.
  // Pushes of S4 are known exactly, and the event FIFO already counts what S3 wrote before.
  logic [EVENT_COUNT_W-1:0] event_used;
  logic room;

  always_comb begin
    int unsigned ahead;
    int unsigned s4_defers;
    ahead = 32'(s1_valid) + 32'(s2_valid) + 32'(s3_valid);
    s4_defers = s4_valid ? 32'(s4_defer_push[0]) + 32'(s4_defer_push[1]) : 0;
    room = (32'(event_used) + ahead + 1 <= EVENT_DEPTH) &&
        (32'(token_free) >= ahead + 32'(s4_valid && s4_token_push) + 1) &&
        (32'(defer_free) >= 2 * ahead + s4_defers + 2);
  end

  // ISSUE
  // An operation never names the channel of the one issued in the cycle before, so same-channel
  // operations are at least two cycles apart and every bypass comes from a register.
  logic [PORTS-1:0] head_ok;
  logic [ENDS-1:0] end_ok;
  logic report_ok;
  logic declare_ok;
  logic read_ok;
  logic [PORT_IDX_W-1:0] head_rr;
  logic [END_IDX_W-1:0] end_rr;
  logic [PORT_IDX_W-1:0] head_pick;
  logic [END_IDX_W-1:0] end_pick;
  logic any_head;
  logic any_end;
  logic take_head;
  logic take_end;
  logic take_report;
  logic take_declare;
  logic take_read;
  logic issue;
  end_req_t picked_end;
  engine_op_t op_in;

  function automatic logic clash(input logic valid, input chan_t channel, input chan_t ahead);
    return valid && (index_of(channel) == index_of(ahead));
  endfunction

  always_comb begin
    for (int p = 0; p < int'(PORTS); p++) begin
      head_ok[p] = head_valid[p] && !clash(s1_valid, head[p].channel, s1_op.channel);
      end_ok[p] = end_valid[p] && !clash(s1_valid, end_req[p].head.channel, s1_op.channel);
      end_ok[PORTS+p] = store_end_valid[p] &&
          !clash(s1_valid, store_end[p].head.channel, s1_op.channel);
    end
    report_ok  = abort_rpt_valid && !clash(s1_valid, abort_rpt.channel, s1_op.channel);
    declare_ok = declare_cmd_valid && !clash(s1_valid, declare_cmd.channel, s1_op.channel);
    read_ok    = chan_read_valid && !clash(s1_valid, chan_read_channel, s1_op.channel);

    any_head  = 1'b0;
    head_pick = head_rr;
    for (int offset = int'(PORTS) - 1; offset >= 0; offset--) begin
      if (head_ok[PORT_IDX_W'(unsigned'(int'(head_rr)+offset))]) begin
        any_head  = 1'b1;
        head_pick = PORT_IDX_W'(unsigned'(int'(head_rr) + offset));
      end
    end
    any_end  = 1'b0;
    end_pick = end_rr;
    for (int offset = int'(ENDS) - 1; offset >= 0; offset--) begin
      if (end_ok[END_IDX_W'(unsigned'(int'(end_rr)+offset))]) begin
        any_end  = 1'b1;
        end_pick = END_IDX_W'(unsigned'(int'(end_rr) + offset));
      end
    end

    take_head    = room && any_head;
    take_end     = room && !any_head && any_end;
    take_report  = room && !any_head && !any_end && report_ok;
    take_declare = room && !any_head && !any_end && !report_ok && declare_ok;
    take_read    = room && !any_head && !any_end && !report_ok && !declare_ok && read_ok;
    issue        = take_head || take_end || take_report || take_declare || take_read;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_rr <= '0;
      end_rr  <= '0;
    end else begin
      if (take_head) begin
        head_rr <= head_pick + 1'b1;
      end
      if (take_end) begin
        end_rr <= end_pick + 1'b1;
      end
    end
  end

  always_comb begin
    head_ready      = '0;
    end_ready       = '0;
    store_end_ready = '0;
    for (int p = 0; p < int'(PORTS); p++) begin
      head_ready[p]      = take_head && (head_pick == PORT_IDX_W'(p));
      end_ready[p]       = take_end && (end_pick == END_IDX_W'(p));
      store_end_ready[p] = take_end && (end_pick == END_IDX_W'(PORTS + p));
    end
  end

  assign abort_rpt_ready   = take_report;
  assign declare_cmd_ready = take_declare;
  assign chan_read_ready   = take_read;

  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    head_t picked_head;
    /* verilator lint_on UNUSEDSIGNAL */
    picked_head = head[head_pick];
    picked_end  = (end_pick < END_IDX_W'(PORTS)) ? end_req[PORT_IDX_W'(end_pick)] :
        store_end[PORT_IDX_W'(end_pick - END_IDX_W'(PORTS))];
    op_in = '0;
    if (take_head) begin
      op_in.kind         = OP_HEAD;
      op_in.port         = port_t'(head_pick);
      op_in.channel      = picked_head.channel;
      op_in.line         = picked_head.line;
      op_in.template_id  = picked_head.template_id;
      op_in.short_packet = picked_head.short_packet;
      op_in.first        = picked_head.first;
      op_in.count        = picked_head.count;
      op_in.session      = picked_head.session;
    end else if (take_end) begin
      op_in.kind        = OP_END;
      op_in.port        = port_t'(PORT_IDX_W'(end_pick));
      op_in.channel     = picked_end.head.channel;
      op_in.line        = picked_end.head.line;
      op_in.template_id = picked_end.head.template_id;
      op_in.first       = picked_end.head.first;
      op_in.count       = picked_end.head.count;
      op_in.session     = picked_end.head.session;
      op_in.end_kind    = picked_end.kind;
      op_in.aborted     = picked_end.aborted;
      op_in.no_page     = picked_end.no_page;
      op_in.first_page  = picked_end.first_page;
      op_in.last_page   = picked_end.last_page;
      op_in.pages       = picked_end.pages;
    end else if (take_report) begin
      op_in.kind          = OP_REPORT;
      op_in.channel       = abort_rpt.channel;
      op_in.first         = abort_rpt.first_missing;
      op_in.last          = abort_rpt.packet_end;
      op_in.delivered_any = abort_rpt.delivered_any;
      op_in.malformed     = abort_rpt.malformed;
      op_in.replay        = abort_rpt.replay;
      op_in.epoch         = abort_rpt.epoch;
    end else if (take_declare) begin
      op_in.kind    = OP_DECLARE;
      op_in.channel = declare_cmd.channel;
      op_in.hole_id = declare_cmd.hole_id;
    end else begin
      op_in.kind    = OP_READ;
      op_in.channel = chan_read_channel;
    end
  end

  // S0: REGISTER FILE READS
  logic [CHANNELS-1:0] state_known;  // written since reset
  logic [CHANNELS-1:0] cfg_known;
  logic state_write;
  chan_state_t state_next;
  logic [STATE_W-1:0] state_rdata;
  logic [CFG_W-1:0] cfg_rdata;

  hfh_ram_rf #(
      .DEPTH(CHANNELS),
      .WIDTH(STATE_W)
  ) u_state (
      .write_clk (clk),
      .write     (state_write),
      .write_addr(index_of(s3_op.channel)),
      .wdata     (state_next),
      .read_clk  (clk),
      .read      (issue),
      .read_addr (index_of(op_in.channel)),
      .rdata     (state_rdata)
  );

  hfh_ram_rf #(
      .DEPTH(CHANNELS),
      .WIDTH(CFG_W)
  ) u_cfg (
      .write_clk (clk),
      .write     (cfg_write),
      .write_addr(index_of(cfg_write_channel)),
      .wdata     (cfg_write_word),
      .read_clk  (clk),
      .read      (issue),
      .read_addr (index_of(op_in.channel)),
      .rdata     (cfg_rdata)
  );

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_known
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_known[channel] <= 1'b0;
        cfg_known[channel]   <= 1'b0;
      end else begin
        if (state_write && index_of(s3_op.channel) == index_t'(channel)) begin
          state_known[channel] <= 1'b1;
        end
        if (cfg_write && index_of(cfg_write_channel) == index_t'(channel)) begin
          cfg_known[channel] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
    end else begin
      s1_valid <= issue;
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
      s4_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_op <= op_in;
  end

  // S1: READ DATA AND BYPASS
  // An operation two behind its channel's last one meets it in S3 and takes its state from S4 in
  // S2. Three behind, it meets it in S4 now. Four behind, the register file has the write.
  always_ff @(posedge clk) begin
    cfg_word_t cfg;
    cfg = cfg_known[index_of(s1_op.channel)] ? cfg_word_t'(cfg_rdata) : '0;
    s2_op <= s1_op;
    if (s1_op.kind != OP_REPORT) begin
      s2_op.last <= s1_op.first + seq_t'(s1_op.count);
    end
    s2_take_s4 <= s3_valid && (index_of(s3_op.channel) == index_of(s1_op.channel));
    if (s4_valid && index_of(s4_channel) == index_of(s1_op.channel)) begin
      s2_state <= s4_state;
    end else if (state_known[index_of(s1_op.channel)]) begin
      s2_state <= chan_state_t'(state_rdata);
    end else begin
      s2_state <= '0;
    end
    s2_cfg <= '{
        template_id: cfg.template_id,
        venue: cfg.venue,
        key_kind: cfg.key_kind,
        every_change: cfg.every_change
    };
    s2_line_ok <= cfg.enable && ((cfg.arb_mode == ARB_FIRST) ||
                                 (cfg.arb_mode == ARB_A_ONLY && !s1_op.line) ||
                                 (cfg.arb_mode == ARB_B_ONLY && s1_op.line));
    s2_limit <= now_ahead - hole_id_t'(cfg.wait_window);
    s2_cap <= (cfg.ahead_cap > 16'(AHEAD_SHARE)) ? 7'(AHEAD_SHARE) : cfg.ahead_cap[6:0];
  end

  // S2: COMPARES
  chan_state_t   s2_used;
  engine_flags_t s2_flags;

  always_comb begin
    seq_t     s;
    seq_t     e;
    /* verilator lint_off UNUSEDSIGNAL */
    seq_t     distance;  // only its upper bits matter
    /* verilator lint_on UNUSEDSIGNAL */
    hole_id_t margin;
    s                          = s2_op.first;
    e                          = s2_op.last;
    s2_used                    = s2_take_s4 ? s4_state : s2_state;
    distance                   = s - s2_used.next;
    margin                     = s2_limit - s2_used.hole_id;

    s2_flags                   = '0;
    s2_flags.s_lt_next         = s < s2_used.next;
    s2_flags.s_eq_next         = s == s2_used.next;
    s2_flags.e_lt_next         = e < s2_used.next;
    s2_flags.e_eq_next         = e == s2_used.next;
    s2_flags.e_lt_high         = e < s2_used.high;
    s2_flags.e_eq_high         = e == s2_used.high;
    s2_flags.s_gt_high         = s > s2_used.high;
    s2_flags.hole              = s2_used.next < s2_used.high;
    s2_flags.e_lt_run_lo       = e < s2_used.run_lo;
    s2_flags.e_eq_run_lo       = e == s2_used.run_lo;
    s2_flags.s_lt_run_lo       = s < s2_used.run_lo;
    s2_flags.s_gt_run_hi       = s > s2_used.run_hi;
    s2_flags.e_gt_run_hi       = e > s2_used.run_hi;
    s2_flags.high_gt_run_hi    = s2_used.high > s2_used.run_hi;
    s2_flags.e_le_base         = e <= s2_used.base;
    s2_flags.s_eq_base         = s == s2_used.base;
    s2_flags.s_eq_e            = s == e;
    s2_flags.e_gt_prev_end     = e > s2_used.prev_end;
    s2_flags.current           = s2_used.started && (s2_op.session == s2_used.session);
    s2_flags.previous          = s2_used.prev_valid && (s2_op.session == s2_used.prev_session);
    s2_flags.far_ahead         = (distance[SEQ_W-1:31] != '0);
    // Ages past 2^23 cycles read as not late, long after hfh_gap has declared such a hole
    s2_flags.late              = !margin[HOLE_ID_W-1];
    s2_flags.hole_match        = (s2_op.hole_id == s2_used.hole_id);
    s2_flags.run_pages_sum     = s2_used.run_pages + s2_op.pages;
    s2_flags.cap_new           = (7'(s2_op.pages) >= s2_cap);
    s2_flags.cap_ext           = (7'(s2_flags.run_pages_sum) >= s2_cap);
    s2_flags.next_minus_s      = count_t'(s2_used.next[COUNT_W-1:0] - s[COUNT_W-1:0]);
    s2_flags.e_minus_next      = count_t'(e[COUNT_W-1:0] - s2_used.next[COUNT_W-1:0]);
    s2_flags.run_lo_minus_next = count_t'(s2_used.run_lo[COUNT_W-1:0] - s2_used.next[COUNT_W-1:0]);
    s2_flags.run_hi_minus_s    = count_t'(s2_used.run_hi[COUNT_W-1:0] - s[COUNT_W-1:0]);
    s2_flags.e_minus_run_hi    = count_t'(e[COUNT_W-1:0] - s2_used.run_hi[COUNT_W-1:0]);
  end

  always_ff @(posedge clk) begin
    s3_op      <= s2_op;
    s3_state   <= s2_used;
    s3_flags   <= s2_flags;
    s3_line_ok <= s2_line_ok;
    s3_cfg     <= s2_cfg;
  end

  // S3: RULES
  logic [PENDING_W-1:0] pending[CHANNELS];
  logic [CHANNELS-1:0] pending_any;
  pages_t free_after;
  logic page_any;
  logic page_ahead;

  logic rule_decide;
  decide_e rule_action;
  end_kind_e rule_end_kind;
  logic rule_behind;
  ticket_t rule_decision_ticket;
  seq_t rule_kept_first;
  count_t rule_kept_skip;
  count_t rule_kept_count;
  logic rule_page_take;
  logic [1:0] rule_event_valid;
  hole_evt_t rule_events[2];
  logic rule_token_push;
  token_e rule_token_kind;
  seq_t rule_token_first;
  ticket_t rule_token_ticket;
  logic [1:0] rule_defer_push;
  defer_kind_e rule_defer_kind[2];
  ticket_t rule_defer_ticket[2];
  logic [1:0] rule_defer_taken;
  page_t rule_defer_page[2];
  logic [PAGE_W:0] rule_defer_packets[2];
  logic rule_keep_write;
  logic rule_keep_taken;
  page_t rule_keep_page;
  logic rule_link_valid;
  link_t rule_link;
  logic rule_splice_valid;
  splice_t rule_splice;
  logic [3:0] rule_stat_valid;
  logic [3:0] rule_stat_index[4];
  logic rule_stat_port;

  // The page check counts the take of S4, which the buffer's count shows only next cycle
  assign free_after = free_count - pages_t'(s4_valid && s4_page_take);
  assign page_any   = free_valid && (32'(free_after) > WRITER_TAKES);
  assign page_ahead = free_valid && (32'(free_after) > RESERVE_PAGES);

  hfh_arb_rules #(
      .hole_evt_t(hole_evt_t)
  ) u_rules (
      .op             (s3_op),
      .state          (s3_state),
      .flags          (s3_flags),
      .line_ok        (s3_line_ok),
      .pending        (pending_any[index_of(s3_op.channel)]),
      .page_any       (page_any),
      .page_ahead     (page_ahead),
      .now            (now),
      .state_next     (state_next),
      .decide         (rule_decide),
      .action         (rule_action),
      .end_kind       (rule_end_kind),
      .behind         (rule_behind),
      .decision_ticket(rule_decision_ticket),
      .kept_first     (rule_kept_first),
      .kept_skip      (rule_kept_skip),
      .kept_count     (rule_kept_count),
      .page_take      (rule_page_take),
      .event_valid    (rule_event_valid),
      .events         (rule_events),
      .token_push     (rule_token_push),
      .token_kind     (rule_token_kind),
      .token_first    (rule_token_first),
      .token_ticket   (rule_token_ticket),
      .defer_push     (rule_defer_push),
      .defer_kind     (rule_defer_kind),
      .defer_ticket   (rule_defer_ticket),
      .defer_taken    (rule_defer_taken),
      .defer_page     (rule_defer_page),
      .defer_packets  (rule_defer_packets),
      .keep_write     (rule_keep_write),
      .keep_taken     (rule_keep_taken),
      .keep_page      (rule_keep_page),
      .link_valid     (rule_link_valid),
      .link           (rule_link),
      .splice_valid   (rule_splice_valid),
      .splice         (rule_splice),
      .stat_valid     (rule_stat_valid),
      .stat_index     (rule_stat_index),
      .stat_port      (rule_stat_port)
  );

  // The state is written as S4 is loaded, so the register file holds it for an operation read
  // in the next cycle. A host read leaves the word as it is.
  assign state_write = s3_valid && (s3_op.kind != OP_READ);

  // S4: RESULTS
  always_ff @(posedge clk) begin
    s4_kind            <= s3_op.kind;
    s4_port            <= s3_op.port;
    s4_channel         <= s3_op.channel;
    s4_line            <= s3_op.line;
    s4_template        <= s3_op.template_id;
    s4_state           <= state_next;
    s4_hole            <= s3_flags.hole;
    s4_cfg_template    <= s3_cfg.template_id;
    s4_venue           <= s3_cfg.venue;
    s4_key_kind        <= s3_cfg.key_kind;
    s4_every_change    <= s3_cfg.every_change;
    s4_decide          <= rule_decide;
    s4_action          <= rule_action;
    s4_end_kind        <= rule_end_kind;
    s4_behind          <= rule_behind;
    s4_decision_ticket <= rule_decision_ticket;
    s4_kept_first      <= rule_kept_first;
    s4_kept_skip       <= rule_kept_skip;
    s4_kept_count      <= rule_kept_count;
    s4_page_take       <= rule_page_take;
    s4_token_push      <= rule_token_push;
    s4_token_kind      <= rule_token_kind;
    s4_token_first     <= rule_token_first;
    s4_token_ticket    <= rule_token_ticket;
    s4_defer_push      <= rule_defer_push;
    s4_defer_kind      <= rule_defer_kind;
    s4_defer_ticket    <= rule_defer_ticket;
    s4_defer_taken     <= rule_defer_taken;
    s4_defer_page      <= rule_defer_page;
    s4_defer_packets   <= rule_defer_packets;
    s4_keep_write      <= rule_keep_write;
    s4_keep_taken      <= rule_keep_taken;
    s4_keep_page       <= rule_keep_page;
    s4_link_valid      <= rule_link_valid;
    s4_link            <= rule_link;
    s4_splice_valid    <= rule_splice_valid;
    s4_splice          <= rule_splice;
    s4_stat_valid      <= rule_stat_valid;
    for (int i = 0; i < 4; i++) begin
      s4_stat_id[i] <= (i == 1 && rule_stat_port) ? port_stat(s3_op.port, int'(rule_stat_index[i]))
          : chan_stat(s3_op.channel, int'(rule_stat_index[i]));
    end
  end

  // DECISION
  // The first page of a store is the head of the free list in the cycle it is taken.
  always_comb begin
    for (int p = 0; p < int'(PORTS); p++) begin
      decision_valid[p] = s4_valid && s4_decide && (s4_port == port_t'(p));
    end
    decision = '{
        action: s4_action,
        end_kind: s4_end_kind,
        behind: s4_behind,
        ticket: s4_decision_ticket,
        page: free_page,
        first_seq: s4_kept_first,
        skip: s4_kept_skip,
        count: s4_kept_count,
        epoch: s4_state.epoch,
        venue: s4_venue,
        key_kind: s4_key_kind,
        every_change: s4_every_change
    };
  end

  // BUFFER COMMANDS
  assign page_take = s4_valid && s4_page_take;
  assign keep_write = s4_valid && s4_keep_write;
  assign keep_page = s4_keep_taken ? free_page : s4_keep_page;
  assign keep = '{
          channel: s4_channel,
          origin: s4_line ? ORIGIN_B : ORIGIN_A,
          template_id: s4_template,
          epoch: s4_state.epoch,
          first_seq: s4_kept_first,
          skip: s4_kept_skip,
          count: s4_kept_count,
          venue: s4_venue,
          key_kind: s4_key_kind,
          every_change: s4_every_change
      };
  assign link_valid = s4_valid && s4_link_valid;
  assign link = s4_link;
  assign splice_valid = s4_valid && s4_splice_valid;
  assign splice = s4_splice;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      defer_push[i] = s4_valid && s4_defer_push[i];
      defer_item[i] = '{
          kind: s4_defer_kind[i],
          channel: s4_channel,
          ticket: s4_defer_ticket[i],
          first_page: s4_defer_taken[i] ? free_page : s4_defer_page[i],
          packets: s4_defer_packets[i],
          port: s4_port
      };
    end
  end

  // TOKENS
  always_comb begin
    token_push              = s4_valid && s4_token_push;
    token                   = '0;
    token.ticket            = s4_token_ticket;
    token.desc.token        = 1'b1;
    token.desc.token_kind   = s4_token_kind;
    token.desc.channel      = s4_channel;
    token.desc.template_id  = s4_cfg_template;
    token.desc.origin       = ORIGIN_A;
    token.desc.epoch        = s4_state.epoch;
    token.desc.first_seq    = s4_token_first;
    token.desc.venue        = s4_venue;
    token.desc.key_kind     = s4_key_kind;
    token.desc.every_change = s4_every_change;
  end

  // STATISTICS
  always_comb begin
    for (int i = 0; i < int'(ENGINE_STATS); i++) begin
      stat_inc[i] = '0;
    end
    for (int i = 0; i < 4; i++) begin
      stat_inc[i].valid = s4_valid && s4_stat_valid[i];
      stat_inc[i].id    = s4_stat_id[i];
    end
  end

  // HOST READ
  // The response is valid in the cycle of chan_read_done, when hfh_csr takes it.
  assign chan_read_done = s4_valid && (s4_kind == OP_READ);
  always_comb begin
    logic [7:0] ahead_pages;
    ahead_pages = s4_state.run_valid ? 8'(s4_state.run_pages) : 8'd0;
    chan_read_rsp = '{
        next: s4_state.next,
        started: s4_state.started,
        hole: s4_hole,
        ahead_pages: ahead_pages,
        buffer_pages: ahead_pages
    };
  end

  // PENDING ITEMS
  always_comb begin
    for (int c = 0; c < int'(CHANNELS); c++) begin
      pending_any[c] = (pending[c] != '0);
    end
  end

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_pending
    logic [1:0] added;
    logic       done;
    assign added = (s4_valid && index_of(
        s4_channel
    ) == index_t'(channel)) ? 2'(s4_token_push) + 2'(s4_defer_push[0]) + 2'(s4_defer_push[1]) :
        2'd0;
    assign done = item_done_valid && (index_of(item_done.channel) == index_t'(channel));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending[channel] <= '0;
      end else begin
        pending[channel] <= pending[channel] + PENDING_W'(added) - PENDING_W'(done);
      end
    end
  end

  // HOLE EVENT FIFO
  // The events of an operation are written as a pair, one per bank, in the cycle S4 is loaded.
  // Each entry holds a valid bit per event, and the output shows the pair's events in turn.
  logic [EVENT_PTR_W-1:0] event_write;
  logic [EVENT_PTR_W-1:0] event_read;
  logic [EVENT_COUNT_W-1:0] event_stored;  // pairs in the banks not yet read out
  logic event_shown;  // a pair sits at the bank outputs
  logic event_second;  // its first event has gone
  logic event_push;
  logic event_load;
  logic event_pop;
  logic event_pair_done;
  logic show_first;
  logic [EVENT_ENTRY_W-1:0] bank_rdata[2];
  hole_evt_t bank_event[2];
  logic bank_valid[2];

  assign event_push = s3_valid && (rule_event_valid != '0);

  for (genvar bank = 0; bank < 2; bank++) begin : g_event_bank
    hfh_ram_rf #(
        .DEPTH(EVENT_DEPTH),
        .WIDTH(EVENT_ENTRY_W)
    ) u_bank (
        .write_clk (clk),
        .write     (event_push),
        .write_addr(event_write),
        .wdata     ({rule_event_valid[bank], rule_events[bank]}),
        .read_clk  (clk),
        .read      (event_load),
        .read_addr (event_read),
        .rdata     (bank_rdata[bank])
    );
    assign bank_valid[bank] = bank_rdata[bank][EVENT_ENTRY_W-1];
    assign bank_event[bank] = hole_evt_t'(bank_rdata[bank][EVENT_ENTRY_W-2:0]);
  end

  assign show_first      = !event_second && bank_valid[0];
  assign hole_evt_valid  = event_shown;
  assign hole_evt        = show_first ? bank_event[0] : bank_event[1];
  assign event_pop       = event_shown && hole_evt_ready;
  assign event_pair_done = event_pop && (!show_first || !bank_valid[1]);
  assign event_load      = (event_stored != '0) && (!event_shown || event_pair_done);
  assign event_used      = event_stored + EVENT_COUNT_W'(event_shown);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_write  <= '0;
      event_read   <= '0;
      event_stored <= '0;
      event_shown  <= 1'b0;
      event_second <= 1'b0;
    end else begin
      event_write  <= event_write + EVENT_PTR_W'(event_push);
      event_read   <= event_read + EVENT_PTR_W'(event_load);
      event_stored <= event_stored + EVENT_COUNT_W'(event_push) - EVENT_COUNT_W'(event_load);
      if (event_load) begin
        event_shown  <= 1'b1;
        event_second <= 1'b0;
      end else if (event_pair_done) begin
        event_shown <= 1'b0;
      end else if (event_pop) begin
        event_second <= 1'b1;
      end
    end
  end

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n) event_used <= EVENT_COUNT_W'(EVENT_DEPTH))
  else $error("hfh_arb_engine: hole event FIFO overflow");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {take_head, take_end, take_report, take_declare, take_read}
  ))
  else $error("hfh_arb_engine: two operations issued in one cycle");
  assert property (@(posedge clk) disable iff (!rst_n) issue && s1_valid |-> index_of(
      op_in.channel
  ) != index_of(
      s1_op.channel
  ))
  else $error("hfh_arb_engine: an operation issued behind one of its channel");
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid && s4_valid |-> index_of(
      s3_op.channel
  ) != index_of(
      s4_channel
  ))
  else $error("hfh_arb_engine: S3 and S4 hold one channel");
  assert property (@(posedge clk) disable iff (!rst_n) page_take |-> free_valid)
  else $error("hfh_arb_engine: page taken from an empty free list");
  assert property (@(posedge clk) disable iff (!rst_n) token_push |-> token_free != '0)
  else $error("hfh_arb_engine: token pushed into a full queue");
  assert property (@(posedge clk) disable iff (!rst_n)
                   32'(defer_push[0]) + 32'(defer_push[1]) <= 32'(defer_free))
  else $error("hfh_arb_engine: deferred item pushed into a full queue");
  assert property (@(posedge clk) disable iff (!rst_n) defer_push[1] |-> defer_push[0])
  else $error("hfh_arb_engine: deferred items out of order");
  assert property (@(posedge clk) disable iff (!rst_n) item_done_valid |-> pending[index_of(
      item_done.channel
  )] != '0)
  else $error("hfh_arb_engine: item done for a channel with nothing pending");
  assert property (@(posedge clk) disable iff (!rst_n)
                   s4_valid && s4_state.started |-> !(s4_state.high < s4_state.next))
  else $error("hfh_arb_engine: highest end below next");
  assert property (@(posedge clk) disable iff (!rst_n)
                   s4_valid && s4_state.started && s4_state.run_valid |->
                   s4_state.next < s4_state.run_lo && s4_state.run_lo < s4_state.run_hi &&
                   !(s4_state.high < s4_state.run_hi))
  else $error("hfh_arb_engine: buffered run outside (next, high]");
  assert property (@(posedge clk) disable iff (!rst_n) hole_evt_valid && !hole_evt_ready |=>
                   hole_evt_valid && $stable(
      hole_evt
  ))
  else $error("hfh_arb_engine: hole event withdrawn");
`endif

endmodule
