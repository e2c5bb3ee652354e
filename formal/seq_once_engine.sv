// Exactly-once sequencing through the arbitration decision engine, for one tracked sequence.
module seq_once_engine #(
    parameter int unsigned QUIET_BOUND = 40  // cycles after stop until every check holds
) (
    input logic clk,
    input logic rst_n,

    // Tracked sequence and channel settings, taken while in reset
    input logic            pick_channel,
    input logic            pick_session,
    input logic [7:0]      pick_seq,
    input logic [1:0][1:0] pick_mode,
    input logic [1:0]      pick_enable,
    input logic [1:0][1:0] pick_window,
    input logic [1:0][2:0] pick_cap,

    // Packets on the two ports
    input logic            stop,
    input logic [1:0]      offer,
    input logic [1:0]      offer_channel,
    input logic [1:0]      offer_line,
    input logic [1:0]      offer_session_up,
    input logic [1:0][7:0] offer_seq,
    input logic [1:0][1:0] offer_count,
    input logic [1:0]      offer_short,
    input logic [1:0]      finish,
    input logic [1:0]      aborted,
    input logic [1:0]      malformed,
    input logic [1:0][1:0] abort_at,
    input logic [1:0]      no_page,
    input logic [1:0][1:0] pages,

    // Split reports, declare commands, hole event sink, merge and buffer
    input logic       report_go,
    input logic       report_pick,
    input logic       declare_go,
    input logic       declare_pick,
    input logic       hole_ready,
    input logic       done_go,
    input logic       done_pick,
    input logic       free_low,
    input logic [6:0] free_pick
);

  import hfh_pkg::*;
  import hfh_arb_pkg::*;

  localparam int unsigned MODEL_PORTS = 2;
  localparam int unsigned MODEL_CHANNELS = 2;
  localparam hfh_cfg_t CFG = '{
      ports: MODEL_PORTS,
      channels: MODEL_CHANNELS,
      venues: 2,
      instruments: 4,
      templates: 8,
      seq_bits: 64,
      buffer_bytes: 16384,
      match_entries: 4,
      ticker_slots: 8,
      stash_entries: 8,
      skid_records: 4
  };
  localparam int unsigned QUIET_W = $clog2(QUIET_BOUND + 1);
  localparam int unsigned DEFER_FREE_W = $clog2(DEFER_DEPTH + 1);
  localparam int unsigned TOKEN_FREE_W = $clog2(TOKEN_DEPTH + 1);
  localparam int unsigned STAGES = 4;  // issue to S4

  typedef enum logic [1:0] {
    PORT_IDLE   = 2'd0,
    PORT_HEAD   = 2'd1,  // header offered to the engine
    PORT_DECIDE = 2'd2,  // waiting for the decision
    PORT_END    = 2'd3   // end request owed
  } port_state_e;

  typedef enum logic [1:0] {
    ISSUED_HEAD    = 2'd0,
    ISSUED_END     = 2'd1,
    ISSUED_REPORT  = 2'd2,
    ISSUED_DECLARE = 2'd3
  } issued_e;

  // An operation as the harness follows it from issue to S4
  typedef struct packed {
    logic       valid;
    issued_e    kind;
    logic       port;
    logic       channel;
    logic       session;
    logic [7:0] first;
    logic       copy;         // the stored packet holds the tracked sequence
    page_t      page;         // its first page
    logic       clean;        // the end carries no abort mark
    logic       heartbeat;
    logic       reveal;       // obliges an account of the tracked sequence
    logic       undo;         // a report that may undo a first start
    logic       forwarded;    // the end or report of a packet forwarded in an unconfirmed session
    logic       mine;         // a report of a packet of the tracked channel and session
    logic       provisional;  // an end decided again against the state
    logic [1:0] generation;   // of the tracked session when that packet was decided
  } issued_t;

  // CONFIGURATION AND TRACKED SEQUENCE
  logic                                track_channel;
  logic                                track_session;
  logic      [               7:0]      track_seq;
  arb_mode_e [MODEL_CHANNELS-1:0]      mode;
  logic      [MODEL_CHANNELS-1:0]      enable;
  logic      [MODEL_CHANNELS-1:0][1:0] window;
  logic      [MODEL_CHANNELS-1:0][2:0] cap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_channel <= pick_channel;
      track_session <= pick_session;
      track_seq     <= pick_seq;
      for (int channel = 0; channel < MODEL_CHANNELS; channel++) begin
        mode[channel] <= (pick_mode[channel] == 2'd3) ? ARB_FIRST : arb_mode_e'(pick_mode[channel]);
        enable[channel] <= pick_enable[channel];
        window[channel] <= pick_window[channel];
        cap[channel] <= pick_cap[channel];
      end
    end
  end

  function automatic logic line_enabled(input logic channel, input logic line);
    return enable[channel] && (mode[channel] == ARB_FIRST ||
                               (mode[channel] == ARB_A_ONLY && !line) ||
                               (mode[channel] == ARB_B_ONLY && line));
  endfunction

  function automatic logic covers(input seq_t lo, input seq_t hi, input logic [7:0] seq);
    return (lo <= seq_t'(seq)) && (seq_t'(seq) < hi);
  endfunction

  function automatic logic [1:0] saturate(input logic [3:0] value);
    return (value > 4'd3) ? 2'd3 : value[1:0];
  endfunction

  // Configuration writes, one channel a cycle after reset
  logic      [1:0] cfg_phase;
  logic            configured;
  logic            cfg_write;
  cfg_word_t       cfg_word;

  assign configured = (cfg_phase == 2'd2);
  assign cfg_write  = !configured;

  always_comb begin
    cfg_word             = '0;
    cfg_word.enable      = enable[cfg_phase[0]];
    cfg_word.arb_mode    = mode[cfg_phase[0]];
    cfg_word.wait_window = 16'(window[cfg_phase[0]]);
    cfg_word.ahead_cap   = 16'(cap[cfg_phase[0]]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_phase <= '0;
    end else if (!configured) begin
      cfg_phase <= cfg_phase + 1'b1;
    end
  end

  // ENVIRONMENT STATE
  logic stopped;
  logic [QUIET_W-1:0] quiet_cycles;
  port_state_e port_state[MODEL_PORTS];
  logic [MODEL_PORTS-1:0] pkt_channel;
  logic [MODEL_PORTS-1:0] pkt_line;
  logic [MODEL_PORTS-1:0] pkt_session;
  logic [MODEL_PORTS-1:0] pkt_short;
  logic [MODEL_PORTS-1:0][7:0] pkt_first;
  logic [MODEL_PORTS-1:0][1:0] pkt_count;
  end_kind_e pkt_end_kind[MODEL_PORTS];
  logic [MODEL_PORTS-1:0] pkt_store;
  logic [MODEL_PORTS-1:0] pkt_aborted;
  logic [MODEL_PORTS-1:0] pkt_no_page;
  logic [MODEL_PORTS-1:0][1:0] pkt_pages;
  page_t pkt_page[MODEL_PORTS];
  logic [MODEL_PORTS-1:0] pkt_copy;
  logic [MODEL_PORTS-1:0][1:0] pkt_generation;
  logic [MODEL_PORTS-1:0] pkt_undone;  // its report may have undone its start
  logic [MODEL_PORTS-1:0] end_held;
  logic [MODEL_CHANNELS-1:0][1:0] line_session;
  logic [1:0] generation;  // starts of the tracked session by a token
  logic [1:0] generation_next;
  logic restart;  // a session token starts it again
  logic resume;  // a session token brings it back from its previous end

  // Split reports owed, one per port
  logic [MODEL_PORTS-1:0] slot_valid;
  logic [MODEL_PORTS-1:0] slot_later;  // an earlier report of its channel waits
  logic [MODEL_PORTS-1:0] slot_channel;
  seq_t slot_first[MODEL_PORTS];
  seq_t slot_end[MODEL_PORTS];
  logic [MODEL_PORTS-1:0] slot_delivered;
  logic [MODEL_PORTS-1:0] slot_malformed;
  logic [MODEL_PORTS-1:0] slot_epoch;
  logic [MODEL_PORTS-1:0] slot_start;
  logic [MODEL_PORTS-1:0] slot_reveal;
  logic [MODEL_PORTS-1:0] slot_mine;  // of the tracked channel and session

  // DESIGN
  logic [MODEL_PORTS-1:0] head_valid;
  logic [MODEL_PORTS-1:0] head_ready;
  head_t head[MODEL_PORTS];
  logic [MODEL_PORTS-1:0] decision_valid;
  decision_t decision;
  logic [MODEL_PORTS-1:0] end_valid;
  logic [MODEL_PORTS-1:0] end_ready;
  end_req_t end_req[MODEL_PORTS];
  logic [MODEL_PORTS-1:0] store_end_valid;
  logic [MODEL_PORTS-1:0] store_end_ready;
  end_req_t store_end[MODEL_PORTS];
  logic abort_rpt_valid;
  logic abort_rpt_ready;
  abort_rpt_t abort_rpt;
  logic declare_cmd_valid;
  logic declare_cmd_ready;
  declare_cmd_t declare_cmd;
  logic hole_evt_valid;
  logic hole_evt_ready;
  hole_evt_t hole_evt;
  logic free_valid;
  page_t free_page;
  pages_t free_count;
  logic keep_write;
  logic keep_taken;
  page_t engine_keep_page;
  page_t keep_page;  // as the buffer writes it
  keep_t keep;
  logic link_valid;
  link_t link;
  logic splice_valid;
  splice_t splice;
  logic [1:0] defer_push;
  defer_item_t engine_defer_item[2];
  logic [1:0] defer_taken;
  defer_item_t defer_item[2];  // as the buffer queues them
  logic [DEFER_FREE_W-1:0] defer_free;
  logic token_push;
  token_item_t token;
  logic [TOKEN_FREE_W-1:0] token_free;
  logic item_done_valid;
  item_done_t item_done;
  /* verilator lint_off UNUSEDSIGNAL */
  logic page_take;
  logic chan_read_ready;
  logic chan_read_done;
  chan_read_rsp_t chan_read_rsp;
  stat_inc_t stat_inc[ENGINE_STATS];
  /* verilator lint_on UNUSEDSIGNAL */

  hfh_arb_engine #(
      .CFG(CFG)
  ) u_engine (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_write        (cfg_write),
      .cfg_write_channel(chan_t'(cfg_phase[0])),
      .cfg_write_word   (cfg_word),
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
      .chan_read_valid  (1'b0),
      .chan_read_ready  (chan_read_ready),
      .chan_read_channel('0),
      .chan_read_done   (chan_read_done),
      .chan_read_rsp    (chan_read_rsp),
      .free_valid       (free_valid),
      .free_count       (free_count),
      .page_take        (page_take),
      .keep_write       (keep_write),
      .keep_taken       (keep_taken),
      .keep_page        (engine_keep_page),
      .keep             (keep),
      .link_valid       (link_valid),
      .link             (link),
      .splice_valid     (splice_valid),
      .splice           (splice),
      .defer_push       (defer_push),
      .defer_item       (engine_defer_item),
      .defer_taken      (defer_taken),
      .defer_free       (defer_free),
      .token_push       (token_push),
      .token            (token),
      .token_free       (token_free),
      .item_done_valid  (item_done_valid),
      .item_done        (item_done),
      .stat_inc         (stat_inc)
  );

  // A page the engine flags as taken is the free list head, as the buffer reads it
  assign keep_page = keep_taken ? free_page : engine_keep_page;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      defer_item[i] = engine_defer_item[i];
      if (defer_taken[i]) begin
        defer_item[i].first_page = free_page;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped      <= 1'b0;
      quiet_cycles <= '0;
    end else begin
      if (stop) begin
        stopped <= 1'b1;
      end
      if (stopped && quiet_cycles != QUIET_W'(QUIET_BOUND)) begin
        quiet_cycles <= quiet_cycles + 1'b1;
      end
    end
  end

  // OPERATIONS FROM ISSUE TO S4
  // The engine never stalls an issued operation, so its results appear exactly four cycles later.
  issued_t issued;
  issued_t pipe   [STAGES];
  issued_t at_s4;
  logic    report_port;

  assign at_s4 = pipe[STAGES-1];

  always_comb begin
    issued = '0;
    for (int port = 0; port < MODEL_PORTS; port++) begin
      if (head_ready[port] || end_ready[port] || store_end_ready[port]) begin
        issued.valid = 1'b1;
        issued.kind = head_ready[port] ? ISSUED_HEAD : ISSUED_END;
        issued.port = 1'(port);
        issued.channel = pkt_channel[port];
        issued.session = pkt_session[port];
        issued.first = pkt_first[port];
        issued.copy = store_end_ready[port] && pkt_copy[port];
        issued.page = pkt_page[port];
        issued.clean = !pkt_aborted[port];
        issued.heartbeat = (pkt_count[port] == '0);
        issued.forwarded = (pkt_end_kind[port] == END_CONFIRM);
        issued.provisional = (pkt_end_kind[port] == END_PROVISIONAL);
        issued.generation = pkt_generation[port];
        // A clean end whose own report is still owed and may undo its start obliges nothing,
        // because a first packet found malformed after a clean end is undone
        issued.reveal    = !head_ready[port] && !pkt_aborted[port] && !pkt_undone[port] &&
            !(slot_valid[port] && slot_start[port] && !slot_delivered[port]) &&
            pkt_channel[port] == track_channel && pkt_session[port] == track_session &&
            line_enabled(pkt_channel[port], pkt_line[port]) &&
            ({1'b0, track_seq} < {1'b0, pkt_first[port]} + 9'(pkt_count[port]));
      end
    end
    if (abort_rpt_ready) begin
      issued.valid   = 1'b1;
      issued.kind    = ISSUED_REPORT;
      issued.port    = report_port;
      issued.channel = slot_channel[report_port];
      issued.reveal  = slot_reveal[report_port] && abort_rpt.delivered_any;
      issued.forwarded = 1'b1;
      issued.mine = slot_mine[report_port];
      issued.generation = pkt_generation[report_port];
      issued.undo    = slot_start[report_port] && !abort_rpt.delivered_any;
    end
    if (declare_cmd_ready) begin
      issued.valid   = 1'b1;
      issued.kind    = ISSUED_DECLARE;
      issued.channel = declare_cmd.channel[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < STAGES; stage++) begin
        pipe[stage] <= '0;
      end
    end else begin
      pipe[0] <= issued;
      for (int stage = 1; stage < STAGES; stage++) begin
        pipe[stage] <= pipe[stage-1];
      end
    end
  end

  // BUFFER
  // Pages are handed out per port from a count, skipping the first page of either channel's
  // run, so the first page of every chain the ledger follows names it alone.
  logic  [MODEL_CHANNELS-1:0]      run_live;
  page_t                           run_first  [MODEL_CHANNELS];
  logic  [   MODEL_PORTS-1:0][4:0] page_count;
  logic  [               1:0]      page_step;

  function automatic page_t page_of(input logic [4:0] count, input logic port);
    return {count, port};
  endfunction

  function automatic logic page_busy(input page_t page, input logic [MODEL_CHANNELS-1:0] live,
                                     input page_t first0, input page_t first1);
    return (live[0] && page == first0) || (live[1] && page == first1);
  endfunction

  always_comb begin
    logic [4:0] count;
    count = page_count[at_s4.port];
    page_step = 2'd0;
    if (page_busy(page_of(count, at_s4.port), run_live, run_first[0], run_first[1])) begin
      page_step = 2'd1;
      if (page_busy(page_of(count + 5'd1, at_s4.port), run_live, run_first[0], run_first[1])) begin
        page_step = 2'd2;
      end
    end
    free_page = page_of(count + 5'(page_step), at_s4.port);
  end

  assign free_valid = 1'b1;
  assign free_count = free_low ? ((free_pick > 7'd64) ? pages_t'(64) : pages_t'(free_pick)) :
      pages_t'(64);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_count <= '0;
    end else if (page_take) begin
      page_count[at_s4.port] <= page_count[at_s4.port] + 5'(page_step) + 5'd1;
    end
  end

  // MERGE
  // Tokens and deferred items of each channel leave in order, and one completion a cycle is
  // reported. Both queues are shown as full as all items outstanding together.
  logic [MODEL_CHANNELS-1:0][5:0] outstanding;
  logic [5:0] outstanding_all;
  logic done_channel;
  logic [1:0] pushed;

  assign outstanding_all = outstanding[0] + outstanding[1];
  assign token_free = (outstanding_all >= 6'(TOKEN_DEPTH)) ? '0 :
      TOKEN_FREE_W'(6'(TOKEN_DEPTH) - outstanding_all);
  assign defer_free = (outstanding_all >= 6'(DEFER_DEPTH)) ? '0 :
      DEFER_FREE_W'(6'(DEFER_DEPTH) - outstanding_all);
  assign done_channel = (outstanding[done_pick] != '0) ? done_pick : !done_pick;
  assign item_done_valid = (done_go || stopped) && (outstanding[done_channel] != '0);
  assign item_done.channel = chan_t'(done_channel);
  assign pushed = 2'(token_push) + 2'(defer_push[0]) + 2'(defer_push[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      for (int channel = 0; channel < MODEL_CHANNELS; channel++) begin
        outstanding[channel] <= outstanding[channel] +
            ((at_s4.valid && at_s4.channel == 1'(channel)) ? 6'(pushed) : 6'd0) -
            6'(item_done_valid && done_channel == 1'(channel));
      end
    end
  end

  // GAP UNIT
  // A declare command may name a hole any time after its opening event, as the expiry of any
  // window would.
  logic                          hole_take;
  logic                          hole_arms;
  logic     [MODEL_CHANNELS-1:0] armed;
  hole_id_t                      armed_id        [MODEL_CHANNELS];
  logic                          declare_held;
  logic                          declare_channel;
  hole_id_t                      declare_id;

  assign hole_evt_ready = hole_ready || stopped;
  assign hole_take = hole_evt_valid && hole_evt_ready;
  assign hole_arms = hole_take && (hole_evt.kind == HOLE_OPEN || (hole_evt.kind == HOLE_ABORT &&
      !hole_evt.declared_now && hole_evt.lo != hole_evt.hi));

  always_comb begin
    logic channel;
    channel = declare_held ? declare_channel : (armed[declare_pick] ? declare_pick : !declare_pick);
    declare_cmd_valid = declare_held || ((declare_go || stopped) && armed[channel]);
    declare_cmd.channel = chan_t'(channel);
    declare_cmd.hole_id = declare_held ? declare_id : armed_id[channel];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed        <= '0;
      declare_held <= 1'b0;
    end else begin
      if (declare_cmd_valid && declare_cmd_ready) begin
        declare_held <= 1'b0;
        if (armed_id[declare_cmd.channel[0]] == declare_cmd.hole_id) begin
          armed[declare_cmd.channel[0]] <= 1'b0;
        end
      end else if (declare_cmd_valid) begin
        declare_held <= 1'b1;
      end
      if (hole_arms) begin
        armed[hole_evt.channel[0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (declare_cmd_valid && !declare_held) begin
      declare_channel <= declare_cmd.channel[0];
      declare_id      <= declare_cmd.hole_id;
    end
    if (hole_arms) begin
      armed_id[hole_evt.channel[0]] <= hole_evt.hole_id;
    end
  end

  // SPLIT REPORTS
  // Reports of one channel come in decision order. A port takes no new packet while its report
  // is owed.
  logic [MODEL_PORTS-1:0] slot_ready;
  logic                   report_held;
  logic                   report_held_port;

  always_comb begin
    for (int port = 0; port < MODEL_PORTS; port++) begin
      slot_ready[port] = slot_valid[port] && !slot_later[port];
    end
    report_port = report_held ? report_held_port :
        (slot_ready[report_pick] ? report_pick : !report_pick);
    abort_rpt_valid = report_held || ((report_go || stopped) && slot_ready[report_port]);
    abort_rpt = '0;
    abort_rpt.channel = chan_t'(slot_channel[report_port]);
    abort_rpt.first_missing = slot_first[report_port];
    abort_rpt.packet_end = slot_end[report_port];
    abort_rpt.delivered_any = slot_delivered[report_port];
    abort_rpt.malformed = slot_malformed[report_port];
    abort_rpt.epoch = slot_epoch[report_port];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_held      <= 1'b0;
      report_held_port <= 1'b0;
    end else if (abort_rpt_valid && abort_rpt_ready) begin
      report_held <= 1'b0;
    end else if (abort_rpt_valid) begin
      report_held      <= 1'b1;
      report_held_port <= report_port;
    end
  end

  // HEADERS AND PACKET ENDS
  always_comb begin
    for (int port = 0; port < MODEL_PORTS; port++) begin
      head_valid[port] = (port_state[port] == PORT_HEAD);
      head[port] = '0;
      head[port].channel = chan_t'(pkt_channel[port]);
      head[port].line = pkt_line[port];
      head[port].short_packet = pkt_short[port];
      head[port].first = seq_t'(pkt_first[port]);
      head[port].last = seq_t'(pkt_first[port]) + seq_t'(pkt_count[port]);
      head[port].count = count_t'(pkt_count[port]);
      head[port].session = session_t'(pkt_session[port]);

      end_valid[port] = (port_state[port] == PORT_END) && !pkt_store[port] &&
          (end_held[port] || finish[port] || stopped);
      store_end_valid[port] = (port_state[port] == PORT_END) && pkt_store[port] &&
          (end_held[port] || finish[port] || stopped);
      end_req[port] = '0;
      end_req[port].kind = pkt_end_kind[port];
      end_req[port].head = head[port];
      end_req[port].aborted = pkt_aborted[port];
      store_end[port] = end_req[port];
      store_end[port].first_page = pkt_page[port];
      store_end[port].last_page = pkt_page[port];
      store_end[port].pages = pages_t'(pkt_pages[port]);
      store_end[port].no_page = pkt_no_page[port];
    end
  end

  // PORTS
  // Header, decision, then the end request the decision owes. The split report of a cut packet
  // is owed from its decision on.
  function automatic logic [1:0] kept_before_cut(input decision_t taken, input logic [1:0] at);
    return (taken.count > count_t'(at)) ? at : 2'(taken.count);
  endfunction

  function automatic logic other(input int port);
    return !1'(port);
  endfunction

  function automatic logic [1:0] legal_count(input logic [7:0] first, input logic [1:0] count);
    return ({1'b0, first} + 9'(count) > 9'd255) ? 2'(8'd255 - first) : count;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < MODEL_PORTS; port++) begin
        port_state[port] <= PORT_IDLE;
      end
      end_held     <= '0;
      line_session <= '0;
      slot_valid   <= '0;
      slot_later   <= '0;
    end else begin
      for (int port = 0; port < MODEL_PORTS; port++) begin
        unique case (port_state[port])
          PORT_IDLE: begin
            if (offer[port] && configured && !stopped && !stop && !slot_valid[port]) begin
              line_session[offer_channel[port]][offer_line[port]] <=
                  line_session[offer_channel[port]][offer_line[port]] || offer_session_up[port];
              port_state[port] <= PORT_HEAD;
            end
          end

          PORT_HEAD: begin
            if (head_ready[port]) begin
              port_state[port] <= PORT_DECIDE;
            end
          end

          PORT_DECIDE: begin
            if (decision_valid[port]) begin
              unique case (decision.action)
                DECIDE_RETRY: port_state[port] <= PORT_HEAD;
                DECIDE_FORWARD:
                port_state[port] <= (decision.end_kind == END_CONFIRM) ? PORT_END : PORT_IDLE;
                DECIDE_STORE: port_state[port] <= decision.behind ? PORT_IDLE : PORT_END;
                default: port_state[port] <= (decision.end_kind != END_NONE) ? PORT_END : PORT_IDLE;
              endcase
            end
          end

          PORT_END: begin
            end_held[port] <= (end_valid[port] && !end_ready[port]) ||
                (store_end_valid[port] && !store_end_ready[port]);
            if ((end_valid[port] && end_ready[port]) ||
                (store_end_valid[port] && store_end_ready[port])) begin
              port_state[port] <= PORT_IDLE;
            end
          end

          default: port_state[port] <= PORT_IDLE;
        endcase

        // Report slots
        if (abort_rpt_valid && abort_rpt_ready && report_port == 1'(port)) begin
          slot_valid[port] <= 1'b0;
          slot_later[other(port)] <= 1'b0;
        end
        if (port_state[port] == PORT_DECIDE && decision_valid[port] &&
            (decision.action == DECIDE_FORWARD || (decision.action == DECIDE_STORE &&
             decision.behind)) && (aborted[port] || malformed[port])) begin
          slot_valid[port] <= 1'b1;
          slot_later[port] <= slot_valid[other(
              port
          )] && slot_channel[other(
              port
          )] == pkt_channel[port] && !(abort_rpt_valid && abort_rpt_ready && report_port == other(
              port
          ));
        end
      end
    end
  end

  // Packet fields, taken with the offer and the decision
  always_ff @(posedge clk) begin
    for (int port = 0; port < MODEL_PORTS; port++) begin
      if (abort_rpt_valid && abort_rpt_ready && report_port == 1'(port) && slot_start[port] &&
          !slot_delivered[port]) begin
        pkt_undone[port] <= 1'b1;
      end
      if (port_state[port] == PORT_IDLE) begin
        pkt_channel[port] <= offer_channel[port];
        pkt_line[port] <= offer_line[port];
        pkt_session[port] <= line_session[offer_channel[port]][offer_line[port]] ||
            offer_session_up[port];
        pkt_short[port] <= offer_short[port];
        pkt_first[port] <= offer_seq[port];
        pkt_count[port] <= legal_count(offer_seq[port], offer_count[port]);
      end
      if (port_state[port] == PORT_DECIDE && decision_valid[port]) begin
        logic ahead_store;
        ahead_store = (decision.action == DECIDE_STORE) && !decision.behind;
        pkt_end_kind[port] <= ahead_store ? END_PROVISIONAL : decision.end_kind;
        pkt_store[port] <= ahead_store;
        pkt_aborted[port] <= aborted[port];
        pkt_no_page[port] <= no_page[port];
        pkt_pages[port] <= (pages[port] == 2'd0) ? 2'd1 : pages[port];
        pkt_page[port] <= free_page;
        pkt_generation[port] <= generation_next;
        pkt_undone[port] <= 1'b0;
        pkt_copy[port] <= ahead_store && pkt_channel[port] == track_channel &&
            pkt_session[port] == track_session && covers(
            seq_t'(pkt_first[port]), seq_t'(pkt_first[port]) + seq_t'(pkt_count[port]), track_seq
        );

        slot_channel[port] <= pkt_channel[port];
        slot_first[port] <= decision.first_seq + seq_t'(kept_before_cut(decision, abort_at[port]));
        slot_end[port] <= decision.first_seq + seq_t'(decision.count);
        slot_delivered[port] <= kept_before_cut(decision, abort_at[port]) != '0;
        slot_malformed[port] <= malformed[port] && !aborted[port];
        slot_epoch[port] <= decision.epoch;
        slot_start[port] <= decision.action == DECIDE_FORWARD && decision.end_kind == END_CONFIRM &&
            decision.skip == '0 && decision.first_seq == seq_t'(pkt_first[port]);
        slot_mine[port] <= pkt_channel[port] == track_channel && pkt_session[port] == track_session;
        slot_reveal[port] <= decision.end_kind == END_CONFIRM &&
            pkt_channel[port] == track_channel && pkt_session[port] == track_session &&
            line_enabled(
            pkt_channel[port], pkt_line[port]
        ) && ({1'b0, track_seq} < {1'b0, pkt_first[port]} + 9'(pkt_count[port]));
      end
    end
  end

  // EVENT TAGS
  // Each hole event is tagged with the start of the tracked session it belongs to, read where the
  // engine writes the event pair in S3. A report belongs to the start its packet was decided in,
  // and any other operation to the start in effect when it reaches S3.
  typedef struct packed {
    logic [1:0] generation;
    logic       stale;       // a report of the tracked session handled after it started again
  } event_tag_t;

  localparam int unsigned TAG_DEPTH = 2 * EVENT_DEPTH;
  localparam int unsigned TAG_PTR_W = $clog2(TAG_DEPTH);

  event_tag_t                 event_tags    [TAG_DEPTH];
  logic       [TAG_PTR_W-1:0] tag_write;
  logic       [TAG_PTR_W-1:0] tag_read;
  event_tag_t                 event_tag_in;
  event_tag_t                 event_tag_out;
  logic       [          1:0] tag_valid;

  assign tag_valid = u_engine.u_events.push ? u_engine.u_events.push_valid : 2'b00;
  assign event_tag_out = event_tags[tag_read];

  always_comb begin
    event_tag_in = '{generation: generation_next, stale: 1'b0};
    if (pipe[2].valid && pipe[2].kind == ISSUED_REPORT) begin
      event_tag_in = '{
          generation: pipe[2].generation,
          stale: pipe[2].mine && pipe[2].generation != generation_next
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_write <= '0;
      tag_read  <= '0;
    end else begin
      tag_write <= tag_write + TAG_PTR_W'(tag_valid[0]) + TAG_PTR_W'(tag_valid[1]);
      tag_read  <= tag_read + TAG_PTR_W'(hole_take);
    end
  end

  always_ff @(posedge clk) begin
    if (tag_valid != '0) begin
      event_tags[tag_write] <= event_tag_in;
    end
    if (tag_valid == 2'b11) begin
      event_tags[tag_write+1'b1] <= event_tag_in;
    end
  end

  // LEDGER
  // Deliveries are counted where the engine sends a kept range on: a cut-through decision up to
  // its cut, a packet stored behind as it is queued, and a buffered packet as the chain holding
  // it is queued for release. Copies of the tracked sequence in stored packets and in the
  // tracked channel's run are followed by their first pages until a release or a splice.
  logic [1:0] delivered;
  logic [1:0] declared;
  logic [2:0] delivered_add;
  logic [2:0] live_add;
  logic [2:0] behind_add;
  logic [2:0] release_add;
  logic [2:0] declared_add;
  logic [1:0] run_copies;
  logic [1:0] run_copies_next;
  logic [MODEL_CHANNELS-1:0] run_live_next;
  page_t run_first_next[MODEL_CHANNELS];
  logic stale_range;  // a report of an earlier start declares the tracked sequence
  logic started_now;
  logic reveal_now;
  logic revealed;
  logic gen_active;
  logic maybe_unstarted;  // the tracked channel may have no session
  logic [7:0] gen_first;
  logic track_current;  // the tracked session is the channel's current one
  logic track_replaced;  // it was current and another session took its place
  logic start_pending;  // a first start without a token may still be undone
  logic start_port;
  logic first_start;
  logic end_op_s4;

  // With two sessions a channel, a token of the tracked session after another one took its place
  // can only resume it, and its accounting then carries on
  assign resume = at_s4.valid && at_s4.channel == track_channel && at_s4.session == track_session &&
      token_push && token.desc.token_kind == TOKEN_SESSION && track_replaced;
  assign restart = at_s4.valid && at_s4.channel == track_channel &&
      at_s4.session == track_session && token_push && token.desc.token_kind == TOKEN_SESSION &&
      !resume;
  assign generation_next = generation + 2'(restart);

  always_comb begin
    logic       port;
    logic       mine;
    logic       head_op;
    logic       end_op;
    logic       cut;
    logic [1:0] kept;
    seq_t       stop_at;
    seq_t       keep_end;
    logic       alive;
    logic       released_packet;
    logic       joined;
    logic       run_released;
    logic       run_spliced;
    logic       own_release;
    logic       admitted;
    logic       dropped;
    logic       passed;

    port            = at_s4.port;
    mine            = at_s4.channel == track_channel && at_s4.session == track_session;
    head_op         = at_s4.valid && at_s4.kind == ISSUED_HEAD;
    end_op          = at_s4.valid && at_s4.kind == ISSUED_END;
    cut             = aborted[port] || malformed[port];
    kept            = kept_before_cut(decision, abort_at[port]);
    stop_at         = decision.first_seq + (cut ? seq_t'(kept) : seq_t'(decision.count));
    keep_end        = keep.first_seq + seq_t'(keep.count);
    live_add        = '0;
    behind_add      = '0;
    release_add     = '0;
    declared_add    = '0;
    alive           = 1'b0;
    released_packet = 1'b0;
    joined          = 1'b0;
    run_released    = 1'b0;
    run_spliced     = 1'b0;
    own_release     = 1'b0;
    run_live_next   = run_live;
    run_first_next  = run_first;

    // Cut-through and stored-behind decisions
    if (head_op && mine && decision.action == DECIDE_FORWARD && covers(
            decision.first_seq, stop_at, track_seq
        )) begin
      live_add = 3'd1;
    end
    for (int i = 0; i < 2; i++) begin
      if (head_op && mine && defer_push[i] && defer_item[i].kind == DEFER_PACKET &&
          keep_write && keep_page == defer_item[i].first_page &&
          covers(
              keep.first_seq, (keep_end < stop_at) ? keep_end : stop_at, track_seq
          )) begin
        behind_add = behind_add + 3'd1;
      end
    end

    // A stored packet at its end operation stays alive in the range the engine keeps of it
    for (int i = 0; i < 2; i++) begin
      if (end_op && defer_push[i] && defer_item[i].kind == DEFER_RELEASE &&
          defer_item[i].first_page == at_s4.page) begin
        own_release = 1'b1;
      end
    end
    alive = end_op && at_s4.copy && keep_write && keep_page == at_s4.page &&
        keep.channel == chan_t'(track_channel) && covers(keep.first_seq, keep_end, track_seq);
    released_packet = alive && own_release;
    joined = alive && !own_release;

    // Runs start at an end operation that keeps a packet and neither links nor releases it
    if (end_op && keep_write && !link_valid && defer_push == '0) begin
      run_live_next[at_s4.channel]  = 1'b1;
      run_first_next[at_s4.channel] = keep_page;
    end
    for (int i = 0; i < 2; i++) begin
      if (defer_push[i] && defer_item[i].kind == DEFER_RELEASE &&
          run_live[defer_item[i].channel[0]] &&
          defer_item[i].first_page == run_first[defer_item[i].channel[0]]) begin
        run_live_next[defer_item[i].channel[0]] = 1'b0;
        if (defer_item[i].channel[0] == track_channel) begin
          run_released = 1'b1;
        end
      end
    end
    if (at_s4.valid && splice_valid && run_live[at_s4.channel] &&
        splice.first_page == run_first[at_s4.channel]) begin
      run_live_next[at_s4.channel] = 1'b0;
      run_spliced = (at_s4.channel == track_channel);
    end

    run_copies_next = run_copies;
    if (end_op && at_s4.channel == track_channel && keep_write && !link_valid && defer_push == '0)
    begin
      // A new run replaces whatever the channel held
      run_copies_next = '0;
    end
    run_copies_next = saturate(4'(run_copies_next) + 4'(joined));
    if (run_released) begin
      release_add = 3'(run_copies_next);
      run_copies_next = '0;
    end
    if (run_spliced) begin
      run_copies_next = '0;
    end
    release_add = release_add + 3'(released_packet);

    // Declared and abandoned ranges, counted in the start whose operation raised them
    stale_range = 1'b0;
    if (hole_take && hole_evt.channel == chan_t'(track_channel) && covers(
            hole_evt.lo, hole_evt.hi, track_seq
        )) begin
      if (event_tag_out.generation == generation_next &&
          hole_evt.session == session_t'(track_session) &&
          (hole_evt.kind == HOLE_DECLARED || hole_evt.kind == HOLE_SESSION ||
           (hole_evt.kind == HOLE_ABORT && hole_evt.declared_now))) begin
        declared_add = 3'd1;
      end
      if (event_tag_out.stale &&
          (hole_evt.kind == HOLE_DECLARED || hole_evt.kind == HOLE_SESSION ||
           (hole_evt.kind == HOLE_ABORT && hole_evt.declared_now))) begin
        stale_range = 1'b1;
      end
    end

    // Session starts of the tracked channel
    first_start = at_s4.valid && at_s4.channel == track_channel && maybe_unstarted && head_op &&
        decision.action == DECIDE_FORWARD && decision.end_kind == END_CONFIRM &&
        decision.skip == '0 && decision.first_seq == seq_t'(at_s4.first) && !token_push;
    started_now = at_s4.valid && at_s4.channel == track_channel && (
        (token_push && token.desc.token_kind == TOKEN_SESSION) || first_start ||
        (maybe_unstarted && end_op && at_s4.clean && !token_push &&
         (at_s4.heartbeat || own_release)));

    // What obliges an account: a packet of the tracked session on an enabled line, admitted at
    // its header, ended without an abort mark, or cut after delivering, that covers or passes it
    // The end or report of a packet forwarded before the tracked session started again obliges
    // nothing, because the session token voids what it delivered
    reveal_now = at_s4.valid && at_s4.kind != ISSUED_HEAD && at_s4.reveal &&
        !(at_s4.forwarded && at_s4.generation != generation);

    // A packet that ends while its channel may have no session obliges nothing unless it starts
    // one, because a later first start may begin below it
    if (at_s4.kind == ISSUED_END && maybe_unstarted && !started_now) begin
      reveal_now = 1'b0;
    end
`ifdef SEQ_ONCE_PREVIOUS_TAIL
    // A provisional packet whose session has become the previous one obliges nothing here
    if (at_s4.provisional && !track_current) begin
      reveal_now = 1'b0;
    end
`endif
    admitted = ((decision.action == DECIDE_FORWARD) ||
                (decision.action == DECIDE_STORE && decision.behind)) &&
        decision.end_kind != END_CONFIRM;
    dropped = decision.action == DECIDE_DROP && decision.end_kind == END_NONE && !aborted[port];
    passed = {1'b0, track_seq} < {1'b0, pkt_first[port]} + 9'(pkt_count[port]);
    if (head_op && mine && line_enabled(
            pkt_channel[port], pkt_line[port]
        ) && !pkt_short[port] && passed && (admitted || dropped)) begin
      reveal_now = 1'b1;
`ifdef SEQ_ONCE_UNDONE_START
      // A copy dropped while the first start may still be undone obliges nothing here
      if (start_pending && decision.action == DECIDE_DROP) begin
        reveal_now = 1'b0;
      end
`endif
    end
  end

  assign delivered_add = live_add + behind_add + release_add;
  assign end_op_s4 = at_s4.valid && at_s4.kind == ISSUED_END;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delivered       <= '0;
      declared        <= '0;
      run_copies      <= '0;
      run_live        <= '0;
      revealed        <= 1'b0;
      generation      <= '0;
      gen_active      <= 1'b0;
      track_current   <= 1'b0;
      track_replaced  <= 1'b0;
      start_pending   <= 1'b0;
      start_port      <= 1'b0;
      maybe_unstarted <= 1'b1;
    end else begin
      delivered  <= saturate(4'(restart ? 2'd0 : delivered) + 4'(delivered_add));
      declared   <= saturate(4'(restart ? 2'd0 : declared) + 4'(declared_add));
      run_copies <= run_copies_next;
      run_live   <= run_live_next;
      revealed   <= (revealed && !restart) || reveal_now;
      generation <= generation_next;
      if (started_now && at_s4.session == track_session) begin
        gen_active <= 1'b1;
      end
      if (started_now) begin
        track_current  <= (at_s4.session == track_session);
        track_replaced <= (at_s4.session != track_session) && track_current && !maybe_unstarted;
      end
      if (first_start) begin
        start_pending <= 1'b1;
        start_port    <= at_s4.port;
      end else if (started_now || (at_s4.valid && at_s4.port == start_port &&
                                   at_s4.channel == track_channel &&
                                   ((end_op_s4 && at_s4.clean) || at_s4.kind == ISSUED_REPORT))) begin
        start_pending <= 1'b0;
      end
      if (started_now) begin
        maybe_unstarted <= 1'b0;
      end else if (at_s4.valid && at_s4.kind == ISSUED_REPORT && at_s4.channel == track_channel &&
                   at_s4.undo) begin
        maybe_unstarted <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    run_first <= run_first_next;
    // A start seen without a token may be an admitted packet or a heartbeat of a session that
    // still stands, so it only ever raises the first owed sequence
    if (started_now && at_s4.session == track_session && !resume) begin
      gen_first <= (restart || !gen_active || at_s4.first > gen_first) ? at_s4.first : gen_first;
    end
  end

  logic owed;
  assign owed = gen_active && revealed && (track_seq >= gen_first);

  // PROPERTIES
  // Yosys takes one clocked expression per property. The testbench under dv/formal_sva binds the
  // same checks written as implications.
  assert property (@(posedge clk) disable iff (!rst_n) delivered <= 2'd1);
  assert property (@(posedge clk) disable iff (!rst_n) declared <= 2'd1);
  assert property (@(posedge clk) disable iff (!rst_n) !(delivered != '0 && declared != '0));
  assert property (@(posedge clk) disable iff (!rst_n)
      quiet_cycles != QUIET_W'(QUIET_BOUND) || !owed || (delivered != '0) || (declared != '0));
`ifndef SEQ_ONCE_STALE_RANGES
  assert property (@(posedge clk) disable iff (!rst_n) !stale_range);
`endif

`ifdef FORMAL
  // Reset in the first cycle only
  logic init = 1'b0;
  always_ff @(posedge clk) init <= 1'b1;
  always_comb begin
    if (!init) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  // Each way of settling the tracked sequence is reached
  cover property (@(posedge clk) disable iff (!rst_n) live_add != '0);
  cover property (@(posedge clk) disable iff (!rst_n) behind_add != '0);
  cover property (@(posedge clk) disable iff (!rst_n) release_add != '0);
  cover property (@(posedge clk) disable iff (!rst_n)
      declared_add != '0 && hole_evt.kind == HOLE_DECLARED);
  cover property (@(posedge clk) disable iff (!rst_n)
      declared_add != '0 && hole_evt.kind == HOLE_SESSION);
  cover property (@(posedge clk) disable iff (!rst_n)
      declared_add != '0 && hole_evt.kind == HOLE_ABORT);
  cover property (@(posedge clk) disable iff (!rst_n) restart);
  cover property (@(posedge clk) disable iff (!rst_n)
      quiet_cycles == QUIET_W'(QUIET_BOUND) && owed && delivered != '0);
  cover property (@(posedge clk) disable iff (!rst_n)
      quiet_cycles == QUIET_W'(QUIET_BOUND) && owed && declared != '0);
`endif

endmodule
