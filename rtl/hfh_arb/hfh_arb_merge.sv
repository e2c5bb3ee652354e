// Merge of the live ports, gap tokens, deferred items and replay into one stream in ticket order.
module hfh_arb_merge #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    parameter type mrg_beat_t = hfh_pkg::mrg_beat_t,
    localparam int unsigned PORTS = CFG.ports,
    localparam int unsigned CHANNELS = CFG.channels,
    localparam int unsigned TOKEN_FREE_W = $clog2(hfh_arb_pkg::TOKEN_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic                   [PORTS-1:0] live_valid,
    output logic                   [PORTS-1:0] live_ready,
    input  hfh_arb_pkg::src_beat_t             live      [PORTS],
    input  logic                   [PORTS-1:0] live_due,

    // Decisions from the engine, one a cycle, which bring the live tickets
    input logic                   [PORTS-1:0] decision_valid,
    // Only the action and the ticket are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input hfh_arb_pkg::decision_t             decision,
    /* verilator lint_on UNUSEDSIGNAL */

    // Token queue pushes from the engine, never refused
    input  logic                                        token_push,
    // A token carries only its kind, channel, epoch and first sequence
    /* verilator lint_off UNUSEDSIGNAL */
    input  hfh_arb_pkg::token_item_t                    token,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                     [TOKEN_FREE_W-1:0] token_free,

    // Deferred reader and replay source, which share the deferred credits
    input  logic                   deferred_valid,
    output logic                   deferred_ready,
    input  hfh_arb_pkg::src_beat_t deferred,
    input  logic                   replay_valid,
    output logic                   replay_ready,
    input  hfh_arb_pkg::src_beat_t replay,
    input  logic                   deferred_credit,

    output logic      mrg_beat_valid,
    input  logic      mrg_beat_ready,
    output mrg_beat_t mrg_beat,

    output logic                    item_done_valid,
    output hfh_arb_pkg::item_done_t item_done
);

  import hfh_pkg::*;
  import hfh_arb_pkg::*;

  localparam int unsigned PORT_IDX_W = clog2_min1(PORTS);
  localparam int unsigned CREDIT_W = $clog2(DEFERRED_CREDITS + 2);

  typedef logic [CHANNELS-1:0][TICKET_W-1:0] serve_t;

  typedef struct packed {
    token_e  token_kind;
    chan_t   channel;
    logic    epoch;
    seq_t    first_seq;
    ticket_t ticket;
  } queued_token_t;

  typedef enum logic [1:0] {
    SHARED_NONE     = 2'd0,
    SHARED_DEFERRED = 2'd1,
    SHARED_REPLAY   = 2'd2
  } shared_e;

  typedef enum logic [1:0] {
    PICK_LIVE   = 2'd0,
    PICK_TOKEN  = 2'd1,
    PICK_SHARED = 2'd2
  } pick_e;

  logic      load;
  logic      take;
  pick_e     pick;
  src_beat_t chosen;
  logic      chosen_replay;
  serve_t    serve;

  // A read is an AND-OR over the channels, which takes about half the cells of an index mux
  function automatic ticket_t serve_of(input serve_t counts, input chan_t channel);
    ticket_t value;
    value = '0;
    for (int index = 0; index < int'(CHANNELS); index++) begin
      value |= counts[index] & {TICKET_W{channel == chan_t'(index)}};
    end
    return value;
  endfunction

  // LIVE PORTS
  // A packet's first beat waits until its ticket is served. Later beats pass, because nothing
  // else of the channel can advance the count meanwhile. Each port's turn is a flop. It is
  // looked up once, in the cycle the port's decision lands, against the count after that
  // cycle's advance, and then follows the advances of its channel. The first beat loses no
  // cycle.
  //
  // Every source's ready is a flop, set while its one-entry skid is empty. A beat offered while
  // the ready is up is either picked at once or held in the skid, and the skid is offered in
  // its place until it is picked. The held beat keeps a turn flop of its own, because the port
  // may already show the next packet, whose decision reloads the port's turn.
  logic      [     PORTS-1:0] live_held;
  src_beat_t                  live_skid     [PORTS];
  logic      [     PORTS-1:0] live_skid_turn;
  logic      [     PORTS-1:0] live_offer;
  src_beat_t                  live_beat     [PORTS];
  logic      [     PORTS-1:0] live_go;
  logic      [     PORTS-1:0] live_turn;
  logic      [     PORTS-1:0] live_taken;
  logic                       live_any;
  logic      [PORT_IDX_W-1:0] live_pick;
  logic      [PORT_IDX_W-1:0] live_next;  // round-robin start

  assign live_ready = ~live_held;

  always_comb begin
    for (int port = 0; port < int'(PORTS); port++) begin
      live_offer[port] = live_held[port] || live_valid[port];
      live_beat[port]  = live_held[port] ? live_skid[port] : live[port];
      live_go[port]    = live_offer[port] && (!live_beat[port].beat.first ||
          (live_held[port] ? live_skid_turn[port] : live_turn[port]));
    end
    live_any  = 1'b0;
    live_pick = live_next;
    for (int offset = int'(PORTS) - 1; offset >= 0; offset--) begin
      if (live_go[PORT_IDX_W'(unsigned'(int'(live_next)+offset))]) begin
        live_any  = 1'b1;
        live_pick = PORT_IDX_W'(unsigned'(int'(live_next) + offset));
      end
    end
  end

  // TOKEN QUEUE
  logic          token_valid;
  logic          token_pop;
  queued_token_t token_in;
  queued_token_t token_head;
  src_beat_t     token_beat;

  assign token_in = '{
          token_kind: token.desc.token_kind,
          channel: token.desc.channel,
          epoch: token.desc.epoch,
          first_seq: token.desc.first_seq,
          ticket: token.ticket
      };

  // Tokens rarely wait, so the queue sits in a register file with its head in flops
  hfh_fifo #(
      .item_t(queued_token_t),
      .DEPTH (TOKEN_DEPTH),
      .IN_RAM(1'b1)
  ) u_tokens (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (token_push),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_item  (token_in),
      .out_valid(token_valid),
      .out_ready(token_pop),
      .out_item (token_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_comb begin
    token_beat                      = '0;
    token_beat.beat.first           = 1'b1;
    token_beat.beat.last            = 1'b1;
    token_beat.beat.desc.token      = 1'b1;
    token_beat.beat.desc.token_kind = token_head.token_kind;
    token_beat.beat.desc.channel    = token_head.channel;
    token_beat.beat.desc.epoch      = token_head.epoch;
    token_beat.beat.desc.first_seq  = token_head.first_seq;
    token_beat.ticketed             = 1'b1;
    token_beat.ticket               = token_head.ticket;
    token_beat.channel              = token_head.channel;
    token_beat.item_last            = 1'b1;
  end

  // The engine counts its pushes against this figure, so it comes from a register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_free <= TOKEN_FREE_W'(TOKEN_DEPTH);
    end else begin
      token_free <= token_free - TOKEN_FREE_W'(token_push) + TOKEN_FREE_W'(token_pop);
    end
  end

  // DEFERRED AND REPLAY SKIDS
  // The deferred reader and the replay source share one skid, and their readies, both flops,
  // are never up together.
  logic      shared_held;
  logic      shared_held_replay;  // the held beat is a replay beat
  src_beat_t shared_skid;
  logic      ready_replay;  // which source the shared ready goes to
  logic      deferred_offer;
  logic      replay_offer;
  src_beat_t shared_in;  // the beat the shared source offers
  chan_t     deferred_channel;  // of the deferred item, for its ticket check
  ticket_t   deferred_ticket;
  logic      deferred_taken;
  logic      deferred_served;  // the deferred item's ticket is served
  logic      deferred_served_next;

  // A deferred item takes the ready only once its ticket is served, so an item that waits for
  // its turn never holds the skid against replay.
  assign deferred_ready = !shared_held && !ready_replay && deferred_served;
  assign replay_ready   = !shared_held && ready_replay;

  always_comb begin
    deferred_offer = shared_held ? !shared_held_replay : (deferred_valid && deferred_ready);
    replay_offer   = shared_held ? shared_held_replay : (replay_valid && replay_ready);
    shared_in      = shared_held ? shared_skid : (ready_replay ? replay : deferred);
    deferred_channel = (shared_held && !shared_held_replay) ? shared_skid.channel :
        deferred.channel;
    deferred_ticket = (shared_held && !shared_held_replay) ? shared_skid.ticket : deferred.ticket;
  end

  // QUEUED TICKET CHECKS
  // The token head and the deferred item share one registered read of the serve counts, taken
  // in turns while both wait. A match holds until the item leaves, because only the item itself
  // can advance its channel's count, so each item loses one cycle and not one per beat. The
  // deferred item is checked from the reader's output while the skid holds no deferred beat, so
  // the check need not wait for the shared ready.
  logic deferred_check_valid;
  logic token_served;
  logic token_check;
  logic deferred_check;
  logic check_turn;
  logic check_match;

  always_comb begin
    deferred_check_valid = (shared_held && !shared_held_replay) || deferred_valid;
    token_check = token_valid && !token_served && (check_turn || deferred_served ||
        !deferred_check_valid);
    deferred_check = deferred_check_valid && !deferred_served && !token_check;
    check_match = token_check ? (serve_of(serve, token_head.channel) == token_head.ticket) :
        (serve_of(serve, deferred_channel) == deferred_ticket);
  end

  always_comb begin
    if (deferred_taken && shared_in.item_last) begin
      deferred_served_next = 1'b0;
    end else if (deferred_check && check_match) begin
      deferred_served_next = 1'b1;
    end else begin
      deferred_served_next = deferred_served;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_served    <= 1'b0;
      deferred_served <= 1'b0;
      check_turn      <= 1'b0;
    end else begin
      check_turn <= !check_turn;
      if (token_pop) begin
        token_served <= 1'b0;
      end else if (token_check && check_match) begin
        token_served <= 1'b1;
      end
      deferred_served <= deferred_served_next;
    end
  end

  // DEFERRED CREDITS
  // While a live packet is due the shared source keeps at most DEFERRED_LIVE_CREDITS beats
  // outstanding, so a live message never queues in hfh_split behind more than one deferred one.
  logic [CREDIT_W-1:0] credits;
  logic [CREDIT_W-1:0] credits_now;  // a credit returned this cycle is spent at once
  logic [CREDIT_W-1:0] credit_floor;
  logic                credit_ok;

  assign credits_now = credits + CREDIT_W'(deferred_credit);
  assign credit_floor = (live_due != '0) ? CREDIT_W'(DEFERRED_CREDITS - DEFERRED_LIVE_CREDITS) : '0;
  assign credit_ok = credits_now > credit_floor;

  // DEFERRED AND REPLAY
  // Both are source DEFERRED_SOURCE in hfh_split, which frames one packet per source at a time,
  // so they switch only at packet boundaries. They take turns when both have a packet to start.
  shared_e   shared_owner;  // source whose packet is in progress
  logic      prefer_replay;
  logic      deferred_go;
  logic      replay_go;
  logic      shared_any;
  src_beat_t shared_beat;

  always_comb begin
    deferred_go = deferred_offer && deferred_served && credit_ok && (shared_owner != SHARED_REPLAY);
    replay_go = replay_offer && credit_ok && (shared_owner != SHARED_DEFERRED);
    chosen_replay = replay_go && (!deferred_go || prefer_replay);
    shared_any = deferred_go || replay_go;
    shared_beat = shared_in;
  end

  // SHARED SKID
  // The shared ready stays with the source whose packet is in progress. Between packets it goes
  // to the source that has something to send, to the replay source when both have and its turn
  // has come, and stays where it is when neither has.
  logic    shared_end;
  shared_e owner_next;
  logic    prefer_next;
  logic    deferred_wants;
  logic    replay_wants;

  assign shared_end = take && (pick == PICK_SHARED) && shared_beat.beat.last;

  always_comb begin
    owner_next  = shared_owner;
    prefer_next = prefer_replay;
    if (take && (pick == PICK_SHARED)) begin
      if (shared_beat.beat.last) begin
        owner_next  = SHARED_NONE;
        prefer_next = !chosen_replay;
      end else begin
        owner_next = chosen_replay ? SHARED_REPLAY : SHARED_DEFERRED;
      end
    end
    deferred_wants = deferred_served_next;
    replay_wants   = replay_valid && !(shared_end && chosen_replay);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shared_held        <= 1'b0;
      shared_held_replay <= 1'b0;
      ready_replay       <= 1'b0;
    end else begin
      shared_held <= (deferred_offer || replay_offer) && !(take && (pick == PICK_SHARED));
      if (!shared_held) begin
        shared_held_replay <= ready_replay;
      end
      if (owner_next == SHARED_DEFERRED) begin
        ready_replay <= 1'b0;
      end else if (owner_next == SHARED_REPLAY) begin
        ready_replay <= 1'b1;
      end else if (replay_wants && deferred_wants) begin
        ready_replay <= prefer_next;
      end else if (replay_wants || deferred_wants) begin
        ready_replay <= replay_wants;
      end
    end
  end

  always_ff @(posedge clk) begin
    shared_skid <= shared_in;
  end

  // PICK
  // Live ports first, then tokens, then the shared source
  logic [2:0] chosen_source;

  assign load = !mrg_beat_valid || mrg_beat_ready;

  always_comb begin
    if (live_any) begin
      pick = PICK_LIVE;
    end else if (token_valid && token_served) begin
      pick = PICK_TOKEN;
    end else begin
      pick = PICK_SHARED;
    end
    take = load && (live_any || (token_valid && token_served) || shared_any);

    unique case (pick)
      PICK_LIVE: begin
        chosen        = live_beat[live_pick];
        chosen_source = 3'(live_pick);
      end
      PICK_TOKEN: begin
        chosen        = token_beat;
        chosen_source = 3'(TOKEN_SOURCE);
      end
      default: begin
        chosen        = shared_beat;
        chosen_source = 3'(DEFERRED_SOURCE);
      end
    endcase

    live_taken = '0;
    live_taken[live_pick] = take && (pick == PICK_LIVE);
  end

  assign token_pop      = take && (pick == PICK_TOKEN);
  assign deferred_taken = take && (pick == PICK_SHARED) && !chosen_replay;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_next     <= '0;
      shared_owner  <= SHARED_NONE;
      prefer_replay <= 1'b0;
      credits       <= CREDIT_W'(DEFERRED_CREDITS);
    end else begin
      if (take && (pick == PICK_LIVE)) begin
        live_next <= live_pick + 1'b1;
      end
      shared_owner  <= owner_next;
      prefer_replay <= prefer_next;
      credits <= credits_now - CREDIT_W'(take && (pick == PICK_SHARED));
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrg_beat_valid <= 1'b0;
    end else if (load) begin
      mrg_beat_valid <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      mrg_beat        <= mrg_beat_t'(chosen.beat);
      mrg_beat.source <= chosen_source;
    end
  end

  // SERVE ADVANCE
  // The item's ticket equals its channel's count, so the new count is the ticket plus one and
  // no read of the counts follows the pick.
  logic    advance;
  ticket_t advance_to;

  assign advance    = take && chosen.ticketed && chosen.item_last;
  assign advance_to = chosen.ticket + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      serve <= '0;
    end else begin
      for (int index = 0; index < int'(CHANNELS); index++) begin
        if (advance && chosen.channel == chan_t'(index)) begin
          serve[index] <= advance_to;
        end
      end
    end
  end

  logic    [PORTS-1:0] ticket_load;
  logic    [PORTS-1:0] live_turn_next;
  chan_t               load_channel;
  ticket_t             load_serve;

  always_comb begin
    load_channel = '0;
    for (int port = 0; port < int'(PORTS); port++) begin
      ticket_load[port] = decision_valid[port] && decision.action != DECIDE_RETRY;
      load_channel |= live[port].channel & {$bits(chan_t){ticket_load[port]}};
    end
    load_serve = (advance && chosen.channel == load_channel) ? advance_to :
        serve_of(serve, load_channel);
    for (int port = 0; port < int'(PORTS); port++) begin
      if (ticket_load[port]) begin
        live_turn_next[port] = (load_serve == decision.ticket);
      end else if (advance && chosen.channel == live[port].channel) begin
        live_turn_next[port] = (advance_to == live[port].ticket);
      end else begin
        live_turn_next[port] = live_turn[port];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_turn <= '0;
    end else begin
      live_turn <= live_turn_next;
    end
  end

  // LIVE SKIDS
  // A beat goes into the skid when it is offered and not picked, with the turn its packet has
  // after this cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_held      <= '0;
      live_skid_turn <= '0;
    end else begin
      for (int port = 0; port < int'(PORTS); port++) begin
        live_held[port] <= live_offer[port] && !live_taken[port];
        if (!live_held[port]) begin
          live_skid_turn[port] <= live_turn_next[port];
        end else if (advance && chosen.channel == live_skid[port].channel) begin
          live_skid_turn[port] <= (advance_to == live_skid[port].ticket);
        end
      end
    end
  end

  // Loaded every cycle from the beat offered, which is the skid itself while it holds one, so
  // the one mux serves both
  always_ff @(posedge clk) begin
    live_skid <= live_beat;
  end

  // ITEM COMPLETIONS
  // Tokens and deferred items, whose counts the engine keeps per channel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_done_valid <= 1'b0;
    end else begin
      item_done_valid <= take && chosen.item_last &&
          ((pick == PICK_TOKEN) || (pick == PICK_SHARED && !chosen_replay));
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      item_done.channel <= chosen.channel;
    end
  end

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n) !(deferred_ready && replay_ready))
  else $error("hfh_arb_merge: deferred and replay ready together");
  assert property (@(posedge clk) disable iff (!rst_n)
                   shared_held && !shared_held_replay |-> deferred_served)
  else $error("hfh_arb_merge: deferred beat held before its ticket was served");
  assert property (@(posedge clk) disable iff (!rst_n)
                   shared_owner != SHARED_NONE |-> ready_replay == (shared_owner == SHARED_REPLAY))
  else $error("hfh_arb_merge: shared ready away from the packet in progress");
  assert property (@(posedge clk) disable iff (!rst_n)
                   mrg_beat_valid && !mrg_beat_ready |=> mrg_beat_valid && $stable(
      mrg_beat
  ))
  else $error("hfh_arb_merge: output changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> serve_of(
      serve, chosen.channel
  ) == chosen.ticket)
  else
    $error(
        "hfh_arb_merge: item of channel %0d ended with ticket %0d while %0d is served",
        chosen.channel,
        chosen.ticket,
        serve_of(
            serve, chosen.channel
        )
    );
  assert property (@(posedge clk) disable iff (!rst_n)
                   take && chosen.ticketed && chosen.beat.first |->
                   serve_of(
      serve, chosen.channel
  ) == chosen.ticket)
  else $error("hfh_arb_merge: item of channel %0d started out of its turn", chosen.channel);
  assert property (@(posedge clk) disable iff (!rst_n) credits <= CREDIT_W'(DEFERRED_CREDITS))
  else $error("hfh_arb_merge: more deferred credits than issued");
  assert property (@(posedge clk) disable iff (!rst_n) token_push |-> token_free != '0)
  else $error("hfh_arb_merge: token pushed into a full queue");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ticket_load))
  else $error("hfh_arb_merge: two live tickets loaded in one cycle");
  assert property (@(posedge clk) disable iff (!rst_n) (live_valid & ticket_load) == '0)
  else $error("hfh_arb_merge: a ticket loaded for a port that offers a beat");
  assert property (@(posedge clk) disable iff (!rst_n) token_free <= TOKEN_FREE_W'(TOKEN_DEPTH))
  else $error("hfh_arb_merge: token queue count past its depth");
  assert property (@(posedge clk) disable iff (!rst_n)
                   token_push |-> token.desc.token && 32'(token.desc.channel) < CHANNELS)
  else $error("hfh_arb_merge: token pushed without a token descriptor");
  assert property (@(posedge clk) disable iff (!rst_n) replay_valid |-> !replay.ticketed)
  else $error("hfh_arb_merge: replay beat with a ticket");
  assert property (@(posedge clk) disable iff (!rst_n) deferred_valid |-> deferred.ticketed)
  else $error("hfh_arb_merge: deferred beat without a ticket");
  assert property (@(posedge clk) disable iff (!rst_n)
                   deferred_valid && !deferred_ready |=> deferred_valid && $stable(
      deferred
  ))
  else $error("hfh_arb_merge: deferred beat changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n)
                   replay_valid && !replay_ready |=> replay_valid && $stable(
      replay
  ))
  else $error("hfh_arb_merge: replay beat changed while stalled");
  for (genvar port = 0; port < PORTS; port++) begin : g_assert_port
    // The beat is compared with a copy from the previous cycle, because the simulator takes
    // no sampled value of an element of an unpacked port array
    src_beat_t offered;
    always_ff @(posedge clk) begin
      offered <= live[port];
    end
    assert property (@(posedge clk) disable iff (!rst_n)
                     live_valid[port] && !live_ready[port] |=> live_valid[port] &&
                     live[port] == offered)
    else $error("hfh_arb_merge: port %0d live beat changed while stalled", port);
    assert property (@(posedge clk) disable iff (!rst_n) live_valid[port] |-> live[port].ticketed)
    else $error("hfh_arb_merge: port %0d live beat without a ticket", port);
  end
`endif

endmodule
