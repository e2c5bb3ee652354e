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
    input  hfh_arb_pkg::head_t                 head           [PORTS],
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
    input  hfh_arb_pkg::end_req_t              store_end,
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
    input  hfh_arb_pkg::pages_t  free_count,
    output logic                 page_take,
    output logic                 keep_write,
    output logic                 keep_taken,    // the page is the free list head, taken now
    output hfh_arb_pkg::page_t   keep_page,
    output hfh_arb_pkg::keep_t   keep,
    output logic                 link_valid,
    output hfh_arb_pkg::link_t   link,
    output logic                 splice_valid,
    output hfh_arb_pkg::splice_t splice,

    output logic                     [             1:0] defer_push,
    output hfh_arb_pkg::defer_item_t                    defer_item [2],
    output logic                     [             1:0] defer_taken,     // first page taken now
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
  localparam int unsigned STATE_W = $bits(chan_state_t);
  localparam int unsigned CFG_W = $bits(cfg_word_t);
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

  // s + count as a short sum and an increment of the upper bits, which maps to fewer cells than
  // the adder library's 64-bit adder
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

  // PIPELINE REGISTERS
  logic s1_valid;
  engine_op_t s1_op;
  logic s2_valid;
  engine_op_t s2_op;
  logic s2_known;  // the state word was written since reset
  logic s2_cfg_known;
  logic s2_take_s4;  // the channel's operation two ahead is in S4 during this one's S2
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
  // An operation counts what its kind can produce until its pushes show in the queue counts,
  // which for hole events is from S4 on and for tokens and deferred items the cycle after S4.
  // The counts in flight are kept in registers, so that the room compares start from flops. No
  // operation is taken in reset or in the first cycle after it.
  logic [EVENT_COUNT_W-1:0] event_used;
  logic alive;
  logic room;
  logic room_defer;
  logic room_defers;
  logic report_room;
  engine_need_t need_in;
  engine_need_t s1_need;
  engine_need_t s2_need;
  engine_need_t s3_need;
  logic s4_need_token;
  logic [1:0] s4_need_defers;
  logic [2:0] flight_events;  // S1 to S3
  logic [2:0] flight_tokens;  // S1 to S4
  logic [3:0] flight_defers;  // S1 to S4

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive          <= 1'b0;
      s1_need        <= '0;
      s2_need        <= '0;
      s3_need        <= '0;
      s4_need_token  <= 1'b0;
      s4_need_defers <= '0;
      flight_events  <= '0;
      flight_tokens  <= '0;
      flight_defers  <= '0;
    end else begin
      alive          <= 1'b1;
      s1_need        <= need_in;
      s2_need        <= s1_need;
      s3_need        <= s2_need;
      s4_need_token  <= s3_need.token;
      s4_need_defers <= s3_need.defers;
      flight_events  <= flight_events + 3'(need_in.event_pair) - 3'(s3_need.event_pair);
      flight_tokens  <= flight_tokens + 3'(need_in.token) - 3'(s4_need_token);
      flight_defers  <= flight_defers + 4'(need_in.defers) - 4'(s4_need_defers);
    end
  end

  always_comb begin
    logic [4:0] events;
    events = 5'(event_used) + 5'(flight_events);
    room = alive && (events + 5'(REPORT_RESERVE) < 5'(EVENT_DEPTH)) &&
        (5'(token_free) > 5'(flight_tokens) + 5'(REPORT_RESERVE));
    room_defer = (5'(defer_free) > 5'(flight_defers));
    room_defers = (5'(defer_free) > 5'(flight_defers) + 5'd1);
    report_room = alive && (events < 5'(EVENT_DEPTH)) && (5'(token_free) > 5'(flight_tokens));
  end

  // S0: ISSUE
  logic       issue;
  engine_op_t op_in;

  hfh_arb_engine_issue #(
      .CFG          (CFG),
      .declare_cmd_t(declare_cmd_t),
      .abort_rpt_t  (abort_rpt_t)
  ) u_issue (
      .clk              (clk),
      .rst_n            (rst_n),
      .alive            (alive),
      .room             (room),
      .room_defer       (room_defer),
      .room_defers      (room_defers),
      .report_room      (report_room),
      .ahead_valid      (s1_valid),
      .ahead_channel    (s1_op.channel),
      .head_valid       (head_valid),
      .head_ready       (head_ready),
      .head             (head),
      .end_req          (end_req),
      .store_end        (store_end),
      .end_valid        (end_valid),
      .end_ready        (end_ready),
      .store_end_valid  (store_end_valid),
      .store_end_ready  (store_end_ready),
      .abort_rpt_valid  (abort_rpt_valid),
      .abort_rpt_ready  (abort_rpt_ready),
      .abort_rpt        (abort_rpt),
      .declare_cmd_valid(declare_cmd_valid),
      .declare_cmd_ready(declare_cmd_ready),
      .declare_cmd      (declare_cmd),
      .chan_read_valid  (chan_read_valid),
      .chan_read_ready  (chan_read_ready),
      .chan_read_channel(chan_read_channel),
      .issue            (issue),
      .op               (op_in),
      .need             (need_in)
  );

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
  // Words never written since reset read as a channel with no session and no items.
  chan_state_t   s2_used;
  engine_flags_t s2_flags;
  cfg_word_t     s2_cfg;
  logic          s2_line_ok;

  always_comb begin
    s2_used = chan_state_t'(state_rdata);
    if (!s2_known) begin
      s2_used.started    = 1'b0;
      s2_used.confirmed  = 1'b0;
      s2_used.announced  = 1'b0;
      s2_used.prev_valid = 1'b0;
      s2_used.epoch      = 1'b0;
      s2_used.next       = '0;
      s2_used.high       = '0;
      s2_used.run_valid  = 1'b0;
      s2_used.ticket     = '0;
    end
    if (s2_take_s4) begin
      s2_used = s4_state;
    end
    s2_cfg = s2_cfg_known ? cfg_word_t'(cfg_rdata) : '0;
  end

  hfh_arb_engine_compare u_compare (
      .op      (s2_op),
      .cfg     (s2_cfg),
      .state   (s2_used),
      .now_late(now_late),
      .flags   (s2_flags),
      .line_ok (s2_line_ok)
  );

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
  always_comb begin
    for (int p = 0; p < int'(PORTS); p++) begin
      decision_valid[p] = s4_valid && s4_decide && (s4_port == port_t'(p));
    end
    decision = '{
        action: s4_action,
        end_kind: s4_end_kind,
        behind: s4_behind,
        ticket: s4_decision_ticket,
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
  // A page taken in S4 is the free list head, which the buffer and the ports read for themselves.
  // Only the taken flags go out, so that no path runs from free_page through the engine.
  assign page_take = s4_valid && s4_page_take;
  assign keep_write = s4_valid && s4_keep_write;
  assign keep_taken = s4_keep_taken;
  assign keep_page = s4_keep_page;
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
      defer_taken[i] = s4_defer_taken[i];
      defer_item[i] = '{
          kind: s4_defer_kind[i],
          channel: s4_channel,
          ticket: s4_defer_ticket[i],
          first_page: s4_defer_page[i],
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

  logic [1:0] pending_added;
  logic [CHANNELS-1:0] pushed_bit;
  logic [CHANNELS-1:0] done_bit;

  assign pending_added = 2'(s4_token_push) + 2'(s4_defer_push[0]) + 2'(s4_defer_push[1]);
  assign pushed_bit = s4_valid ? channel_bit(s4_channel) : '0;
  assign done_bit = item_done_valid ? channel_bit(item_done.channel) : '0;

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_pending
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending[channel] <= '0;
      end else begin
        pending[channel] <= pending[channel] +
            (pushed_bit[channel] ? PENDING_W'(pending_added) : '0) - PENDING_W'(done_bit[channel]);
      end
    end
  end

  // HOLE EVENT FIFO
  // The events of an operation enter as S4 is loaded.
  hfh_arb_engine_events #(
      .hole_evt_t(hole_evt_t)
  ) u_events (
      .clk           (clk),
      .rst_n         (rst_n),
      .push          (s3_valid && (rule_event_valid != '0)),
      .push_valid    (rule_event_valid),
      .push_events   (rule_events),
      .hole_evt_valid(hole_evt_valid),
      .hole_evt_ready(hole_evt_ready),
      .hole_evt      (hole_evt),
      .used          (event_used)
  );

  // ASSERTIONS
`ifdef HFH_ASSERT
  logic [CHAN_IDX_W-1:0] s3_index;
  logic [CHAN_IDX_W-1:0] s4_index;
  logic [CHAN_IDX_W-1:0] done_index;
  logic [1:0] defers;

  assign s3_index   = index_of(s3_op.channel);
  assign s4_index   = index_of(s4_channel);
  assign done_index = index_of(item_done.channel);
  assign defers     = 2'(defer_push[0]) + 2'(defer_push[1]);

  assert property (@(posedge clk) disable iff (!rst_n) event_used <= EVENT_COUNT_W'(EVENT_DEPTH))
  else $error("hfh_arb_engine: hole event FIFO overflow");
  assert property (@(posedge clk) disable iff (!rst_n)
                   s3_valid && s4_valid |-> s3_index != s4_index)
  else $error("hfh_arb_engine: S3 and S4 hold one channel");
  assert property (@(posedge clk) disable iff (!rst_n) page_take |-> free_valid)
  else $error("hfh_arb_engine: page taken from an empty free list");
  assert property (@(posedge clk) disable iff (!rst_n) token_push |-> token_free != '0)
  else $error("hfh_arb_engine: token pushed into a full queue");
  assert property (@(posedge clk) disable iff (!rst_n) 5'(defers) <= 5'(defer_free))
  else $error("hfh_arb_engine: deferred item pushed into a full queue");
  assert property (@(posedge clk) disable iff (!rst_n)
                   s3_valid && (rule_event_valid != '0) |-> s3_need.event_pair)
  else $error("hfh_arb_engine: hole events of an operation that reserved none");
  assert property (@(posedge clk) disable iff (!rst_n)
                   s3_valid && rule_token_push |-> s3_need.token)
  else $error("hfh_arb_engine: token of an operation that reserved none");
  assert property (@(posedge clk) disable iff (!rst_n)
                   s3_valid |-> 2'(rule_defer_push[0]) + 2'(rule_defer_push[1]) <= s3_need.defers)
  else $error("hfh_arb_engine: more deferred items than the operation reserved");
  assert property (@(posedge clk) disable iff (!rst_n)
                   flight_defers == 4'(s1_need.defers) + 4'(s2_need.defers) + 4'(s3_need.defers) +
                   4'(s4_need_defers))
  else $error("hfh_arb_engine: deferred items in flight miscounted");
  assert property (@(posedge clk) disable iff (!rst_n) defer_push[1] |-> defer_push[0])
  else $error("hfh_arb_engine: deferred items out of order");
  assert property (@(posedge clk) disable iff (!rst_n)
                   item_done_valid |-> pending[done_index] != '0)
  else $error("hfh_arb_engine: item done for a channel with nothing pending");
  assert property (@(posedge clk) disable iff (!rst_n)
                   s4_valid && s4_state.started |-> !(s4_state.high < s4_state.next))
  else $error("hfh_arb_engine: highest end below next");
  assert property (@(posedge clk) disable iff (!rst_n)
                   s4_valid && s4_state.started && s4_state.run_valid |->
                   s4_state.next < s4_state.run_lo && s4_state.run_lo < s4_state.run_hi &&
                   !(s4_state.high < s4_state.run_hi))
  else $error("hfh_arb_engine: buffered run outside (next, high]");
`endif

endmodule
