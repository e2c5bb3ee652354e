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
    input  logic                   [PORTS-1:0] live_ticket_load,  // one decision a cycle
    input  hfh_arb_pkg::ticket_t               live_ticket[PORTS],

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
  // cycle, and the ready does not wait on a read of the counts.
  logic [     PORTS-1:0] live_go;
  logic [     PORTS-1:0] live_turn;
  logic                  live_any;
  logic [PORT_IDX_W-1:0] live_pick;
  logic [PORT_IDX_W-1:0] live_next;  // round-robin start

  always_comb begin
    for (int port = 0; port < int'(PORTS); port++) begin
      live_go[port] = live_valid[port] && (!live[port].beat.first || live_turn[port]);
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

  // QUEUED TICKET CHECKS
  // The token head and the deferred item share one registered read of the serve counts, taken
  // in turns while both wait. A match holds until the item leaves, because only the item itself
  // can advance its channel's count, so each item loses one cycle and not one per beat.
  logic token_served;
  logic deferred_served;
  logic token_check;
  logic deferred_check;
  logic check_turn;
  logic check_match;

  always_comb begin
    token_check = token_valid && !token_served && (check_turn || deferred_served ||
        !deferred_valid);
    deferred_check = deferred_valid && !deferred_served && !token_check;
    check_match = token_check ? (serve_of(serve, token_head.channel) == token_head.ticket) :
        (serve_of(serve, deferred.channel) == deferred.ticket);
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
      if (deferred_valid && deferred_ready && deferred.item_last) begin
        deferred_served <= 1'b0;
      end else if (deferred_check && check_match) begin
        deferred_served <= 1'b1;
      end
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
    deferred_go = deferred_valid && deferred_served && credit_ok && (shared_owner != SHARED_REPLAY);
    replay_go = replay_valid && credit_ok && (shared_owner != SHARED_DEFERRED);
    chosen_replay = replay_go && (!deferred_go || prefer_replay);
    shared_any = deferred_go || replay_go;
    shared_beat = chosen_replay ? replay : deferred;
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
        chosen        = live[live_pick];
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

    live_ready = '0;
    live_ready[live_pick] = load && live_any;
  end

  assign token_pop      = take && (pick == PICK_TOKEN);
  assign deferred_ready = take && (pick == PICK_SHARED) && !chosen_replay;
  assign replay_ready   = take && (pick == PICK_SHARED) && chosen_replay;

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
      if (take && (pick == PICK_SHARED)) begin
        if (shared_beat.beat.last) begin
          shared_owner  <= SHARED_NONE;
          prefer_replay <= !chosen_replay;
        end else begin
          shared_owner <= chosen_replay ? SHARED_REPLAY : SHARED_DEFERRED;
        end
      end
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

  chan_t   load_channel;
  ticket_t load_ticket;
  ticket_t load_serve;

  always_comb begin
    load_channel = '0;
    load_ticket  = '0;
    for (int port = 0; port < int'(PORTS); port++) begin
      load_channel |= live[port].channel & {$bits(chan_t){live_ticket_load[port]}};
      load_ticket  |= live_ticket[port] & {TICKET_W{live_ticket_load[port]}};
    end
    load_serve = (advance && chosen.channel == load_channel) ? advance_to :
        serve_of(serve, load_channel);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_turn <= '0;
    end else begin
      for (int port = 0; port < int'(PORTS); port++) begin
        if (live_ticket_load[port]) begin
          live_turn[port] <= (load_serve == load_ticket);
        end else if (advance && chosen.channel == live[port].channel) begin
          live_turn[port] <= (advance_to == live[port].ticket);
        end
      end
    end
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
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(live_ticket_load))
  else $error("hfh_arb_merge: two live tickets loaded in one cycle");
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
