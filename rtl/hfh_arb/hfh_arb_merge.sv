// Merge of four live ports and the deferred source into 128-bit beats, with each channel's turn.
module hfh_arb_merge #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    parameter type mrg_beat_t = hfh_pkg::mrg_beat_t,
    localparam int unsigned PORTS = CFG.ports,
    localparam int unsigned CHANNELS = CFG.channels
) (
    input logic clk,
    input logic rst_n,

    input  logic                   [PORTS-1:0] live_valid,
    output logic                   [PORTS-1:0] live_ready,
    input  hfh_arb_pkg::src_beat_t             live      [PORTS],
    input  logic                   [PORTS-1:0] live_due,

    // Deferred source: buffer releases and admitted replay, switched at packet boundaries
    input  logic                   release_valid,
    output logic                   release_ready,
    input  hfh_arb_pkg::src_beat_t release_beat,
    input  logic                   replay_valid,
    output logic                   replay_ready,
    input  hfh_arb_pkg::src_beat_t replay_beat,
    input  logic                   deferred_credit,

    // A parked item that only passes its turn on
    input logic           skip_valid,
    input hfh_pkg::chan_t skip_channel,

    output logic      mrg_beat_valid,
    input  logic      mrg_beat_ready,
    output mrg_beat_t mrg_beat,

    output hfh_arb_pkg::ticket_t       serving        [CHANNELS],
    output logic                 [1:0] advance_valid,
    output hfh_pkg::chan_t             advance_channel[       2],

    output logic                 expect_valid,
    output hfh_arb_pkg::expect_t expect_head,
    input  logic                 expect_pop
);

  import hfh_pkg::*;
  import hfh_arb_pkg::*;

  localparam int unsigned CHAN_IDX_W = clog2_min1(CHANNELS);
  localparam int unsigned PORT_IDX_W = clog2_min1(PORTS);
  localparam int unsigned CREDIT_W = 4;

  typedef enum logic [1:0] {
    DEFER_NONE    = 2'd0,
    DEFER_RELEASE = 2'd1,
    DEFER_REPLAY  = 2'd2
  } defer_e;

  logic                       load;
  logic                       expect_room;
  logic      [     PORTS-1:0] live_ok;
  logic                       live_any;
  logic      [PORT_IDX_W-1:0] live_pick;
  logic      [PORT_IDX_W-1:0] live_rr;
  defer_e                     defer_owner;
  defer_e                     defer_pick;
  logic                       defer_prefer_replay;
  logic                       defer_ok;
  src_beat_t                  defer_beat;
  logic      [  CREDIT_W-1:0] credits;
  logic      [  CREDIT_W-1:0] credits_now;  // a credit returned this cycle is spent at once
  logic      [  CREDIT_W-1:0] credit_floor;
  logic                       take_live;
  logic                       take_defer;
  // The reserve flag matters only to the buffer
  /* verilator lint_off UNUSEDSIGNAL */
  src_beat_t                  chosen;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       chosen_replay;
  logic                       expect_push;
  expect_t                    expect_in;

  assign load = !mrg_beat_valid || mrg_beat_ready;

  // LIVE PORTS
  // A packet end that hfh_split will report needs a place in the expect FIFO first.
  always_comb begin
    for (int port = 0; port < int'(PORTS); port++) begin
      live_ok[port] = live_valid[port] &&
          (!(live[port].beat.last && live[port].reported) || expect_room);
    end
    live_any  = 1'b0;
    live_pick = live_rr;
    for (int offset = PORTS - 1; offset >= 0; offset--) begin
      if (live_ok[PORT_IDX_W'(unsigned'(int'(live_rr) + offset))]) begin
        live_any  = 1'b1;
        live_pick = PORT_IDX_W'(unsigned'(int'(live_rr) + offset));
      end
    end
  end

  // DEFERRED SOURCE
  // While a live packet is due the deferred source keeps at most DEFERRED_LIVE_CREDITS beats
  // outstanding. The rest of the credits are spent only while no port has a packet that may go
  // live, which is known from its header on, several cycles before its first beat can arrive.
  assign credits_now = credits + CREDIT_W'(deferred_credit);
  assign credit_floor = (live_due != '0) ? CREDIT_W'(DEFERRED_CREDITS - DEFERRED_LIVE_CREDITS) : '0;

  always_comb begin
    defer_pick = defer_owner;
    if (defer_owner == DEFER_NONE) begin
      if (replay_valid && (defer_prefer_replay || !release_valid)) begin
        defer_pick = DEFER_REPLAY;
      end else if (release_valid) begin
        defer_pick = DEFER_RELEASE;
      end
    end
    defer_beat = (defer_pick == DEFER_REPLAY) ? replay_beat : release_beat;
    defer_ok = (credits_now > credit_floor) &&
        ((defer_pick == DEFER_REPLAY && replay_valid) ||
         (defer_pick == DEFER_RELEASE && release_valid)) &&
        (!(defer_beat.beat.last && defer_beat.reported) || expect_room);
  end

  // Live beats take priority, deferred ones need a credit
  assign take_live  = load && live_any;
  assign take_defer = load && !live_any && defer_ok;

  always_comb begin
    live_ready = '0;
    live_ready[live_pick] = take_live;
  end
  assign release_ready = take_defer && (defer_pick == DEFER_RELEASE);
  assign replay_ready  = take_defer && (defer_pick == DEFER_REPLAY);

  assign chosen        = take_live ? live[live_pick] : defer_beat;
  assign chosen_replay = take_defer && (defer_pick == DEFER_REPLAY);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_rr             <= '0;
      defer_owner         <= DEFER_NONE;
      defer_prefer_replay <= 1'b0;
      credits             <= CREDIT_W'(DEFERRED_CREDITS);
    end else begin
      if (take_live) begin
        live_rr <= live_pick + 1'b1;
      end
      if (take_defer) begin
        defer_owner <= defer_beat.beat.last ? DEFER_NONE : defer_pick;
        if (defer_beat.beat.last) begin
          defer_prefer_replay <= (defer_pick == DEFER_RELEASE);
        end
      end
      credits <= credits - CREDIT_W'(take_defer) + CREDIT_W'(deferred_credit);
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrg_beat_valid <= 1'b0;
    end else if (load) begin
      mrg_beat_valid <= take_live || take_defer;
    end
  end

  always_ff @(posedge clk) begin
    if (take_live || take_defer) begin
      mrg_beat        <= mrg_beat_t'(chosen.beat);
      mrg_beat.source <= take_live ? 3'(live_pick) : 3'(DEFERRED_SOURCE);
    end
  end

  // TURNS
  // A channel's turn passes on at the last beat of its item. A packet that hfh_split will report
  // keeps the turn until the engine has handled the report.
  assign expect_push = (take_live || take_defer) && chosen.beat.last && chosen.reported;
  assign expect_in   = '{channel: chosen.channel, ticket: chosen.ticket, replay: chosen_replay};

  always_comb begin
    advance_valid = '0;
    advance_channel[0] = chosen.channel;
    advance_channel[1] = skip_channel;
    advance_valid[0]   = (take_live || take_defer) && chosen.beat.last && chosen.advance &&
        !chosen.reported;
    advance_valid[1] = skip_valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int channel = 0; channel < int'(CHANNELS); channel++) begin
        serving[channel] <= '0;
      end
    end else begin
      for (int index = 0; index < 2; index++) begin
        if (advance_valid[index]) begin
          serving[advance_channel[index][CHAN_IDX_W-1:0]] <=
              serving[advance_channel[index][CHAN_IDX_W-1:0]] + 1'b1;
        end
      end
    end
  end

  hfh_fifo #(
      .item_t(expect_t),
      .DEPTH (EXPECT_DEPTH)
  ) u_expect (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (expect_push),
      .in_ready (expect_room),
      .in_item  (expect_in),
      .out_valid(expect_valid),
      .out_ready(expect_pop),
      .out_item (expect_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n)
                   mrg_beat_valid && !mrg_beat_ready |=> mrg_beat_valid && $stable(
      mrg_beat
  ))
  else $error("hfh_arb_merge: output changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(advance_valid == 2'b11 && advance_channel[0] == advance_channel[1]))
  else $error("hfh_arb_merge: one channel's turn advanced twice in a cycle");
  assert property (@(posedge clk) disable iff (!rst_n) credits <= CREDIT_W'(DEFERRED_CREDITS))
  else $error("hfh_arb_merge: more deferred credits than issued");
  assert property (@(posedge clk) disable iff (!rst_n) expect_push |-> expect_room)
  else $error("hfh_arb_merge: expect FIFO overflow");
`endif

endmodule
