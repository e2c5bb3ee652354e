// Decision engine: channel state RAM read and written once per operation, one operation every two cycles.
module hfh_arb_engine #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    parameter type hole_evt_t = hfh_pkg::hole_evt_t,
    parameter type declare_cmd_t = hfh_pkg::declare_cmd_t,
    parameter type abort_rpt_t = hfh_pkg::abort_rpt_t,
    localparam int unsigned PORTS = CFG.ports,
    localparam int unsigned CHANNELS = CFG.channels
) (
    input logic clk,
    input logic rst_n,

    // Channel configuration read in E0, its word back in E1
    output logic               cfg_read,
    output hfh_pkg::chan_t     cfg_read_channel,
    input  hfh_pkg::chan_cfg_t cfg_rdata,

    // Headers and packet ends from the ports
    input  logic                   [PORTS-1:0] head_valid,
    output logic                   [PORTS-1:0] head_ready,
    input  hfh_arb_pkg::head_t                 head          [PORTS],
    output logic                   [PORTS-1:0] decision_valid,
    output hfh_arb_pkg::decision_t             decision,
    input  logic                   [PORTS-1:0] end_valid,
    output logic                   [PORTS-1:0] end_ready,
    input  hfh_arb_pkg::end_req_t              end_req       [PORTS],

    // hfh_gap
    input  logic         declare_cmd_valid,
    output logic         declare_cmd_ready,
    input  declare_cmd_t declare_cmd,
    output logic         hole_evt_valid,
    input  logic         hole_evt_ready,
    output hole_evt_t    hole_evt,

    // hfh_split, paired with what the merge saw
    input  logic                 abort_rpt_valid,
    output logic                 abort_rpt_ready,
    input  abort_rpt_t           abort_rpt,
    input  logic                 expect_valid,
    input  hfh_arb_pkg::expect_t expect_head,
    output logic                 expect_pop,

    // A replay packet that ended before its first kept message
    input  logic                  replay_end_valid,
    output logic                  replay_end_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  hfh_arb_pkg::end_req_t replay_end,
    /* verilator lint_on UNUSEDSIGNAL */

    // Buffer commands, one cycle after the operation takes effect
    input  logic                  [4:0] park_free,
    output logic                  [1:0] park_valid,
    output hfh_arb_pkg::park_t          parks             [2],
    output logic                  [2:0] relabel_valid,
    output hfh_arb_pkg::relabel_t       relabels          [3],
    output logic                  [1:0] link_valid,
    output hfh_arb_pkg::link_t          links             [2],
    input  logic                        session_sent_valid,
    // The reduced build indexes fewer channels than the field can name
    /* verilator lint_off UNUSEDSIGNAL */
    input  hfh_pkg::chan_t              session_sent,
    input  logic                        page_freed_valid,       // the release reader left a page
    input  hfh_pkg::chan_t              page_freed_channel,
    /* verilator lint_on UNUSEDSIGNAL */

    // Host reads of a channel's state
    input  logic                    chan_read_valid,
    output logic                    chan_read_ready,
    input  hfh_pkg::chan_t          chan_read_channel,
    output logic                    chan_read_done,
    output hfh_pkg::chan_read_rsp_t chan_read_rsp,

    output hfh_pkg::stat_inc_t stat_inc[hfh_arb_pkg::ENGINE_STATS]
);

  import hfh_pkg::*;
  import hfh_arb_pkg::*;

  localparam int unsigned CHAN_IDX_W = clog2_min1(CHANNELS);
  localparam int unsigned PORT_IDX_W = clog2_min1(PORTS);
  localparam int unsigned AGE_W = 4;
  localparam int unsigned EVENT_COUNT_W = $clog2(EVENT_DEPTH + 1);
  localparam int unsigned EVENT_PTR_W = $clog2(EVENT_DEPTH);

  // PIPELINE REGISTERS
  logic e1_valid;
  op_t e1_op;
  logic e2_valid;
  op_t e2_op;
  chan_state_t e2_state;
  chan_cfg_t e2_cfg;
  logic e3_valid;
  op_t e3_op;
  chan_state_t e3_state;
  chan_cfg_t e3_cfg;
  compare_t e3_cmp;
  logic e4_valid;

  // STATE RAM AND PER-CHANNEL FLAGS
  logic ram_enable;
  logic ram_write;
  logic [CHAN_IDX_W-1:0] ram_addr;
  chan_state_t ram_rdata;
  logic [CHANNELS-1:0] chan_known;
  logic [CHANNELS-1:0] session_pending;
  ticket_t session_ticket[CHANNELS];
  logic [3:0] queued_open[CHANNELS];  // admitted packets being stored
  pages_t release_pages[CHANNELS];  // parked pages not yet read out
  pages_t release_add;
  logic behind_now;
  opened_t now;

  // ISSUE
  logic can_issue;
  logic issue;
  op_t op_in;
  logic [PORT_IDX_W-1:0] head_pick;
  logic [PORT_IDX_W-1:0] end_pick;
  logic any_head;
  logic any_end;
  logic [PORT_IDX_W-1:0] head_rr;
  logic [PORT_IDX_W-1:0] end_rr;
  logic [AGE_W-1:0] other_age;
  logic take_head;
  logic take_abort;
  logic take_replay_end;
  logic take_declare;
  logic take_end;
  logic take_read;
  logic [2:0] in_flight;

  // RULES
  chan_state_t rule_state;
  decision_t rule_decision;
  logic [1:0] rule_event_valid;
  hfh_pkg::hole_evt_t rule_events[2];
  logic [1:0] rule_park_valid;
  park_t rule_parks[2];
  logic [2:0] rule_relabel_valid;
  relabel_t rule_relabels[3];
  logic [1:0] rule_link_valid;
  link_t rule_links[2];
  logic [3:0] rule_stat_valid;
  logic [STAT_ID_W-1:0] rule_stat_ids[4];
  logic rule_session_mark;

  // EVENT FIFO
  hfh_pkg::hole_evt_t event_cells[EVENT_DEPTH];
  logic [EVENT_PTR_W-1:0] event_read;
  logic [EVENT_PTR_W-1:0] event_write;
  logic [EVENT_COUNT_W-1:0] event_count;
  logic [1:0] event_push;

  // CYCLE COUNT
  // Hole openings are stamped with the cycle in which they take effect.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now <= now + 1'b1;
    end
  end

  // ISSUE
  // An operation reads the RAM in E0 and writes it in E3. A new one may start two cycles after
  // the last, taking its state forwarded from E3, or four or more cycles after, but never three,
  // when the write would meet its read.
  assign in_flight = 3'(e1_valid) + 3'(e2_valid) + 3'(e3_valid) + 3'(e4_valid);
  assign can_issue = !e1_valid && !e3_valid &&
      (32'(event_count) + 2 * (32'(in_flight) + 1) <= EVENT_DEPTH) &&
      (32'(park_free) >= 2 * (32'(in_flight) + 1));

  always_comb begin
    any_head  = 1'b0;
    head_pick = head_rr;
    for (int offset = PORTS - 1; offset >= 0; offset--) begin
      if (head_valid[PORT_IDX_W'(unsigned'(int'(head_rr) + offset))]) begin
        any_head  = 1'b1;
        head_pick = PORT_IDX_W'(unsigned'(int'(head_rr) + offset));
      end
    end
    any_end  = 1'b0;
    end_pick = end_rr;
    for (int offset = PORTS - 1; offset >= 0; offset--) begin
      if (end_valid[PORT_IDX_W'(unsigned'(int'(end_rr) + offset))]) begin
        any_end  = 1'b1;
        end_pick = PORT_IDX_W'(unsigned'(int'(end_rr) + offset));
      end
    end
  end

  // Headers go first, unless another request has waited long
  always_comb begin
    logic others;
    logic urgent;
    others = abort_rpt_valid || replay_end_valid || declare_cmd_valid || any_end ||
        chan_read_valid;
    urgent = others && (other_age == '1);
    take_head = can_issue && any_head && !urgent;
    take_abort = can_issue && !take_head && abort_rpt_valid;
    take_replay_end = can_issue && !take_head && !take_abort && replay_end_valid;
    take_declare = can_issue && !take_head && !take_abort && !take_replay_end && declare_cmd_valid;
    take_end = can_issue && !take_head && !take_abort && !take_replay_end && !take_declare &&
        any_end;
    take_read = can_issue && !take_head && !take_abort && !take_replay_end && !take_declare &&
        !take_end && chan_read_valid;
    issue = take_head || take_abort || take_replay_end || take_declare || take_end || take_read;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_rr   <= '0;
      end_rr    <= '0;
      other_age <= '0;
    end else begin
      if (take_head) begin
        head_rr <= head_pick + 1'b1;
      end
      if (take_end) begin
        end_rr <= end_pick + 1'b1;
      end
      if (take_abort || take_replay_end || take_declare || take_end || take_read) begin
        other_age <= '0;
      end else if ((abort_rpt_valid || replay_end_valid || declare_cmd_valid || any_end ||
                    chan_read_valid) && other_age != '1) begin
        other_age <= other_age + 1'b1;
      end
    end
  end

  always_comb begin
    head_ready = '0;
    end_ready = '0;
    head_ready[head_pick] = take_head;
    end_ready[end_pick] = take_end;
  end
  assign abort_rpt_ready   = take_abort;
  assign replay_end_ready  = take_replay_end;
  assign chan_read_ready   = take_read;
  assign declare_cmd_ready = take_declare;
  assign expect_pop        = take_abort && expect_valid;

  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    head_t    picked_head;  // the stamp stays with the port's record
    /* verilator lint_on UNUSEDSIGNAL */
    end_req_t picked_end;
    picked_head = head[head_pick];
    picked_end  = end_req[end_pick];
    op_in       = '0;
    if (take_head) begin
      op_in.op          = OP_DECIDE;
      op_in.port        = 2'(head_pick);
      op_in.channel     = picked_head.channel;
      op_in.a           = picked_head.seq;
      op_in.b           = seq_t'(picked_head.count);
      op_in.session     = picked_head.session;
      op_in.count       = picked_head.count;
      op_in.line        = picked_head.line;
      op_in.template_id = picked_head.template_id;
      op_in.runt        = picked_head.runt;
    end else if (take_abort) begin
      op_in.op        = OP_ABORT;
      op_in.channel   = abort_rpt.channel;
      op_in.a         = abort_rpt.first_missing;
      op_in.b         = abort_rpt.packet_end;
      op_in.c         = abort_rpt.packet_end;
      op_in.delivered = abort_rpt.delivered_any;
      op_in.malformed = abort_rpt.malformed;
      op_in.expected  = expect_valid;
      op_in.ticket    = expect_head.ticket;
      op_in.replay    = expect_valid && expect_head.replay;
    end else if (take_replay_end) begin
      op_in.op        = OP_ABORT;
      op_in.channel   = replay_end.channel;
      op_in.a         = replay_end.lo;
      op_in.b         = replay_end.hi;
      op_in.c         = replay_end.hi;
      op_in.malformed = replay_end.malformed;
      op_in.replay    = 1'b1;
    end else if (take_read) begin
      op_in.op      = OP_READ;
      op_in.channel = chan_read_channel;
    end else if (take_declare) begin
      op_in.op      = OP_DECLARE;
      op_in.channel = declare_cmd.channel;
      op_in.a       = seq_t'(declare_cmd.hole_id);
    end else begin
      op_in.op        = OP_END;
      op_in.port      = 2'(end_pick);
      op_in.channel   = picked_end.channel;
      op_in.a         = picked_end.lo;
      op_in.b         = (picked_end.kind == END_OLD_TAIL) ? picked_end.seq_end : picked_end.hi;
      op_in.c         = picked_end.seq_end;
      op_in.session   = picked_end.session;
      op_in.kind      = picked_end.kind;
      op_in.ticket    = picked_end.ticket;
      op_in.aborted   = picked_end.aborted;
      op_in.malformed = picked_end.malformed;
      op_in.full      = picked_end.full;
      op_in.trimmed   = picked_end.trimmed;
      op_in.kept      = picked_end.kept;
      op_in.chain     = picked_end.chain;
    end
  end

  // E0: READ
  assign ram_enable = issue || e3_valid;
  assign ram_write  = e3_valid;
  assign ram_addr   = e3_valid ? e3_op.channel[CHAN_IDX_W-1:0] : op_in.channel[CHAN_IDX_W-1:0];

  assign cfg_read         = issue;
  assign cfg_read_channel = op_in.channel;

  hfh_ram_sp #(
      .DEPTH(CHANNELS),
      .WIDTH(STATE_W)
  ) u_state (
      .clk   (clk),
      .enable(ram_enable),
      .write (ram_write),
      .addr  (ram_addr),
      .wdata (rule_state),
      .rdata (ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e1_valid <= 1'b0;
      e2_valid <= 1'b0;
      e3_valid <= 1'b0;
      e4_valid <= 1'b0;
    end else begin
      e1_valid <= issue;
      e2_valid <= e1_valid;
      e3_valid <= e2_valid;
      e4_valid <= e3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      e1_op <= op_in;
    end
  end

  // E1: STATE WITH FORWARDING, PACKET END
  always_ff @(posedge clk) begin
    if (e1_valid) begin
      e2_op <= e1_op;
      if (e1_op.op == OP_DECIDE) begin
        e2_op.b <= e1_op.a + e1_op.b;
        e2_op.c <= e1_op.a + e1_op.b;
      end
      if (e3_valid && e3_op.channel == e1_op.channel) begin
        e2_state <= rule_state;
      end else if (!chan_known[e1_op.channel[CHAN_IDX_W-1:0]]) begin
        e2_state <= '0;
      end else begin
        e2_state <= ram_rdata;
      end
      e2_cfg <= cfg_rdata;
    end
  end

  // E2: COMPARES
  function automatic logic below(input seq_t left, input seq_t right);
    return left < right;
  endfunction

  always_ff @(posedge clk) begin
    seq_t    operand[3];
    seq_t    target [CMP_TARGETS];
    opened_t age;
    if (e2_valid) begin
      operand[OPERAND_A]    = e2_op.a;
      operand[OPERAND_B]    = e2_op.b;
      operand[OPERAND_C]    = e2_op.c;
      target[CMP_NEXT]      = e2_state.next;
      target[CMP_HIGH]      = e2_state.high;
      target[CMP_FIRST_LO]  = e2_state.first.lo;
      target[CMP_FIRST_HI]  = e2_state.first.hi;
      target[CMP_SECOND_LO] = e2_state.second.lo;
      target[CMP_SECOND_HI] = e2_state.second.hi;
      target[CMP_PREV_END]  = e2_state.prev_end;
      for (int o = 0; o < 3; o++) begin
        for (int t = 0; t < CMP_TARGETS; t++) begin
          e3_cmp.lt[o][t] <= below(operand[o], target[t]);
          e3_cmp.eq[o][t] <= (operand[o] == target[t]);
        end
      end
      // The operation takes effect in the next cycle, so its age counts from there
      age = now + 1'b1 - e2_state.opened;
      e3_cmp.c_above_b         <= below(e2_op.b, e2_op.c);
      e3_cmp.a_eq_b            <= (e2_op.a == e2_op.b);
      e3_cmp.high_above_next   <= below(e2_state.next, e2_state.high);
      e3_cmp.high_above_first  <= below(e2_state.first.hi, e2_state.high);
      e3_cmp.high_above_second <= below(e2_state.second.hi, e2_state.high);
      e3_cmp.current           <= e2_state.started && (e2_op.session == e2_state.session);
      e3_cmp.previous          <= e2_state.prev_valid && (e2_op.session == e2_state.prev_session);
      e3_cmp.late              <= (age >= opened_t'(e2_cfg.wait_window));
      e3_cmp.same_hole         <= (e2_op.a[OPENED_W-1:0] == e2_state.opened);
      e3_cmp.start_packet      <= (e2_op.ticket == e2_state.start_ticket);
      e3_op                    <= e2_op;
      e3_state                 <= e2_state;
      e3_cfg                   <= e2_cfg;
    end
  end

  // E3: RULES AND WRITE
  hfh_arb_rules u_rules (
      .op             (e3_op),
      .state          (e3_state),
      .cmp            (e3_cmp),
      .cfg            (e3_cfg),
      .now            (now),
      .session_pending(session_pending[e3_op.channel[CHAN_IDX_W-1:0]]),
      .session_ticket (session_ticket[e3_op.channel[CHAN_IDX_W-1:0]]),
      .behind         (behind_now),
      .state_next     (rule_state),
      .decision       (rule_decision),
      .event_valid    (rule_event_valid),
      .events         (rule_events),
      .park_valid     (rule_park_valid),
      .parks          (rule_parks),
      .relabel_valid  (rule_relabel_valid),
      .relabels       (rule_relabels),
      .link_valid     (rule_link_valid),
      .links          (rule_links),
      .stat_valid     (rule_stat_valid),
      .stat_ids       (rule_stat_ids),
      .session_mark   (rule_session_mark)
  );

  // SESSION TOKENS IN FLIGHT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_known      <= '0;
      session_pending <= '0;
    end else begin
      if (session_sent_valid) begin
        session_pending[session_sent[CHAN_IDX_W-1:0]] <= 1'b0;
      end
      if (e3_valid) begin
        chan_known[e3_op.channel[CHAN_IDX_W-1:0]] <= 1'b1;
        if (rule_session_mark) begin
          session_pending[e3_op.channel[CHAN_IDX_W-1:0]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (e3_valid && rule_session_mark) begin
      session_ticket[e3_op.channel[CHAN_IDX_W-1:0]] <= e3_state.issue;
    end
  end

  // BEHIND BUFFERED DATA
  // Released data drains at the deferred source's pace. While a channel has more than a few pages
  // waiting for release, or an admitted packet still being stored, its next admitted packets are
  // stored behind them instead of waiting in staging, so their ports are not held up.
  always_comb begin
    pages_t added;
    added = '0;
    for (int i = 0; i < 2; i++) begin
      if (rule_park_valid[i] && rule_parks[i].kind == PARK_LIST) begin
        added = added + rule_parks[i].pages;
      end
    end
    release_add = e3_valid ? added : '0;
  end

  assign behind_now = (queued_open[e3_op.channel[CHAN_IDX_W-1:0]] != '0) ||
      (release_pages[e3_op.channel[CHAN_IDX_W-1:0]] > pages_t'(BEHIND_PAGES));

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_behind
    logic here;
    logic freed;
    assign here = e3_valid && (e3_op.channel[CHAN_IDX_W-1:0] == CHAN_IDX_W'(channel));
    assign freed = page_freed_valid && (page_freed_channel[CHAN_IDX_W-1:0] == CHAN_IDX_W'(channel));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queued_open[channel]   <= '0;
        release_pages[channel] <= '0;
      end else begin
        if (here && rule_decision.end_kind == END_QUEUED) begin
          queued_open[channel] <= queued_open[channel] + 1'b1;
        end else if (here && e3_op.op == OP_END && e3_op.kind == END_QUEUED) begin
          queued_open[channel] <= queued_open[channel] - 1'b1;
        end
        release_pages[channel] <= release_pages[channel] + (here ? release_add : '0) -
            pages_t'(freed);
      end
    end
  end

  // STATISTICS LANES
  // The first increment of an operation goes to the lane of its channel's low bits. Each lane of
  // the statistics block queues only four distinct counters, so one lane must not carry the main
  // count of every channel.
  logic [1:0] stat_pick[ENGINE_STATS];

  always_comb begin
    for (int i = 0; i < int'(ENGINE_STATS); i++) begin
      stat_pick[i] = 2'(i) - e3_op.channel[1:0];
    end
  end

  // E4: OUTPUTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_valid <= '0;
      park_valid     <= '0;
      relabel_valid  <= '0;
      link_valid     <= '0;
      for (int i = 0; i < int'(ENGINE_STATS); i++) begin
        stat_inc[i] <= '0;
      end
    end else begin
      decision_valid <= '0;
      if (e3_valid && e3_op.op == OP_DECIDE) begin
        decision_valid[e3_op.port[PORT_IDX_W-1:0]] <= 1'b1;
      end
      park_valid    <= e3_valid ? rule_park_valid : '0;
      relabel_valid <= e3_valid ? rule_relabel_valid : '0;
      link_valid    <= e3_valid ? rule_link_valid : '0;
      for (int i = 0; i < int'(ENGINE_STATS); i++) begin
        stat_inc[i].valid <= e3_valid && rule_stat_valid[stat_pick[i]];
        stat_inc[i].id    <= rule_stat_ids[stat_pick[i]];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (e3_valid) begin
      decision <= rule_decision;
      parks    <= rule_parks;
      relabels <= rule_relabels;
      links    <= rule_links;
    end
  end

  // HOST READS
  // A read is an engine operation, so it sees the channel between two of its decisions.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_read_done <= 1'b0;
    end else begin
      chan_read_done <= e3_valid && (e3_op.op == OP_READ);
    end
  end

  always_ff @(posedge clk) begin
    logic [7:0] ahead;
    if (e3_valid && e3_op.op == OP_READ) begin
      ahead = 8'(e3_state.first.pages) + 8'(e3_state.second.pages);
      chan_read_rsp <= '{
          next: e3_state.next,
          started: e3_state.started,
          hole: e3_cmp.high_above_next,
          ahead_pages: ahead,
          buffer_pages: ahead + 8'(release_pages[e3_op.channel[CHAN_IDX_W-1:0]])
      };
    end
  end

  // EVENT FIFO
  // Events enter in the cycle their operation takes effect, two at most, into reserved slots.
  assign event_push = e3_valid ? rule_event_valid : 2'b00;

  always_ff @(posedge clk or negedge rst_n) begin
    logic [EVENT_COUNT_W-1:0] pushed;
    logic                     popped;
    if (!rst_n) begin
      event_read  <= '0;
      event_write <= '0;
      event_count <= '0;
    end else begin
      pushed = EVENT_COUNT_W'(event_push[0]) + EVENT_COUNT_W'(event_push[1]);
      popped = hole_evt_valid && hole_evt_ready;
      event_write <= event_write + EVENT_PTR_W'(pushed);
      event_read  <= event_read + EVENT_PTR_W'(popped);
      event_count <= event_count + pushed - EVENT_COUNT_W'(popped);
    end
  end

  always_ff @(posedge clk) begin
    if (event_push[0]) begin
      event_cells[event_write] <= rule_events[0];
    end
    if (event_push[1]) begin
      event_cells[event_write+EVENT_PTR_W'(event_push[0])] <= rule_events[1];
    end
  end

  assign hole_evt_valid = (event_count != '0);
  assign hole_evt       = hole_evt_t'(event_cells[event_read]);

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n) event_count <= EVENT_COUNT_W'(EVENT_DEPTH))
  else $error("hfh_arb_engine: event FIFO overflow");
  assert property (@(posedge clk) disable iff (!rst_n) !(issue && (e1_valid || e3_valid)))
  else $error("hfh_arb_engine: operation issued into a RAM conflict");
  assert property (@(posedge clk) disable iff (!rst_n) rule_event_valid[1] && e3_valid |->
                   rule_event_valid[0])
  else $error("hfh_arb_engine: events out of order");
  assert property (@(posedge clk) disable iff (!rst_n)
                   take_abort && expect_valid |-> expect_head.channel == abort_rpt.channel)
  else $error("hfh_arb_engine: abort report does not match the merged stream");
  assert property (@(posedge clk) disable iff (!rst_n)
                   e3_valid |-> !(rule_state.first.valid && !(rule_state.next < rule_state.first.lo)))
  else $error("hfh_arb_engine: a buffered run does not lie above next");
  assert property (@(posedge clk) disable iff (!rst_n)
                   e3_valid |-> !(rule_state.high < rule_state.next))
  else $error("hfh_arb_engine: highest end below next");
  assert property (@(posedge clk) disable iff (!rst_n)
                   e3_valid && rule_state.second.valid |-> rule_state.first.valid &&
                   rule_state.first.hi < rule_state.second.lo)
  else $error("hfh_arb_engine: second run without a break above the first");
`endif

endmodule
