// Gap control: wait timers, gap records, replay admission and the event stream.
module hfh_gap #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    parameter type hole_evt_t = hfh_pkg::hole_evt_t,
    parameter type declare_cmd_t = hfh_pkg::declare_cmd_t,
    parameter type outcome_t = hfh_pkg::outcome_t,
    parameter type replay_desc_t = hfh_pkg::replay_desc_t,
    parameter type event_t = hfh_pkg::event_t,
    parameter type chan_cfg_wr_t = hfh_pkg::chan_cfg_wr_t
) (
    input logic clk,
    input logic rst_n,

    input logic         chan_cfg_wr_valid,
    input chan_cfg_wr_t chan_cfg_wr,
    input hfh_pkg::template_t templates[CFG.templates],
    input logic [hfh_pkg::MAX_CHANNELS-1:0] chan_epoch,  // E[c] from the book
    input hfh_pkg::time_t ptp_time,
    input logic init_done,

    // hfh_arb
    input  logic         hole_evt_valid,
    output logic         hole_evt_ready,
    input  hole_evt_t    hole_evt,
    output logic         declare_cmd_valid,
    input  logic         declare_cmd_ready,
    output declare_cmd_t declare_cmd,

    // hfh_out
    input  logic     outcome_valid,
    output logic     outcome_ready,
    input  outcome_t outcome,

    // Replay port
    input  logic                                    replay_tvalid,
    output logic                                    replay_tready,
    input  logic           [hfh_pkg::RX_DATA_W-1:0] replay_tdata,
    input  logic           [hfh_pkg::RX_KEEP_W-1:0] replay_tkeep,
    input  logic                                    replay_tlast,
    input  hfh_pkg::chan_t                          replay_tdest,

    // Admitted replay to hfh_arb
    output logic               replay_beat_valid,
    input  logic               replay_beat_ready,
    output hfh_pkg::pay_beat_t replay_beat,
    output replay_desc_t       replay_desc,        // with the first beat
    input  logic               replay_done_valid,  // hfh_arb passed an admitted packet on whole
    input  hfh_pkg::chan_t     replay_done_channel,

    // Event stream
    output logic                        evt_tvalid,
    input  logic                        evt_tready,
    output logic [hfh_pkg::EVENT_W-1:0] evt_tdata,

    // Channel state for host reads
    output logic [hfh_pkg::MAX_CHANNELS-1:0] chan_record_open,
    output logic [hfh_pkg::MAX_CHANNELS-1:0] chan_token_wait,

    output hfh_pkg::stat_inc_t stat_inc
);

  import hfh_pkg::*;
  import hfh_gap_pkg::*;

  localparam int unsigned CHAN_IDX_W = clog2_min1(CFG.channels);

  logic                                    alive;
  logic                                    initialized;  // init_done a cycle late
  logic                                    hole_take;
  logic                                    hole_arms;
  logic                                    hole_stops;
  logic                                    intake_valid;
  hole_evt_t                               intake;
  logic                                    intake_nonempty;
  logic                                    intake_token;
  logic                                    intake_plain;  // leaves in its first cycle
  logic                                    hole_nonempty;
  logic                                    hole_waits;
  logic        [hfh_pkg::MAX_CHANNELS-1:0] intake_channel;  // a token event in the intake
  logic                                    engine_hole_ready;
  logic                                    token_room;
  logic                                    token_spare;
  logic                                    token_ok;
  logic                                    declare_room;
  logic                                    engine_outcome_ready;
  logic                                    req_valid;
  logic                                    req_ready;
  replay_req_t                             req;
  logic                                    rsp_valid;
  replay_rsp_t                             rsp;
  logic        [hfh_pkg::MAX_CHANNELS-1:0] token_pending;
  logic        [hfh_pkg::MAX_CHANNELS-1:0] replay_busy;
  event_t                                  event_beat;
  logic                                    timer_read;
  logic        [CFG.channels-1:0]          short_window;
  logic        [CFG.channels-1:0]          window_two;
  logic        [CFG.channels-1:0]          timeout_on;
  logic                                    engine_read;
  logic        [CHAN_IDX_W-1:0]            engine_channel;
  logic                                    engine_grant;
  logic                                    replay_read;
  logic        [CHAN_IDX_W-1:0]            replay_channel;
  logic                                    replay_grant;
  gap_cfg_t                                cfg_data;
  logic        [OPENED_W-1:0]              cycle;

  // No port takes a transfer in reset or in the first cycle after it, and init_done is
  // registered so that replay_tready depends on registers only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive       <= 1'b0;
      initialized <= 1'b0;
    end else begin
      alive       <= 1'b1;
      initialized <= init_done;
    end
  end

  assign outcome_ready = alive && engine_outcome_ready;

  // HOLE EVENT INTAKE
  // Hole events are registered before the engine sees them, so the ready depends on registers
  // only. Any event waits while the token table has no slot beyond the one the registered event
  // may take, so each token held in the unit owns a slot, as the marker queue of hfh_out assumes.
  // The next event is taken as the registered one leaves only if it was known to leave at once.
  assign token_ok = (intake_valid && intake_token) ? token_spare : token_room;
  assign hole_evt_ready = alive && token_ok && (!intake_valid || intake_plain);
  assign hole_take = hole_evt_valid && hole_evt_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_valid <= 1'b0;
    end else if (hole_evt_ready) begin
      intake_valid <= hole_evt_valid;
    end else if (engine_hole_ready) begin
      intake_valid <= 1'b0;
    end
  end

  // An event with an immediate event of its own, or a rewind, waits in the intake for the engine
  assign hole_nonempty = (hole_evt.lo != hole_evt.hi);
  assign hole_waits = (hole_evt.kind == HOLE_REPLAY) || (!hole_evt.token_sent &&
      (hole_evt.kind == HOLE_SESSION || (hole_evt.kind == HOLE_ABORT && hole_evt.declared_now &&
      hole_nonempty)));

  always_ff @(posedge clk) begin
    if (hole_take) begin
      intake          <= hole_evt;
      intake_nonempty <= hole_nonempty;
      intake_token    <= hole_evt.token_sent && (hole_evt.kind == HOLE_DECLARED ||
          hole_evt.kind == HOLE_ABORT || hole_evt.kind == HOLE_SESSION);
      intake_plain    <= !hole_waits;
    end
  end

  // A token waiting in the intake holds its channel's replay as a token in the table does
  always_comb begin
    intake_channel = '0;
    intake_channel[intake.channel] = intake_valid && intake_token;
  end

  // The timers act on the event as it is taken. A late abort that is not declared at once
  // reopens its range as a hole in a fresh window.
  assign hole_arms = hole_take && ((hole_evt.kind == HOLE_OPEN) ||
      (hole_evt.kind == HOLE_ABORT && !hole_evt.declared_now && hole_nonempty));
  assign hole_stops = hole_take && ((hole_evt.kind == HOLE_FILLED) ||
      (hole_evt.kind == HOLE_DECLARED) || (hole_evt.kind == HOLE_SESSION && hole_evt.token_sent));

  // CONFIGURATION
  assign timer_read = hole_arms;

  hfh_gap_cfg #(
      .CFG          (CFG),
      .chan_cfg_wr_t(chan_cfg_wr_t)
  ) u_cfg (
      .clk              (clk),
      .rst_n            (rst_n),
      .chan_cfg_wr_valid(chan_cfg_wr_valid),
      .chan_cfg_wr      (chan_cfg_wr),
      .timer_read       (timer_read),
      .timer_channel    (hole_evt.channel[CHAN_IDX_W-1:0]),
      .engine_read      (engine_read),
      .engine_channel   (engine_channel),
      .engine_grant     (engine_grant),
      .replay_read      (replay_read),
      .replay_channel   (replay_channel),
      .replay_grant     (replay_grant),
      .read_data        (cfg_data),
      .short_window     (short_window),
      .window_two       (window_two),
      .timeout_on       (timeout_on)
  );

  // WAIT TIMERS
  hfh_gap_timer #(
      .CFG          (CFG),
      .declare_cmd_t(declare_cmd_t)
  ) u_timer (
      .clk              (clk),
      .rst_n            (rst_n),
      .hole_arms        (hole_arms),
      .hole_stops       (hole_stops),
      .hole_channel_id  (hole_evt.channel[CHAN_IDX_W-1:0]),
      .hole_short       (short_window[hole_evt.channel[CHAN_IDX_W-1:0]]),
      .hole_two         (window_two[hole_evt.channel[CHAN_IDX_W-1:0]]),
      .hole_id          (hole_evt.hole_id),
      .window_late      (cfg_data.wait_window),
      .declare_room     (declare_room),
      .declare_cmd_valid(declare_cmd_valid),
      .declare_cmd_ready(declare_cmd_ready),
      .declare_cmd      (declare_cmd),
      .cycle            (cycle)
  );

  // RECORDS, OUTCOMES AND EVENTS
  hfh_gap_engine #(
      .CFG      (CFG),
      .outcome_t(outcome_t),
      .event_t  (event_t)
  ) u_engine (
      .clk          (clk),
      .rst_n        (rst_n),
      .chan_epoch   (chan_epoch),
      .now_time     (ptp_time),
      .now_cycle    (cycle),
      .timeout_on   (timeout_on),
      .cfg_read     (engine_read),
      .cfg_channel  (engine_channel),
      .cfg_grant    (engine_grant),
      .cfg_data     (cfg_data),
      .hole_valid   (intake_valid),
      .hole_ready   (engine_hole_ready),
      .hole         (intake),
      .hole_nonempty(intake_nonempty),
      .token_room   (token_room),
      .token_spare  (token_spare),
      .declare_room (declare_room),
      .outcome_valid(outcome_valid && alive),
      .outcome_ready(engine_outcome_ready),
      .outcome      (outcome),
      .req_valid    (req_valid),
      .req_ready    (req_ready),
      .req          (req),
      .rsp_valid    (rsp_valid),
      .rsp          (rsp),
      .token_pending(token_pending),
      .replay_busy  (replay_busy),
      .record_open  (chan_record_open),
      .replay_done_valid  (replay_done_valid && alive),
      .replay_done_channel(replay_done_channel),
      .event_valid  (evt_tvalid),
      .event_ready  (evt_tready),
      .event_beat   (event_beat)
  );

  assign evt_tdata = EVENT_W'(event_beat);
  assign chan_token_wait = token_pending | intake_channel;

  // REPLAY PORT
  hfh_gap_replay #(
      .CFG          (CFG),
      .replay_desc_t(replay_desc_t)
  ) u_replay (
      .clk              (clk),
      .rst_n            (rst_n),
      .replay_read      (replay_read),
      .replay_channel   (replay_channel),
      .replay_grant     (replay_grant),
      .cfg_data         (cfg_data),
      .templates        (templates),
      .accept           (alive && initialized),
      .now_time         (ptp_time),
      .channel_held     (token_pending | intake_channel | replay_busy),
      .replay_tvalid    (replay_tvalid),
      .replay_tready    (replay_tready),
      .replay_tdata     (replay_tdata),
      .replay_tkeep     (replay_tkeep),
      .replay_tlast     (replay_tlast),
      .replay_tdest     (replay_tdest),
      .req_valid        (req_valid),
      .req_ready        (req_ready),
      .req              (req),
      .rsp_valid        (rsp_valid),
      .rsp              (rsp),
      .replay_beat_valid(replay_beat_valid),
      .replay_beat_ready(replay_beat_ready),
      .replay_beat      (replay_beat),
      .replay_desc      (replay_desc),
      .stat_inc         (stat_inc)
  );

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n)
      intake_valid && intake_token |-> engine_hole_ready)
  else $error("hfh_gap: token event in the intake without a table slot");
  assert property (@(posedge clk) disable iff (!rst_n)
      intake_valid && intake_plain |-> engine_hole_ready)
  else $error("hfh_gap: plain hole event held in the intake");
  assert property (@(posedge clk) disable iff (!rst_n)
      hole_evt_valid && !hole_evt_ready |=> hole_evt_valid && $stable(
      hole_evt
  ))
  else $error("hfh_gap: hole event changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n)
      outcome_valid && !outcome_ready |=> outcome_valid && $stable(
      outcome
  ))
  else $error("hfh_gap: outcome changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_tvalid && !evt_tready |=> evt_tvalid && $stable(
      evt_tdata
  ))
  else $error("hfh_gap: event changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_tvalid && !replay_tready |=> replay_tvalid)
  else $error("hfh_gap: replay beat withdrawn");
`endif

endmodule
