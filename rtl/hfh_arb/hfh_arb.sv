// Arbitration of the A and B lines: header decisions, ahead buffer and the merged stream.
module hfh_arb #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    parameter type pay_beat_t = hfh_pkg::pay_beat_t,
    parameter type pkt_info_t = hfh_pkg::pkt_info_t,
    parameter type replay_desc_t = hfh_pkg::replay_desc_t,
    parameter type mrg_beat_t = hfh_pkg::mrg_beat_t,
    parameter type hole_evt_t = hfh_pkg::hole_evt_t,
    parameter type declare_cmd_t = hfh_pkg::declare_cmd_t,
    parameter type abort_rpt_t = hfh_pkg::abort_rpt_t,
    localparam int unsigned PORTS = CFG.ports
) (
    input logic clk,
    input logic rst_n,

    // UDP payloads from hfh_hdr, one per port
    input  logic      [PORTS-1:0] pay_beat_valid,
    output logic      [PORTS-1:0] pay_beat_ready,
    input  pay_beat_t             pay_beat      [PORTS],
    input  pkt_info_t             pkt_info      [PORTS],  // with the first beat

    // Channel configuration writes from hfh_csr
    input logic                  chan_cfg_wr_valid,
    input hfh_pkg::chan_cfg_wr_t chan_cfg_wr,

    input hfh_pkg::template_t templates[hfh_pkg::MAX_TEMPLATES],

    // Admitted replay from hfh_gap
    input  logic         replay_beat_valid,
    output logic         replay_beat_ready,
    input  pay_beat_t    replay_beat,
    input  replay_desc_t replay_desc,        // with the first beat

    // Holes to hfh_gap and declarations back
    output logic         hole_evt_valid,
    input  logic         hole_evt_ready,
    output hole_evt_t    hole_evt,
    input  logic         declare_cmd_valid,
    output logic         declare_cmd_ready,
    input  declare_cmd_t declare_cmd,

    // Merged stream to hfh_split, its abort reports and deferred credits
    output logic       mrg_beat_valid,
    input  logic       mrg_beat_ready,
    output mrg_beat_t  mrg_beat,
    input  logic       abort_rpt_valid,
    output logic       abort_rpt_ready,
    input  abort_rpt_t abort_rpt,
    input  logic       deferred_credit,

    // Host reads of a channel's state from hfh_csr
    input  logic                    chan_read_valid,
    output logic                    chan_read_ready,
    input  hfh_pkg::chan_t          chan_read_channel,
    output logic                    chan_read_done,
    output hfh_pkg::chan_read_rsp_t chan_read_rsp,

    output hfh_pkg::stat_inc_t stat_inc[hfh_arb_pkg::ENGINE_STATS]
);

  import hfh_pkg::*;
  import hfh_arb_pkg::*;

  localparam int unsigned CHANNELS = CFG.channels;
  localparam int unsigned DEFER_FREE_W = $clog2(DEFER_DEPTH + 1);
  localparam int unsigned TOKEN_FREE_W = $clog2(TOKEN_DEPTH + 1);

  // INPUTS AFTER RESET
  // Nothing is taken in reset or in the first cycle after it
  logic             alive;
  logic [PORTS-1:0] port_ready;
  logic             replay_ready;
  logic             declare_ready;
  logic             abort_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive <= 1'b0;
    end else begin
      alive <= 1'b1;
    end
  end

  assign pay_beat_ready    = port_ready & {PORTS{alive}};
  assign replay_beat_ready = replay_ready && alive;
  assign declare_cmd_ready = declare_ready && alive;
  assign abort_rpt_ready   = abort_ready && alive;

  // CHANNEL CONFIGURATION
  // A write is registered once and lands in the engine's register file and in every port's
  // template map in the same cycle.
  logic      cfg_write;
  chan_t     cfg_write_channel;
  cfg_word_t cfg_write_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_write <= 1'b0;
    end else begin
      cfg_write <= chan_cfg_wr_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (chan_cfg_wr_valid) begin
      cfg_write_channel <= chan_cfg_wr.channel;
      cfg_write_word <= '{
          enable: chan_cfg_wr.cfg.enable,
          arb_mode: chan_cfg_wr.cfg.arb_mode,
          template_id: chan_cfg_wr.cfg.template_id,
          venue: chan_cfg_wr.cfg.venue,
          key_kind: chan_cfg_wr.cfg.key_kind,
          every_change: chan_cfg_wr.cfg.every_change,
          wait_window: chan_cfg_wr.cfg.wait_window,
          ahead_cap: chan_cfg_wr.cfg.ahead_cap
      };
    end
  end

  // PORT SIGNALS
  logic        [       PORTS-1:0] head_valid;
  logic        [       PORTS-1:0] head_ready;
  head_t                          head              [PORTS];
  logic        [       PORTS-1:0] decision_valid;
  decision_t                      decision;
  logic        [       PORTS-1:0] end_valid;
  logic        [       PORTS-1:0] end_ready;
  end_req_t                       end_req           [PORTS];
  logic        [       PORTS-1:0] live_valid;
  logic        [       PORTS-1:0] live_ready;
  src_beat_t                      live              [PORTS];
  logic        [       PORTS-1:0] live_due;
  logic        [       PORTS-1:0] store_valid;
  logic        [       PORTS-1:0] store_ready;
  store_beat_t                    store             [PORTS];

  // REPLAY SOURCE
  logic                           replay_live_valid;
  logic                           replay_live_ready;
  src_beat_t                      replay_live;

  // ENGINE AND BUFFER
  logic        [       PORTS-1:0] store_end_valid;
  logic        [       PORTS-1:0] store_end_ready;
  end_req_t                       store_end;
  logic                           free_valid;
  page_t                          free_page;
  pages_t                         free_count;
  logic                           page_take;
  logic                           keep_write;
  logic                           keep_taken;
  page_t                          keep_page;
  keep_t                          keep;
  logic                           link_valid;
  link_t                          link;
  logic                           splice_valid;
  splice_t                        splice;
  logic        [             1:0] defer_push;
  defer_item_t                    defer_item        [    2];
  logic        [             1:0] defer_taken;
  logic        [DEFER_FREE_W-1:0] defer_free;

  // MERGE
  logic                           deferred_valid;
  logic                           deferred_ready;
  src_beat_t                      deferred;
  logic                           token_push;
  token_item_t                    token;
  logic        [TOKEN_FREE_W-1:0] token_free;
  logic                           item_done_valid;
  item_done_t                     item_done;

  // LIVE PORTS
  // A store starts on the free list head of its decision cycle
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    hfh_arb_port #(
        .CHANNELS(CHANNELS),
        .PORT    (port),
        .beat_t  (pay_beat_t),
        .info_t  (pkt_info_t)
    ) u_port (
        .clk           (clk),
        .rst_n         (rst_n),
        .beat_valid    (pay_beat_valid[port] && alive),
        .beat_ready    (port_ready[port]),
        .beat          (pay_beat[port]),
        .info          (pkt_info[port]),
        .map_write     (cfg_write),
        .map_channel   (cfg_write_channel),
        .map_template  (cfg_write_word.template_id),
        .templates     (templates),
        .head_valid    (head_valid[port]),
        .head_ready    (head_ready[port]),
        .head          (head[port]),
        .decision_valid(decision_valid[port]),
        .decision      (decision),
        .decision_page (free_page),
        .end_valid     (end_valid[port]),
        .end_ready     (end_ready[port]),
        .end_req       (end_req[port]),
        .live_valid    (live_valid[port]),
        .live_ready    (live_ready[port]),
        .live          (live[port]),
        .live_due      (live_due[port]),
        .store_valid   (store_valid[port]),
        .store_ready   (store_ready[port]),
        .store         (store[port])
    );
  end

  // REPLAY SOURCE
  hfh_arb_replay #(
      .beat_t  (pay_beat_t),
      .info_t  (pkt_info_t),
      .replay_t(replay_desc_t)
  ) u_replay (
      .clk        (clk),
      .rst_n      (rst_n),
      .beat_valid (replay_beat_valid && alive),
      .beat_ready (replay_ready),
      .beat       (replay_beat),
      .replay_desc(replay_desc),
      .templates  (templates),
      .live_valid (replay_live_valid),
      .live_ready (replay_live_ready),
      .live       (replay_live)
  );

  // DECISION ENGINE
  hfh_arb_engine #(
      .CFG          (CFG),
      .hole_evt_t   (hole_evt_t),
      .declare_cmd_t(declare_cmd_t),
      .abort_rpt_t  (abort_rpt_t)
  ) u_engine (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_write        (cfg_write),
      .cfg_write_channel(cfg_write_channel),
      .cfg_write_word   (cfg_write_word),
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
      .abort_rpt_valid  (abort_rpt_valid && alive),
      .abort_rpt_ready  (abort_ready),
      .abort_rpt        (abort_rpt),
      .declare_cmd_valid(declare_cmd_valid && alive),
      .declare_cmd_ready(declare_ready),
      .declare_cmd      (declare_cmd),
      .hole_evt_valid   (hole_evt_valid),
      .hole_evt_ready   (hole_evt_ready),
      .hole_evt         (hole_evt),
      .chan_read_valid  (chan_read_valid && alive),
      .chan_read_ready  (chan_read_ready),
      .chan_read_channel(chan_read_channel),
      .chan_read_done   (chan_read_done),
      .chan_read_rsp    (chan_read_rsp),
      .free_valid       (free_valid),
      .free_count       (free_count),
      .page_take        (page_take),
      .keep_write       (keep_write),
      .keep_taken       (keep_taken),
      .keep_page        (keep_page),
      .keep             (keep),
      .link_valid       (link_valid),
      .link             (link),
      .splice_valid     (splice_valid),
      .splice           (splice),
      .defer_push       (defer_push),
      .defer_item       (defer_item),
      .defer_taken      (defer_taken),
      .defer_free       (defer_free),
      .token_push       (token_push),
      .token            (token),
      .token_free       (token_free),
      .item_done_valid  (item_done_valid),
      .item_done        (item_done),
      .stat_inc         (stat_inc)
  );

  // AHEAD BUFFER
  hfh_arb_buffer #(
      .CFG(CFG)
  ) u_buffer (
      .clk            (clk),
      .rst_n          (rst_n),
      .store_valid    (store_valid),
      .store_ready    (store_ready),
      .store          (store),
      .store_end_valid(store_end_valid),
      .store_end_ready(store_end_ready),
      .store_end      (store_end),
      .free_valid     (free_valid),
      .free_page      (free_page),
      .free_count     (free_count),
      .page_take      (page_take),
      .keep_write     (keep_write),
      .keep_taken     (keep_taken),
      .keep_page      (keep_page),
      .keep           (keep),
      .link_valid     (link_valid),
      .link           (link),
      .splice_valid   (splice_valid),
      .splice         (splice),
      .defer_push     (defer_push),
      .defer_item     (defer_item),
      .defer_taken    (defer_taken),
      .defer_free     (defer_free),
      .deferred_valid (deferred_valid),
      .deferred_ready (deferred_ready),
      .deferred       (deferred)
  );

  // MERGE
  hfh_arb_merge #(
      .CFG       (CFG),
      .mrg_beat_t(mrg_beat_t)
  ) u_merge (
      .clk            (clk),
      .rst_n          (rst_n),
      .live_valid     (live_valid),
      .live_ready     (live_ready),
      .live           (live),
      .live_due       (live_due),
      .decision_valid (decision_valid),
      .decision       (decision),
      .token_push     (token_push),
      .token          (token),
      .token_free     (token_free),
      .deferred_valid (deferred_valid),
      .deferred_ready (deferred_ready),
      .deferred       (deferred),
      .replay_valid   (replay_live_valid),
      .replay_ready   (replay_live_ready),
      .replay         (replay_live),
      .deferred_credit(deferred_credit),
      .mrg_beat_valid (mrg_beat_valid),
      .mrg_beat_ready (mrg_beat_ready),
      .mrg_beat       (mrg_beat),
      .item_done_valid(item_done_valid),
      .item_done      (item_done)
  );

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n)
                   mrg_beat_valid |-> mrg_beat.source <= 3'(TOKEN_SOURCE))
  else $error("hfh_arb: merged beat from no source");
  assert property (@(posedge clk) disable iff (!rst_n)
                   mrg_beat_valid && mrg_beat.first && mrg_beat.desc.token |-> mrg_beat.last)
  else $error("hfh_arb: token longer than one beat");
  for (genvar port = 0; port < PORTS; port++) begin : g_assert_port
    assert property (@(posedge clk) disable iff (!rst_n)
                     pay_beat_valid[port] && !pay_beat_ready[port] |=> pay_beat_valid[port])
    else $error("hfh_arb: port %0d dropped a beat it offered", port);
    assert property (@(posedge clk) disable iff (!rst_n)
                     end_valid[port] |-> end_req[port].head == head[port] &&
                     end_req[port].pages == '0 && !end_req[port].no_page)
    else $error("hfh_arb: port %0d end does not carry its head", port);
  end
`endif

endmodule
