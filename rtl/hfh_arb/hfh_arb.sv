// Arbitration of the A and B lines: header decisions, trims, ahead buffer and the merged stream.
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

    // Admitted replay packets that reached hfh_split whole
    output logic           replay_done_valid,
    output hfh_pkg::chan_t replay_done_channel,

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
  localparam int unsigned CHAN_IDX_W = clog2_min1(CHANNELS);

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
  logic                  cfg_write;
  chan_t                 cfg_write_channel;
  cfg_word_t             cfg_write_word;
  logic                  cfg_read;
  // The reduced build indexes fewer channels than the field can name
  /* verilator lint_off UNUSEDSIGNAL */
  chan_t                 cfg_read_channel;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CFG_WORD_W-1:0] cfg_read_word;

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

  hfh_ram_rf #(
      .DEPTH(CHANNELS),
      .WIDTH(CFG_WORD_W)
  ) u_chan_cfg (
      .write_clk (clk),
      .write     (cfg_write),
      .write_addr(cfg_write_channel[CHAN_IDX_W-1:0]),
      .wdata     (cfg_write_word),
      .read_clk  (clk),
      .read      (cfg_read),
      .read_addr (cfg_read_channel[CHAN_IDX_W-1:0]),
      .rdata     (cfg_read_word)
  );

  // PORT SIGNALS
  logic        [     PORTS-1:0] head_valid;
  logic        [     PORTS-1:0] head_ready;
  head_t                        head               [   PORTS];
  logic        [     PORTS-1:0] decision_valid;
  decision_t                    decision;
  logic        [     PORTS-1:0] live_valid;
  logic        [     PORTS-1:0] live_ready;
  src_beat_t                    live               [   PORTS];
  logic        [     PORTS-1:0] write_valid;
  logic        [     PORTS-1:0] write_ready;
  write_beat_t                  write              [   PORTS];
  logic        [     PORTS-1:0] write_done_valid;
  write_done_t                  write_done         [   PORTS];
  logic        [     PORTS-1:0] live_due;
  logic        [     PORTS-1:0] end_valid;
  logic        [     PORTS-1:0] end_ready;
  end_req_t                     end_req            [   PORTS];

  // REPLAY SOURCE
  logic                         replay_live_valid;
  logic                         replay_live_ready;
  src_beat_t                    replay_live;
  logic                         replay_end_valid;
  logic                         replay_end_ready;
  end_req_t                     replay_end;

  // STAGING OVERFLOW
  logic        [     PORTS-1:0] spill_valid;
  logic        [     PORTS-1:0] spill_ready;
  logic        [ROW_DATA_W-1:0] spill_row          [   PORTS];
  logic        [     PORTS-1:0] fetch_valid;
  logic        [     PORTS-1:0] fetch_ready;
  logic        [     PORTS-1:0] fetch_done;
  logic        [ROW_DATA_W-1:0] fetch_row;

  // ENGINE AND BUFFER
  logic        [           4:0] park_free;
  logic        [           1:0] park_valid;
  park_t                        parks              [       2];
  logic        [           2:0] relabel_valid;
  relabel_t                     relabels           [       3];
  logic        [           1:0] link_valid;
  link_t                        links              [       2];
  logic                         session_sent_valid;
  chan_t                        session_sent;
  logic                         expect_valid;
  expect_t                      expect_head;
  logic                         expect_pop;

  // MERGE
  ticket_t                      serving            [CHANNELS];
  logic                         page_freed_valid;
  chan_t                        page_freed_channel;
  logic        [           1:0] advance_valid;
  chan_t                        advance_channel    [       2];
  logic                         release_valid;
  logic                         release_ready;
  src_beat_t                    release_beat;
  logic                         skip_valid;
  chan_t                        skip_channel;

  // LIVE PORTS
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    hfh_arb_port #(
        .CHANNELS(CHANNELS),
        .PORT  (port),
        .beat_t(pay_beat_t),
        .info_t(pkt_info_t)
    ) u_port (
        .clk             (clk),
        .rst_n           (rst_n),
        .beat_valid      (pay_beat_valid[port] && alive),
        .beat_ready      (port_ready[port]),
        .beat            (pay_beat[port]),
        .info            (pkt_info[port]),
        .map_write       (cfg_write),
        .map_channel     (cfg_write_channel),
        .map_template    (cfg_write_word.template_id),
        .templates       (templates),
        .head_valid      (head_valid[port]),
        .head_ready      (head_ready[port]),
        .head            (head[port]),
        .decision_valid  (decision_valid[port]),
        .decision        (decision),
        .serving         (serving),
        .live_valid      (live_valid[port]),
        .live_ready      (live_ready[port]),
        .live            (live[port]),
        .write_valid     (write_valid[port]),
        .write_ready     (write_ready[port]),
        .write           (write[port]),
        .write_done_valid(write_done_valid[port]),
        .write_done      (write_done[port]),
        .end_valid       (end_valid[port]),
        .end_ready       (end_ready[port]),
        .end_req         (end_req[port]),
        .live_due        (live_due[port]),
        .spill_valid     (spill_valid[port]),
        .spill_ready     (spill_ready[port]),
        .spill_row       (spill_row[port]),
        .fetch_valid     (fetch_valid[port]),
        .fetch_ready     (fetch_ready[port]),
        .fetch_done      (fetch_done[port]),
        .fetch_row       (fetch_row)
    );
  end

  // REPLAY SOURCE
  // Admitted replay goes to hfh_split whole after its header, which drops the messages outside
  // the admitted range by count.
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
      .live       (replay_live),
      .end_valid  (replay_end_valid),
      .end_ready  (replay_end_ready),
      .end_req    (replay_end)
  );

  // DECISION ENGINE
  hfh_arb_engine #(
      .CFG          (CFG),
      .hole_evt_t   (hole_evt_t),
      .declare_cmd_t(declare_cmd_t),
      .abort_rpt_t  (abort_rpt_t)
  ) u_engine (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_read          (cfg_read),
      .cfg_read_channel  (cfg_read_channel),
      .cfg_rdata         (chan_cfg_of(cfg_read_word)),
      .head_valid        (head_valid),
      .head_ready        (head_ready),
      .head              (head),
      .decision_valid    (decision_valid),
      .decision          (decision),
      .end_valid         (end_valid),
      .end_ready         (end_ready),
      .end_req           (end_req),
      .declare_cmd_valid (declare_cmd_valid && alive),
      .declare_cmd_ready (declare_ready),
      .declare_cmd       (declare_cmd),
      .hole_evt_valid    (hole_evt_valid),
      .hole_evt_ready    (hole_evt_ready),
      .hole_evt          (hole_evt),
      .abort_rpt_valid   (abort_rpt_valid && alive),
      .abort_rpt_ready   (abort_ready),
      .abort_rpt         (abort_rpt),
      .replay_end_valid  (replay_end_valid),
      .replay_end_ready  (replay_end_ready),
      .replay_end        (replay_end),
      .chan_read_valid   (chan_read_valid && alive),
      .chan_read_ready   (chan_read_ready),
      .chan_read_channel (chan_read_channel),
      .chan_read_done    (chan_read_done),
      .chan_read_rsp     (chan_read_rsp),
      .expect_valid      (expect_valid),
      .expect_head       (expect_head),
      .expect_pop        (expect_pop),
      .park_free         (park_free),
      .park_valid        (park_valid),
      .parks             (parks),
      .relabel_valid     (relabel_valid),
      .relabels          (relabels),
      .link_valid        (link_valid),
      .links             (links),
      .session_sent_valid(session_sent_valid),
      .session_sent      (session_sent),
      .page_freed_valid  (page_freed_valid),
      .page_freed_channel(page_freed_channel),
      .stat_inc          (stat_inc)
  );

  // AHEAD BUFFER
  hfh_arb_buffer #(
      .CFG(CFG)
  ) u_buffer (
      .clk               (clk),
      .rst_n             (rst_n),
      .write_valid       (write_valid),
      .write_ready       (write_ready),
      .write             (write),
      .write_done_valid  (write_done_valid),
      .write_done        (write_done),
      .spill_valid       (spill_valid),
      .spill_ready       (spill_ready),
      .spill_row         (spill_row),
      .fetch_valid       (fetch_valid),
      .fetch_ready       (fetch_ready),
      .fetch_done        (fetch_done),
      .fetch_row         (fetch_row),
      .park_valid        (park_valid),
      .parks             (parks),
      .relabel_valid     (relabel_valid),
      .relabels          (relabels),
      .link_valid        (link_valid),
      .links             (links),
      .park_free         (park_free),
      .session_sent_valid(session_sent_valid),
      .session_sent      (session_sent),
      .serving           (serving),
      .advance_valid     (advance_valid),
      .advance_channel   (advance_channel),
      .release_valid     (release_valid),
      .release_ready     (release_ready),
      .release_beat      (release_beat),
      .skip_valid        (skip_valid),
      .skip_channel      (skip_channel),
      .page_freed_valid  (page_freed_valid),
      .page_freed_channel(page_freed_channel)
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
      .release_valid  (release_valid),
      .release_ready  (release_ready),
      .release_beat   (release_beat),
      .replay_valid   (replay_live_valid),
      .replay_ready   (replay_live_ready),
      .replay_beat    (replay_live),
      .deferred_credit(deferred_credit),
      .skip_valid     (skip_valid),
      .skip_channel   (skip_channel),
      .mrg_beat_valid (mrg_beat_valid),
      .mrg_beat_ready (mrg_beat_ready),
      .mrg_beat       (mrg_beat),
      .serving        (serving),
      .advance_valid  (advance_valid),
      .advance_channel(advance_channel),
      .expect_valid   (expect_valid),
      .expect_head    (expect_head),
      .expect_pop     (expect_pop)
  );

  // REPLAY COMPLETION
  // A replay packet that hfh_split will not report has reached it whole once its last beat is
  // merged. A reported one comes back through the engine as a hole event instead.
  assign replay_done_valid = replay_live_valid && replay_live_ready && replay_live.beat.last &&
      !replay_live.reported;
  assign replay_done_channel = replay_live.channel;

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n)
                   mrg_beat_valid |-> mrg_beat.source <= 3'(DEFERRED_SOURCE))
  else $error("hfh_arb: merged beat from no source");
  assert property (@(posedge clk) disable iff (!rst_n)
                   mrg_beat_valid && mrg_beat.first && mrg_beat.desc.token |-> mrg_beat.last)
  else $error("hfh_arb: token longer than one beat");
  for (genvar port = 0; port < PORTS; port++) begin : g_assert_port
    assert property (@(posedge clk) disable iff (!rst_n)
                     pay_beat_valid[port] && !pay_beat_ready[port] |=> pay_beat_valid[port])
    else $error("hfh_arb: port %0d dropped a beat it offered", port);
  end
`endif

endmodule
