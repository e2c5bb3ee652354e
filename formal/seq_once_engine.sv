// Exactly-once sequencing through the arbitration engine pipeline and the gap timers, for one tracked sequence.
module seq_once_engine #(
    parameter int unsigned QUIET_BOUND = 40  // cycles after the last header until every check holds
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
    input logic [1:0]      offer_runt,
    input logic [1:0]      finish,
    input logic [1:0]      aborted,
    input logic [1:0][1:0] abort_at,
    input logic [1:0]      report_empty,
    input logic [1:0]      full,
    input logic [1:0][1:0] pages,

    // Backpressure and buffer feedback
    input logic       hole_ready,
    input logic       room,
    input logic [4:0] park_room,
    input logic       page_freed,
    input logic       page_freed_chan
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
  localparam int unsigned SLOTS = 4;
  localparam int unsigned QUIET_W = $clog2(
      QUIET_BOUND + 1
  );  // writer tags, and ahead runs of the two channels

  typedef enum logic [2:0] {
    PORT_IDLE   = 3'd0,
    PORT_HEAD   = 3'd1,  // header offered to the engine
    PORT_DECIDE = 3'd2,  // waiting for the decision
    PORT_END    = 3'd3,  // end operation owed
    PORT_REPORT = 3'd4   // late abort report owed
  } port_state_e;

  // CONFIGURATION AND TRACKED SEQUENCE
  logic                                track_channel;
  logic                                track_session;
  logic      [               7:0]      track_seq;
  chan_cfg_t                           chan_cfg      [MAX_CHANNELS];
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

  always_comb begin
    for (int channel = 0; channel < MAX_CHANNELS; channel++) begin
      chan_cfg[channel] = '0;
    end
    for (int channel = 0; channel < MODEL_CHANNELS; channel++) begin
      chan_cfg[channel].enable      = enable[channel];
      chan_cfg[channel].arb_mode    = mode[channel];
      chan_cfg[channel].wait_window = 16'(window[channel]);
      chan_cfg[channel].ahead_cap   = 16'(cap[channel]);
    end
  end

  function automatic logic line_enabled(input logic channel, input logic line);
    return enable[channel] && (mode[channel] == ARB_FIRST ||
                               (mode[channel] == ARB_A_ONLY && !line) ||
                               (mode[channel] == ARB_B_ONLY && line));
  endfunction

  // ENVIRONMENT STATE
  logic                                   stopped;
  logic                                   quiet;
  logic         [       QUIET_W-1:0]      quiet_cycles;
  port_state_e                            port_state        [ MODEL_PORTS];
  logic         [   MODEL_PORTS-1:0]      pkt_channel;
  logic         [   MODEL_PORTS-1:0]      pkt_line;
  logic         [   MODEL_PORTS-1:0]      pkt_session;
  logic         [   MODEL_PORTS-1:0]      pkt_runt;
  logic         [   MODEL_PORTS-1:0][7:0] pkt_seq;
  logic         [   MODEL_PORTS-1:0][1:0] pkt_count;
  decision_t                              pkt_decision      [ MODEL_PORTS];
  end_kind_e                              pkt_end_kind      [ MODEL_PORTS];
  logic         [   MODEL_PORTS-1:0]      pkt_aborted;
  logic         [   MODEL_PORTS-1:0]      pkt_full;
  logic         [   MODEL_PORTS-1:0]      pkt_kept;  // END_CONFIRM: a kept byte reached the merge
  logic         [   MODEL_PORTS-1:0]      pkt_report;  // END_CONFIRM: a report follows the end
  logic         [   MODEL_PORTS-1:0][1:0] pkt_pages;
  seq_t                                   pkt_missing       [ MODEL_PORTS];  // k of a late abort
  logic         [   MODEL_PORTS-1:0]      generation;
  logic         [   MODEL_PORTS-1:0]      end_held;
  logic         [MODEL_CHANNELS-1:0][1:0] line_session;
  logic         [   MODEL_PORTS-1:0]      report_ready;
  logic                                   report_pick;
  logic                                   report_held;
  logic                                   report_port;
  logic                                   active_port;

  // DESIGN
  logic         [   MODEL_PORTS-1:0]      head_valid;
  logic         [   MODEL_PORTS-1:0]      head_ready;
  head_t                                  head              [ MODEL_PORTS];
  logic         [   MODEL_PORTS-1:0]      decision_valid;
  decision_t                              decision;
  logic         [   MODEL_PORTS-1:0]      end_valid;
  logic         [   MODEL_PORTS-1:0]      end_ready;
  end_req_t                               end_req           [ MODEL_PORTS];
  logic                                   declare_cmd_valid;
  logic                                   declare_cmd_ready;
  declare_cmd_t                           declare_cmd;
  logic                                   hole_evt_valid;
  logic                                   hole_evt_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  hole_evt_t                              hole_evt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   abort_rpt_valid;
  logic                                   abort_rpt_ready;
  abort_rpt_t                             abort_rpt;
  expect_t                                expect_head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                   expect_pop;
  logic         [               1:0]      park_valid;
  park_t                                  parks             [           2];
  logic         [               1:0]      link_valid;
  link_t                                  links             [           2];
  stat_inc_t                              stat_inc          [ENGINE_STATS];
  logic                                   replay_end_ready;
  logic                                   chan_read_ready;
  logic                                   chan_read_done;
  chan_read_rsp_t                         chan_read_rsp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [               2:0]      relabel_valid;
  relabel_t                               relabels          [           3];
  logic         [               4:0]      park_free;
  logic                                   hole_take;
  logic                                   hole_arms;
  logic                                   hole_stops;
  logic         [              15:0]      window_late;

  // The configuration is fixed after reset, so its register file is a lookup one cycle late
  logic      cfg_read;
  chan_t     cfg_read_channel;
  chan_cfg_t cfg_rdata;

  always_ff @(posedge clk) begin
    if (cfg_read) begin
      cfg_rdata <= chan_cfg[cfg_read_channel];
    end
  end

  // Session tokens are never reported sent. A packet ticketed before a session token holds its
  // channel until its abort is handled, so the token cannot have left when that report is judged.
  hfh_arb_engine #(
      .CFG(CFG)
  ) u_engine (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_read          (cfg_read),
      .cfg_read_channel  (cfg_read_channel),
      .cfg_rdata         (cfg_rdata),
      .head_valid        (head_valid),
      .head_ready        (head_ready),
      .head              (head),
      .decision_valid    (decision_valid),
      .decision          (decision),
      .end_valid         (end_valid),
      .end_ready         (end_ready),
      .end_req           (end_req),
      .declare_cmd_valid (declare_cmd_valid),
      .declare_cmd_ready (declare_cmd_ready),
      .declare_cmd       (declare_cmd),
      .hole_evt_valid    (hole_evt_valid),
      .hole_evt_ready    (hole_evt_ready),
      .hole_evt          (hole_evt),
      .abort_rpt_valid   (abort_rpt_valid),
      .abort_rpt_ready   (abort_rpt_ready),
      .abort_rpt         (abort_rpt),
      .expect_valid      (abort_rpt_valid),
      .expect_head       (expect_head),
      .expect_pop        (expect_pop),
      .replay_end_valid  (1'b0),
      .replay_end_ready  (replay_end_ready),
      .replay_end        ('0),
      .park_free         (park_free),
      .park_valid        (park_valid),
      .parks             (parks),
      .relabel_valid     (relabel_valid),
      .relabels          (relabels),
      .link_valid        (link_valid),
      .links             (links),
      .session_sent_valid(1'b0),
      .session_sent      ('0),
      .page_freed_valid  (page_freed),
      .page_freed_channel(chan_t'(page_freed_chan)),
      .chan_read_valid   (1'b0),
      .chan_read_ready   (chan_read_ready),
      .chan_read_channel ('0),
      .chan_read_done    (chan_read_done),
      .chan_read_rsp     (chan_read_rsp),
      .stat_inc          (stat_inc)
  );

  // The same arm and stop terms as the gap unit puts in front of its timers
  assign hole_take = hole_evt_valid && hole_evt_ready;
  assign hole_arms = hole_take && ((hole_evt.kind == HOLE_OPEN) ||
      (hole_evt.kind == HOLE_ABORT && !hole_evt.declared_now && hole_evt.lo != hole_evt.hi));
  assign hole_stops = hole_take && ((hole_evt.kind == HOLE_FILLED) ||
      (hole_evt.kind == HOLE_DECLARED) || (hole_evt.kind == HOLE_SESSION && hole_evt.token_sent));

  // The timer takes the window a cycle after the arm, as from the gap unit's register file
  always_ff @(posedge clk) begin
    window_late <= chan_cfg[hole_evt.channel].wait_window;
  end

  hfh_gap_timer #(
      .CFG(CFG)
  ) u_timer (
      .clk              (clk),
      .rst_n            (rst_n),
      .hole_arms        (hole_arms),
      .hole_stops       (hole_stops),
      .hole_channel_id  (hole_evt.channel[0]),
      .hole_short       (chan_cfg[hole_evt.channel].wait_window <= 16'd1),
      .hole_two         (chan_cfg[hole_evt.channel].wait_window == 16'd2),
      .hole_id          (hole_evt.hole_id),
      .window_late      (window_late),
      .declare_room     (room || quiet),
      .declare_cmd_valid(declare_cmd_valid),
      .declare_cmd_ready(declare_cmd_ready),
      .declare_cmd      (declare_cmd)
  );

  // ENVIRONMENT
  // After stop no header is offered, every owed end and report goes out at once and the
  // consumers never stall.
  assign quiet = stopped;
  assign hole_evt_ready = hole_ready || quiet;
  assign park_free = quiet ? 5'd16 : ((park_room > 5'd16) ? 5'd16 : park_room);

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

  // Headers
  always_comb begin
    for (int port = 0; port < MODEL_PORTS; port++) begin
      head_valid[port]   = (port_state[port] == PORT_HEAD);
      head[port]         = '0;
      head[port].channel = chan_t'(pkt_channel[port]);
      head[port].line    = pkt_line[port];
      head[port].runt    = pkt_runt[port];
      head[port].seq     = seq_t'(pkt_seq[port]);
      head[port].count   = count_t'(pkt_count[port]);
      head[port].session = session_t'(pkt_session[port]);
    end
  end

  // Packet ends, as the trim builds them
  always_comb begin
    for (int port = 0; port < MODEL_PORTS; port++) begin
      end_valid[port] = (port_state[port] == PORT_END) && (end_held[port] || finish[port] || quiet);
      end_req[port] = '0;
      end_req[port].kind = pkt_end_kind[port];
      end_req[port].channel = chan_t'(pkt_channel[port]);
      end_req[port].lo = pkt_decision[port].first_seq;
      end_req[port].hi = pkt_decision[port].first_seq + seq_t'(pkt_decision[port].keep_count);
      end_req[port].seq_end = seq_t'(pkt_seq[port]) + seq_t'(pkt_count[port]);
      end_req[port].session = session_t'(pkt_session[port]);
      end_req[port].ticket = pkt_decision[port].ticket;
      end_req[port].aborted = pkt_aborted[port];
      end_req[port].trimmed = pkt_decision[port].trimmed;
      end_req[port].kept = pkt_kept[port];
      if (pkt_end_kind[port] == END_HEARTBEAT) begin
        end_req[port].lo = seq_t'(pkt_seq[port]);
        end_req[port].hi = seq_t'(pkt_seq[port]);
      end
      if (pkt_decision[port].plan == PLAN_STORE) begin
        end_req[port].full        = pkt_full[port];
        end_req[port].chain.tag   = {2'b00, generation[port], 1'(port)};
        end_req[port].chain.pages = pages_t'(pkt_pages[port]);
      end
    end
  end

  // Late abort reports. Reports of one channel come in ticket order, as the merge sent them.
  always_comb begin
    for (int port = 0; port < MODEL_PORTS; port++) begin
      logic behind_other;
      behind_other = (port_state[1-port] == PORT_REPORT) &&
          (pkt_channel[1-port] == pkt_channel[port]) &&
          (pkt_decision[1-port].ticket < pkt_decision[port].ticket);
      report_ready[port] = (port_state[port] == PORT_REPORT) && !behind_other &&
          (finish[port] || quiet);
    end
    report_pick = report_ready[0] ? 1'b0 : 1'b1;
  end

  assign active_port = report_held ? report_port : report_pick;

  assign abort_rpt_valid = report_held || (report_ready != '0);
  always_comb begin
    abort_rpt = '0;
    abort_rpt.channel = chan_t'(pkt_channel[active_port]);
    abort_rpt.first_missing = pkt_missing[active_port];
    abort_rpt.packet_end    = pkt_decision[active_port].first_seq +
        seq_t'(pkt_decision[active_port].keep_count);
    abort_rpt.delivered_any = (pkt_missing[active_port] != pkt_decision[active_port].first_seq);
    expect_head = '0;
    expect_head.channel = chan_t'(pkt_channel[active_port]);
    expect_head.ticket = pkt_decision[active_port].ticket;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_held <= 1'b0;
      report_port <= 1'b0;
    end else if (abort_rpt_valid && abort_rpt_ready) begin
      report_held <= 1'b0;
    end else if (abort_rpt_valid) begin
      report_held <= 1'b1;
      report_port <= active_port;
    end
  end

  // Port sequence: header, decision, then the end operation or report the decision owes
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [1:0] kept_before_abort(input decision_t taken, input logic [1:0] at);
    return (taken.keep_count > count_t'(at)) ? at : 2'(taken.keep_count);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic offer_session(input logic [MODEL_CHANNELS-1:0][1:0] sessions,
                                         input logic channel, input logic line, input logic up);
    return sessions[channel][line] || up;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < MODEL_PORTS; port++) begin
        port_state[port] <= PORT_IDLE;
      end
      generation   <= '0;
      end_held     <= '0;
      line_session <= '0;
    end else begin
      for (int port = 0; port < MODEL_PORTS; port++) begin
        unique case (port_state[port])
          PORT_IDLE: begin
            if (offer[port] && !stopped && !stop) begin
              line_session[offer_channel[port]][offer_line[port]] <= offer_session(
                  line_session, offer_channel[port], offer_line[port], offer_session_up[port]
              );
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
              if (decision.plan == PLAN_LIVE && decision.end_kind == END_NONE) begin
                if (decision.keep_count == '0 || (aborted[port] && report_empty[port] &&
                    kept_before_abort(
                        decision, abort_at[port]
                    ) == '0)) begin
                  port_state[port] <= PORT_END;
                end else if (aborted[port]) begin
                  port_state[port] <= PORT_REPORT;
                end else begin
                  port_state[port] <= PORT_IDLE;
                end
              end else if (decision.end_kind != END_NONE) begin
                port_state[port] <= PORT_END;
              end else begin
                port_state[port] <= PORT_IDLE;
              end
            end
          end

          PORT_END: begin
            end_held[port] <= end_valid[port] && !end_ready[port];
            if (end_valid[port] && end_ready[port]) begin
              // A packet of an unconfirmed session that kept bytes before its abort is reported too
              port_state[port] <= pkt_report[port] ? PORT_REPORT : PORT_IDLE;
              if (pkt_decision[port].plan == PLAN_STORE) begin
                generation[port] <= !generation[port];
              end
            end
          end

          PORT_REPORT: begin
            if (abort_rpt_valid && abort_rpt_ready && active_port == 1'(port)) begin
              port_state[port] <= PORT_IDLE;
            end
          end

          default: port_state[port] <= PORT_IDLE;
        endcase
      end
    end
  end

  // Packet fields, taken with the offer and the decision
  always_ff @(posedge clk) begin
    for (int port = 0; port < MODEL_PORTS; port++) begin
      if (port_state[port] == PORT_IDLE) begin
        pkt_channel[port] <= offer_channel[port];
        pkt_line[port] <= offer_line[port];
        pkt_session[port] <= offer_session(
            line_session, offer_channel[port], offer_line[port], offer_session_up[port]
        );
        pkt_seq[port] <= offer_seq[port];
        pkt_count[port] <= offer_count[port];
        pkt_runt[port] <= offer_runt[port];
      end
      if (port_state[port] == PORT_DECIDE && decision_valid[port]) begin
        pkt_decision[port] <= decision;
        pkt_aborted[port] <= aborted[port];
        pkt_full[port] <= full[port];
        pkt_pages[port] <= (pages[port] == 2'd0 && !full[port]) ? 2'd1 : pages[port];
        pkt_missing[port] <= decision.first_seq + seq_t'(kept_before_abort(
            decision, abort_at[port]
        ));
        pkt_end_kind[port] <= decision.end_kind;
        pkt_kept[port] <= !(decision.keep_count == '0 || (aborted[port] && report_empty[port] &&
            kept_before_abort(
            decision, abort_at[port]
        ) == '0));
        pkt_report[port] <= decision.end_kind == END_CONFIRM && aborted[port] &&
            !(decision.keep_count == '0 || (report_empty[port] && kept_before_abort(
            decision, abort_at[port]
        ) == '0));
        if (decision.end_kind == END_CONFIRM && (decision.keep_count == '0 ||
            (aborted[port] && report_empty[port] && kept_before_abort(
            decision, abort_at[port]
        ) == '0))) begin
          pkt_aborted[port] <= 1'b1;
        end
        if (decision.plan == PLAN_LIVE && decision.end_kind == END_NONE &&
            (decision.keep_count == '0 || (aborted[port] && report_empty[port] &&
             kept_before_abort(
                decision, abort_at[port]
            ) == '0))) begin
          // Nothing kept: the trim ends the packet itself
          pkt_aborted[port]  <= 1'b1;
          pkt_end_kind[port] <= END_ABORT;
        end
      end
    end
  end

  // LEDGER
  // Copies of the tracked sequence held in buffer chains, by owner. A stored packet goes to its
  // writer tag at its end operation, and relabels move whole chains. A move to the release queue
  // is a delivery, a move to the free list drops the copy.
  logic [SLOTS-1:0][1:0] writer_copies;
  logic [SLOTS-1:0][1:0] ahead_copies;
  logic [      1:0]      delivered;
  logic [      1:0]      declared;
  logic [      2:0]      delivered_add;
  logic [      2:0]      live_add;  // cut-through packets
  logic [      2:0]      release_add;  // chains moved to the release queue
  logic [      2:0]      declared_add;
  logic                  revealed;
  logic                  session_begun;
  logic [      7:0]      session_first;
  logic [SLOTS-1:0][1:0] writer_next;
  logic [SLOTS-1:0][1:0] ahead_next;

  function automatic logic [1:0] saturate(input logic [3:0] value);
    return (value > 4'd3) ? 2'd3 : value[1:0];
  endfunction

  function automatic logic covers(input seq_t lo, input seq_t hi, input logic [7:0] seq);
    return (lo <= seq_t'(seq)) && (seq_t'(seq) < hi);
  endfunction

  assign delivered_add = live_add + release_add;

  always_comb begin
    seq_t         stop_at;
    logic   [1:0] moved;
    owner_t       from;
    owner_t       to;
    live_add     = '0;
    release_add  = '0;
    declared_add = '0;
    stop_at      = '0;
    moved        = '0;
    from         = '0;
    to           = '0;
    writer_next  = writer_copies;
    ahead_next   = ahead_copies;

    // Live packets deliver up to their abort point
    for (int port = 0; port < MODEL_PORTS; port++) begin
      if (port_state[port] == PORT_DECIDE && decision_valid[port] &&
          decision.plan == PLAN_LIVE && pkt_channel[port] == track_channel &&
          pkt_session[port] == track_session) begin
        stop_at = aborted[port] ?
            decision.first_seq + seq_t'(kept_before_abort(decision, abort_at[port])) :
            decision.first_seq + seq_t'(decision.keep_count);
        if (covers(decision.first_seq, stop_at, track_seq)) begin
          live_add = live_add + 1'b1;
        end
      end
    end

    // Relabels, in list order
    for (int i = 0; i < 3; i++) begin
      if (relabel_valid[i]) begin
        from  = relabels[i].from;
        to    = relabels[i].to;
        moved = '0;
        if (from.kind == OWN_WRITER && from.id[6:2] == '0) begin
          moved = writer_next[from.id[1:0]];
          writer_next[from.id[1:0]] = '0;
        end else if (from.kind == OWN_AHEAD && from.id[5:1] == '0) begin
          moved = ahead_next[{from.id[6], from.id[0]}];
          ahead_next[{from.id[6], from.id[0]}] = '0;
        end
        if (to.kind == OWN_QUEUED) begin
          release_add = release_add + 3'(moved);
        end else if (to.kind == OWN_WRITER && to.id[6:2] == '0) begin
          writer_next[to.id[1:0]] = saturate(4'(writer_next[to.id[1:0]]) + 4'(moved));
        end else if (to.kind == OWN_AHEAD && to.id[5:1] == '0) begin
          ahead_next[{to.id[6], to.id[0]}] =
              saturate(4'(ahead_next[{to.id[6], to.id[0]}]) + 4'(moved));
        end
      end
    end

    // Stored packets enter their writer's chain at their end operation
    for (int port = 0; port < MODEL_PORTS; port++) begin
      if (end_valid[port] && end_ready[port] && pkt_decision[port].plan == PLAN_STORE &&
          !pkt_full[port] && pkt_channel[port] == track_channel &&
          pkt_session[port] == track_session &&
          covers(
              end_req[port].lo, end_req[port].hi, track_seq
          )) begin
        writer_next[{generation[port], 1'(port)}] =
            saturate(4'(writer_next[{generation[port], 1'(port)}]) + 4'd1);
      end
    end

    // Declared and abandoned ranges
    if (hole_take && hole_evt.channel == chan_t'(track_channel) &&
        hole_evt.session == session_t'(track_session) &&
        covers(
            hole_evt.lo, hole_evt.hi, track_seq
        ) && (hole_evt.kind == HOLE_DECLARED || hole_evt.kind == HOLE_SESSION ||
              (hole_evt.kind == HOLE_ABORT && hole_evt.declared_now))) begin
      declared_add = 3'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writer_copies <= '0;
      ahead_copies  <= '0;
      delivered     <= '0;
      declared      <= '0;
    end else begin
      writer_copies <= writer_next;
      ahead_copies  <= ahead_next;
      delivered     <= saturate(4'(delivered) + 4'(delivered_add));
      declared      <= saturate(4'(declared) + 4'(declared_add));
    end
  end

  // What obliges the design to account for the tracked sequence: a packet of its session on an
  // enabled line has ended clean past it, or was admitted at its header, and the session began
  // at or below it.
  logic       reveal_now;
  logic       begin_now;
  logic [7:0] begin_seq;

  always_comb begin
    reveal_now = 1'b0;
    begin_now  = 1'b0;
    begin_seq  = '0;
    for (int port = 0; port < MODEL_PORTS; port++) begin
      logic mine;
      logic past;
      logic admitted;
      logic clean_end;
      logic clean_drop;
      mine = pkt_channel[port] == track_channel && pkt_session[port] == track_session;
      past = {1'b0, track_seq} < {1'b0, pkt_seq[port]} + 9'(pkt_count[port]);
      // A packet of an unconfirmed session may be a first start that is undone, so it reveals
      // its range only by a clean end or a delivering abort
      admitted = port_state[port] == PORT_DECIDE && decision_valid[port] &&
          (decision.plan == PLAN_LIVE || decision.end_kind == END_QUEUED) &&
          decision.end_kind != END_CONFIRM;
      clean_drop = port_state[port] == PORT_DECIDE && decision_valid[port] &&
          decision.plan != PLAN_LIVE && decision.end_kind == END_NONE && !aborted[port];
      clean_end = (end_valid[port] && end_ready[port] && !pkt_aborted[port]) ||
          (abort_rpt_valid && abort_rpt_ready && active_port == 1'(port) &&
           abort_rpt.delivered_any);
      if (mine && past && line_enabled(
              pkt_channel[port], pkt_line[port]
          ) && !pkt_runt[port] && (admitted || clean_drop || clean_end)) begin
        reveal_now = 1'b1;
      end
    end

    // A session begins where its report to hfh_gap says: a session token, or a first start
    // without one, reported with an empty range when it takes hold
    if (hole_take && hole_evt.kind == HOLE_SESSION && hole_evt.channel == chan_t'(track_channel) &&
        hole_evt.new_session == session_t'(track_session) &&
        (hole_evt.token_sent || hole_evt.lo == hole_evt.hi)) begin
      begin_now = 1'b1;
      begin_seq = 8'(hole_evt.new_first);
    end
  end

  // A packet seen before its session is reported obliges nothing, because a first start may
  // still be undone and the session may then begin below that packet
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      revealed      <= 1'b0;
      session_begun <= 1'b0;
    end else begin
      revealed      <= revealed || (reveal_now && (session_begun || begin_now));
      session_begun <= session_begun || begin_now;
    end
  end

  always_ff @(posedge clk) begin
    if (begin_now && !session_begun) begin
      session_first <= begin_seq;
    end
  end

  logic owed;
  assign owed = revealed && session_begun && (track_seq >= session_first);

  // PROPERTIES
  // Yosys takes one clocked expression per property. The testbench under dv/formal_sva binds the
  // same checks written as implications.
  assert property (@(posedge clk) disable iff (!rst_n) delivered <= 2'd1);
  assert property (@(posedge clk) disable iff (!rst_n) declared <= 2'd1);
  assert property (@(posedge clk) disable iff (!rst_n) !(delivered != '0 && declared != '0));
  assert property (@(posedge clk) disable iff (!rst_n)
      quiet_cycles != QUIET_W'(QUIET_BOUND) || !owed || (delivered != '0) || (declared != '0));

`ifdef FORMAL
  // Reset in the first cycle only
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  // Each way of settling the tracked sequence is reached
  cover property (@(posedge clk) disable iff (!rst_n) live_add != '0);
  cover property (@(posedge clk) disable iff (!rst_n) release_add != '0);
  cover property (@(posedge clk) disable iff (!rst_n)
      hole_take && declared_add != '0 && hole_evt.kind == HOLE_DECLARED);
  cover property (@(posedge clk) disable iff (!rst_n)
      hole_take && declared_add != '0 && hole_evt.kind == HOLE_SESSION);
  cover property (@(posedge clk) disable iff (!rst_n)
      hole_take && declared_add != '0 && hole_evt.kind == HOLE_ABORT);
  cover property (@(posedge clk) disable iff (!rst_n)
      quiet_cycles == QUIET_W'(QUIET_BOUND) && owed && delivered != '0);
  cover property (@(posedge clk) disable iff (!rst_n)
      quiet_cycles == QUIET_W'(QUIET_BOUND) && owed && declared != '0);
`endif

endmodule
