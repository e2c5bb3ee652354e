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

  function automatic logic [CHANNELS-1:0] channel_bit(input chan_t channel);
    return CHANNELS'(1) << index_of(channel);
  endfunction

  // SEQUENCE ARITHMETIC
  // Compares are written as trees and short sums as ripple chains. Left to the adder library,
  // every 64-bit compare became a Kogge-Stone subtracter several times the size of its tree.

  // {a < b, a == b}
  function automatic logic [1:0] order(input seq_t a, input seq_t b);
    logic [SEQ_W-1:0] below;
    logic [SEQ_W-1:0] same;
    below = ~a & b;
    same  = ~(a ^ b);
    for (int span = 1; span < int'(SEQ_W); span = 2 * span) begin
      for (int low = 0; low + span < int'(SEQ_W); low = low + 2 * span) begin
        below[low] = below[low+span] || (same[low+span] && below[low]);
        same[low]  = same[low+span] && same[low];
      end
    end
    return {below[0], same[0]};
  endfunction

  function automatic count_t difference(input count_t a, input count_t b);
    count_t result;
    logic   carry;
    carry = 1'b1;
    for (int i = 0; i < int'(COUNT_W); i++) begin
      result[i] = a[i] ^ ~b[i] ^ carry;
      carry     = (a[i] && ~b[i]) || (carry && (a[i] ^ ~b[i]));
    end
    return result;
  endfunction

  // s + count: a short sum and an increment of the upper bits
  function automatic seq_t packet_end(input seq_t first, input count_t count);
    seq_t result;
    logic carry;
    carry = 1'b0;
    for (int i = 0; i < int'(COUNT_W); i++) begin
      result[i] = first[i] ^ count[i] ^ carry;
      carry     = (first[i] && count[i]) || (carry && (first[i] ^ count[i]));
    end
    for (int i = COUNT_W; i < int'(SEQ_W); i++) begin
      result[i] = first[i] ^ carry;
      carry     = carry && first[i];
    end
    return result;
  endfunction

  // next + 2^31, or all ones where that passes the top of the sequence space
  function automatic seq_t far_mark(input seq_t next);
    seq_t result;
    logic carry;
    result = next;
    carry  = 1'b1;
    for (int i = 31; i < int'(SEQ_W); i++) begin
      result[i] = next[i] ^ carry;
      carry     = carry && next[i];
    end
    return carry ? '1 : result;
  endfunction

  // PIPELINE REGISTERS
  logic s1_valid;
  engine_op_t s1_op;
  logic s2_valid;
  engine_op_t s2_op;
  logic s2_known;  // the state word was written since reset
  logic s2_cfg_known;
  logic s2_take_s4;  // the op ahead of this one, same channel, is in S4 now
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
  // Holes are named by the count in S3 of the operation that opens them. The copy three ahead
  // lets S2 form the count in S3 less a hole's name and window with one carry chain.
  hole_id_t now;
  hole_id_t now_late;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now      <= '0;
      now_late <= hole_id_t'(3);
    end else begin
      now      <= now + 1'b1;
      now_late <= now_late + 1'b1;
    end
  end

  // ROOM FOR RESULTS
  // Every operation in S1 to S3 may still push two hole events, one token and two deferred items.
  // Pushes of S4 are known exactly, and the event FIFO already counts what S3 wrote before.
  logic [EVENT_COUNT_W-1:0] event_used;
  logic room;

  always_comb begin
    logic [5:0] ahead;
    logic [5:0] s4_defers;
    ahead = 6'(s1_valid) + 6'(s2_valid) + 6'(s3_valid);
    s4_defers = s4_valid ? 6'(s4_defer_push[0]) + 6'(s4_defer_push[1]) : 6'd0;
    room = (6'(event_used) + ahead < 6'(EVENT_DEPTH)) &&
        (6'(token_free) > ahead + 6'(s4_valid && s4_token_push)) &&
        (6'(defer_free) >= 6'(2) * ahead + s4_defers + 6'd2);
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

  // The operation is gathered from the one source taken by a one-hot AND-OR, which maps to far
  // fewer cells than a priority chain of twelve wide sources.
  localparam int unsigned OP_W = $bits(engine_op_t);

  // The header's e is formed again in S1
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic engine_op_t head_op(input head_t source, input port_t port);
    engine_op_t op;
    op              = '0;
    op.kind         = OP_HEAD;
    op.port         = port;
    op.channel      = source.channel;
    op.line         = source.line;
    op.template_id  = source.template_id;
    op.short_packet = source.short_packet;
    op.first        = source.first;
    op.count        = source.count;
    op.session      = source.session;
    return op;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic engine_op_t end_op(input end_req_t source, input port_t port);
    engine_op_t op;
    op             = '0;
    op.kind        = OP_END;
    op.port        = port;
    op.channel     = source.head.channel;
    op.line        = source.head.line;
    op.template_id = source.head.template_id;
    op.first       = source.head.first;
    op.count       = source.head.count;
    op.session     = source.head.session;
    op.end_kind    = source.kind;
    op.aborted     = source.aborted;
    op.no_page     = source.no_page;
    op.first_page  = source.first_page;
    op.last_page   = source.last_page;
    op.pages       = source.pages;
    return op;
  endfunction

  always_comb begin
    engine_op_t report_op;
    engine_op_t declare_op;
    engine_op_t read_op;
    report_op = '0;
    report_op.kind = OP_REPORT;
    report_op.channel = abort_rpt.channel;
    report_op.first = abort_rpt.first_missing;
    report_op.last = abort_rpt.packet_end;
    report_op.delivered_any = abort_rpt.delivered_any;
    report_op.malformed = abort_rpt.malformed;
    report_op.replay = abort_rpt.replay;
    report_op.epoch = abort_rpt.epoch;
    declare_op = '0;
    declare_op.kind = OP_DECLARE;
    declare_op.channel = declare_cmd.channel;
    declare_op.hole_id = declare_cmd.hole_id;
    read_op = '0;
    read_op.kind = OP_READ;
    read_op.channel = chan_read_channel;

    op_in = (report_op & {OP_W{take_report}}) | (declare_op & {OP_W{take_declare}}) |
        (read_op & {OP_W{take_read}});
    for (int p = 0; p < int'(PORTS); p++) begin
      op_in = op_in | (head_op(head[p], port_t'(p)) & {OP_W{head_ready[p]}}) |
          (end_op(end_req[p], port_t'(p)) & {OP_W{end_ready[p]}}) |
          (end_op(store_end[p], port_t'(p)) & {OP_W{store_end_ready[p]}});
    end
  end

  // S1: REGISTER FILE READS
  // The files are read from the S1 register, and their outputs hold the words through S2.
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
      .read      (s1_valid),
      .read_addr (index_of(s1_op.channel)),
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
      .read      (s1_valid),
      .read_addr (index_of(s1_op.channel)),
      .rdata     (cfg_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_known <= '0;
      cfg_known   <= '0;
    end else begin
      state_known <= state_known | (state_write ? channel_bit(s3_op.channel) : '0);
      cfg_known   <= cfg_known | (cfg_write ? channel_bit(cfg_write_channel) : '0);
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

  // An operation two behind its channel's last one reads the register file in the cycle that
  // one's state is written, and takes the state from S4 in S2 instead. Three or more behind, it
  // reads the new word.
  always_ff @(posedge clk) begin
    s2_op <= s1_op;
    if (s1_op.kind != OP_REPORT) begin
      s2_op.last <= packet_end(s1_op.first, s1_op.count);
    end
    s2_take_s4   <= s3_valid && (index_of(s3_op.channel) == index_of(s1_op.channel));
    s2_known     <= state_known[index_of(s1_op.channel)];
    s2_cfg_known <= cfg_known[index_of(s1_op.channel)];
  end

  // S2: COMPARES
  chan_state_t         s2_used;
  engine_flags_t       s2_flags;
  cfg_word_t           s2_cfg;
  logic                s2_line_ok;
  logic          [6:0] s2_cap;

  always_comb begin
    s2_cfg = s2_cfg_known ? cfg_word_t'(cfg_rdata) : '0;
    s2_line_ok = s2_cfg.enable && ((s2_cfg.arb_mode == ARB_FIRST) ||
                                   (s2_cfg.arb_mode == ARB_A_ONLY && !s2_op.line) ||
                                   (s2_cfg.arb_mode == ARB_B_ONLY && s2_op.line));
    s2_cap = (s2_cfg.ahead_cap > 16'(AHEAD_SHARE)) ? 7'(AHEAD_SHARE) : s2_cfg.ahead_cap[6:0];
  end

  always_comb begin
    seq_t                     s;
    seq_t                     e;
    logic     [          1:0] s_next;
    logic     [          1:0] e_next;
    logic     [          1:0] e_high;
    logic     [          1:0] s_high;
    logic     [          1:0] e_run_lo;
    logic     [          1:0] s_run_hi;
    logic     [          1:0] e_run_hi;
    logic     [          1:0] high_run_hi;
    logic     [          1:0] e_base;
    logic     [          1:0] e_prev_end;
    // Only the less-than half of these is read
    /* verilator lint_off UNUSEDSIGNAL */
    logic     [          1:0] s_run_lo;
    logic     [          1:0] s_far;
    logic     [          1:0] next_high;
    /* verilator lint_on UNUSEDSIGNAL */
    hole_id_t                 window;
    hole_id_t                 sum;
    logic     [HOLE_ID_W-2:0] carry;
    hole_id_t                 margin;
    s = s2_op.first;
    e = s2_op.last;
    s2_used = s2_take_s4 ? s4_state : (s2_known ? chan_state_t'(state_rdata) : '0);
    s_next = order(s, s2_used.next);
    e_next = order(e, s2_used.next);
    e_high = order(e, s2_used.high);
    s_high = order(s, s2_used.high);
    e_run_lo = order(e, s2_used.run_lo);
    s_run_lo = order(s, s2_used.run_lo);
    s_run_hi = order(s, s2_used.run_hi);
    e_run_hi = order(e, s2_used.run_hi);
    high_run_hi = order(s2_used.high, s2_used.run_hi);
    e_base = order(e, s2_used.base);
    e_prev_end = order(e, s2_used.prev_end);
    s_far = order(s, far_mark(s2_used.next));
    next_high = order(s2_used.next, s2_used.high);

    // Count in S3 less the hole's name less the window, one carry-save step ahead of the add
    window = ~hole_id_t'(s2_cfg.wait_window);
    sum = now_late ^ ~s2_used.hole_id ^ window;
    carry    = (HOLE_ID_W-1)'((now_late & ~s2_used.hole_id) | (now_late & window) |
                              (~s2_used.hole_id & window));
    margin = sum + {carry, 1'b0};

    s2_flags = '0;
    s2_flags.s_lt_next = s_next[1];
    s2_flags.s_eq_next = s_next[0];
    s2_flags.e_lt_next = e_next[1];
    s2_flags.e_eq_next = e_next[0];
    s2_flags.e_lt_high = e_high[1];
    s2_flags.e_eq_high = e_high[0];
    s2_flags.s_gt_high = !s_high[1] && !s_high[0];
    s2_flags.hole = next_high[1];
    s2_flags.e_lt_run_lo = e_run_lo[1];
    s2_flags.e_eq_run_lo = e_run_lo[0];
    s2_flags.s_lt_run_lo = s_run_lo[1];
    s2_flags.s_gt_run_hi = !s_run_hi[1] && !s_run_hi[0];
    s2_flags.e_gt_run_hi = !e_run_hi[1] && !e_run_hi[0];
    s2_flags.high_gt_run_hi = !high_run_hi[1] && !high_run_hi[0];
    s2_flags.e_le_base = e_base[1] || e_base[0];
    s2_flags.s_eq_base = (s == s2_used.base);
    s2_flags.s_eq_e = (s == e);
    s2_flags.e_gt_prev_end = !e_prev_end[1] && !e_prev_end[0];
    s2_flags.current = s2_used.started && (s2_op.session == s2_used.session);
    s2_flags.previous = s2_used.prev_valid && (s2_op.session == s2_used.prev_session);
    s2_flags.far_ahead = !s_far[1];
    // Ages past 2^23 cycles read as not late, long after hfh_gap has declared such a hole
    s2_flags.late = !margin[HOLE_ID_W-1];
    s2_flags.hole_match = (s2_op.hole_id == s2_used.hole_id);
    s2_flags.run_pages_sum = s2_used.run_pages + s2_op.pages;
    s2_flags.cap_new = (7'(s2_op.pages) >= s2_cap);
    s2_flags.cap_ext = (7'(s2_flags.run_pages_sum) >= s2_cap);
    s2_flags.next_minus_s = difference(s2_used.next[COUNT_W-1:0], s[COUNT_W-1:0]);
    s2_flags.e_minus_next = difference(e[COUNT_W-1:0], s2_used.next[COUNT_W-1:0]);
    s2_flags.run_lo_minus_next = difference(s2_used.run_lo[COUNT_W-1:0], s2_used.next[COUNT_W-1:0]);
    s2_flags.run_hi_minus_s = difference(s2_used.run_hi[COUNT_W-1:0], s[COUNT_W-1:0]);
    s2_flags.e_minus_run_hi = difference(e[COUNT_W-1:0], s2_used.run_hi[COUNT_W-1:0]);
  end

  always_ff @(posedge clk) begin
    s3_op <= s2_op;
    s3_state <= s2_used;
    s3_flags <= s2_flags;
    s3_line_ok <= s2_line_ok;
    s3_cfg <= '{
        template_id: s2_cfg.template_id,
        venue: s2_cfg.venue,
        key_kind: s2_cfg.key_kind,
        every_change: s2_cfg.every_change
    };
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

  // One adder serves the pushes of S4 and one the merge's completion. When both name one
  // channel, the first takes the completion as well.
  logic [1:0] pending_added;
  logic pending_same;
  logic [PENDING_W-1:0] pending_pushed;
  logic [PENDING_W-1:0] pending_done;

  assign pending_added = 2'(s4_token_push) + 2'(s4_defer_push[0]) + 2'(s4_defer_push[1]);
  assign pending_same = item_done_valid && (index_of(item_done.channel) == index_of(s4_channel));
  assign pending_pushed = pending[index_of(
      s4_channel
  )] + PENDING_W'(pending_added) - PENDING_W'(pending_same);
  assign pending_done = pending[index_of(item_done.channel)] - 1'b1;

  logic [CHANNELS-1:0] pushed_bit;
  logic [CHANNELS-1:0] done_bit;

  assign pushed_bit = s4_valid ? channel_bit(s4_channel) : '0;
  assign done_bit   = item_done_valid ? channel_bit(item_done.channel) : '0;

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_pending
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending[channel] <= '0;
      end else if (pushed_bit[channel]) begin
        pending[channel] <= pending_pushed;
      end else if (done_bit[channel]) begin
        pending[channel] <= pending_done;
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
