// Feed handler top level: four receive ports to consolidated records and gap events.
module hfh_top #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG
) (
    input logic clk,
    input logic rst_n,

    // Receive ports, each on its own clock
    input  logic                           rx_clk   [hfh_pkg::PORTS],
    input  logic                           rx_rst_n [hfh_pkg::PORTS],
    input  logic [  hfh_pkg::RX_DATA_W-1:0] rx_tdata [hfh_pkg::PORTS],
    input  logic [  hfh_pkg::RX_KEEP_W-1:0] rx_tkeep [hfh_pkg::PORTS],
    input  logic                           rx_tlast [hfh_pkg::PORTS],
    input  logic                           rx_tuser [hfh_pkg::PORTS],
    input  logic                           rx_tvalid[hfh_pkg::PORTS],
    output logic                           rx_tready[hfh_pkg::PORTS],

    input hfh_pkg::time_t ptp_time,

    // Replay from host software
    input  logic [hfh_pkg::RX_DATA_W-1:0] replay_tdata,
    input  logic [hfh_pkg::RX_KEEP_W-1:0] replay_tkeep,
    input  logic                         replay_tlast,
    input  hfh_pkg::chan_t               replay_tdest,
    input  logic                         replay_tvalid,
    output logic                         replay_tready,

    // AXI4-Lite
    input  logic [  hfh_pkg::AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                             s_axil_awvalid,
    output logic                             s_axil_awready,
    input  logic [  hfh_pkg::AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [hfh_pkg::AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input  logic                             s_axil_wvalid,
    output logic                             s_axil_wready,
    output logic [                      1:0] s_axil_bresp,
    output logic                             s_axil_bvalid,
    input  logic                             s_axil_bready,
    input  logic [  hfh_pkg::AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic                             s_axil_arvalid,
    output logic                             s_axil_arready,
    output logic [  hfh_pkg::AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [                      1:0] s_axil_rresp,
    output logic                             s_axil_rvalid,
    input  logic                             s_axil_rready,

    // Records and gap events
    output logic [hfh_pkg::RECORD_W-1:0] m_rec_tdata,
    output logic                         m_rec_tvalid,
    input  logic                         m_rec_tready,
    output logic [ hfh_pkg::EVENT_W-1:0] m_evt_tdata,
    output logic                         m_evt_tvalid,
    input  logic                         m_evt_tready,

    output logic irq
);

  import hfh_pkg::*;

  localparam int unsigned RX_STATS = hfh_stats_pkg::RX_LANES;
  localparam int unsigned RX_INIT_DROP_LANE = hfh_stats_pkg::RX_INIT_DROP_LANE;
  localparam int unsigned HDR_STATS = hfh_stats_pkg::HDR_LANES;
  localparam int unsigned ARB_STATS = hfh_stats_pkg::ARB_LANES;
  localparam int unsigned STAT_RX_BASE = hfh_stats_pkg::RX_BASE;
  localparam int unsigned STAT_HDR_BASE = hfh_stats_pkg::HDR_BASE;
  localparam int unsigned STAT_ARB_BASE = hfh_stats_pkg::ARB_BASE;
  localparam int unsigned STAT_SOURCES = hfh_stats_pkg::TOP_SOURCES;

  if (hfh_arb_pkg::ENGINE_STATS != ARB_STATS) begin : g_arb_lanes
    $error("hfh_top: hfh_arb has %0d statistics lanes, the statistics map %0d",
           hfh_arb_pkg::ENGINE_STATS, ARB_STATS);
  end

  // CORE RESET
  logic core_rst_n;

  hfh_reset_sync u_core_reset (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(core_rst_n)
  );

  // CONFIGURATION
  template_t templates[MAX_TEMPLATES];
  logic      accept;
  logic      init_done;
  logic         chan_cfg_wr_valid;
  chan_cfg_wr_t chan_cfg_wr;
  logic         chan_cfg_done;
  logic      book_init_done;
  logic      chan_init_done;

  assign init_done = book_init_done && chan_init_done && chan_cfg_done;

  // STATISTICS
  stat_inc_t               stat_inc    [STAT_SOURCES];
  logic [STAT_SOURCES-1:0] stat_is_drop;

  // RECEIVE AND HEADER PATH
  rx_beat_t                  rx_beat       [PORTS];
  logic      [  PORTS-1:0]   rx_beat_valid;
  logic      [  PORTS-1:0]   rx_beat_ready;
  chan_req_t [  PORTS-1:0]   lookup_req;
  logic      [  PORTS-1:0]   lookup_req_valid;
  logic      [  PORTS-1:0]   lookup_req_ready;
  chan_rsp_t [  PORTS-1:0]   lookup_rsp;
  logic      [  PORTS-1:0]   lookup_rsp_valid;
  pay_beat_t                 pay_beat      [PORTS];
  pkt_info_t                 pkt_info      [PORTS];
  logic      [  PORTS-1:0]   pay_beat_valid;
  logic      [  PORTS-1:0]   pay_beat_ready;

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    stat_inc_t [RX_STATS-1:0]  rx_stats;
    stat_inc_t [HDR_STATS-1:0] hdr_stats;

    hfh_rx #(
        .CFG (CFG),
        .PORT(port)
    ) u_rx (
        .clk          (clk),
        .rst_n        (core_rst_n),
        .rx_clk       (rx_clk[port]),
        .rx_rst_n     (rx_rst_n[port]),
        .s_axis_tdata (rx_tdata[port]),
        .s_axis_tkeep (rx_tkeep[port]),
        .s_axis_tlast (rx_tlast[port]),
        .s_axis_tuser (rx_tuser[port]),
        .s_axis_tvalid(rx_tvalid[port]),
        .s_axis_tready(rx_tready[port]),
        .time_now     (ptp_time),
        .accept_enable(accept),
        .beat_valid   (rx_beat_valid[port]),
        .beat_ready   (rx_beat_ready[port]),
        .beat         (rx_beat[port]),
        .stat_inc     (rx_stats)
    );

    hfh_hdr #(
        .CFG (CFG),
        .PORT(port)
    ) u_hdr (
        .clk           (clk),
        .rst_n         (core_rst_n),
        .beat_valid    (rx_beat_valid[port]),
        .beat_ready    (rx_beat_ready[port]),
        .beat          (rx_beat[port]),
        .chan_req_valid(lookup_req_valid[port]),
        .chan_req_ready(lookup_req_ready[port]),
        .chan_req      (lookup_req[port]),
        .chan_rsp_valid(lookup_rsp_valid[port]),
        .chan_rsp      (lookup_rsp[port]),
        .pay_valid     (pay_beat_valid[port]),
        .pay_ready     (pay_beat_ready[port]),
        .pay           (pay_beat[port]),
        .info          (pkt_info[port]),
        .stat_inc      (hdr_stats)
    );

    for (genvar lane = 0; lane < RX_STATS; lane++) begin : g_rx_stat
      assign stat_inc[STAT_RX_BASE+port*RX_STATS+lane] = rx_stats[lane];
      assign stat_is_drop[STAT_RX_BASE+port*RX_STATS+lane] = (lane != 0) && (lane != RX_INIT_DROP_LANE);
    end
    for (genvar lane = 0; lane < HDR_STATS; lane++) begin : g_hdr_stat
      assign stat_inc[STAT_HDR_BASE+port*HDR_STATS+lane] = hdr_stats[lane];
      assign stat_is_drop[STAT_HDR_BASE+port*HDR_STATS+lane] = 1'b1;
    end
  end

  // CHANNEL MATCH
  host_req_t host_req;
  logic      chan_host_valid;
  logic      chan_host_ready;
  logic      chan_host_done;
  host_rsp_t chan_host_rsp;

  hfh_chan #(
      .CFG(CFG)
  ) u_chan (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .lookup_req_valid(lookup_req_valid),
      .lookup_req_ready(lookup_req_ready),
      .lookup_req      (lookup_req),
      .lookup_rsp_valid(lookup_rsp_valid),
      .lookup_rsp      (lookup_rsp),
      .host_req_valid  (chan_host_valid),
      .host_req_ready  (chan_host_ready),
      .host_req        (host_req),
      .host_rsp_valid  (chan_host_done),
      .host_rsp        (chan_host_rsp),
      .init_done       (chan_init_done),
      .stat_inc        (stat_inc[hfh_stats_pkg::CHAN_LANE])
  );

  // ARBITRATION AND GAPS
  logic         replay_beat_valid;
  logic         replay_beat_ready;
  pay_beat_t    replay_beat;
  replay_desc_t replay_desc;
  logic         hole_evt_valid;
  logic         hole_evt_ready;
  hole_evt_t    hole_evt;
  logic         declare_cmd_valid;
  logic         declare_cmd_ready;
  declare_cmd_t declare_cmd;
  logic         mrg_beat_valid;
  logic         mrg_beat_ready;
  mrg_beat_t    mrg_beat;
  logic         abort_rpt_valid;
  logic         abort_rpt_ready;
  abort_rpt_t   abort_rpt;
  logic         deferred_credit;
  logic         replay_done_valid;
  chan_t        replay_done_channel;
  logic         chan_read_valid;
  logic         chan_read_ready;
  chan_t        chan_read_channel;
  logic         chan_read_done;
  chan_read_rsp_t chan_read_rsp;
  logic [MAX_CHANNELS-1:0] chan_flags[6];  // CHAN_STATE bits 0 to 3, 6 and 7
  stat_inc_t    arb_stats         [ARB_STATS];

  hfh_arb #(
      .CFG(CFG)
  ) u_arb (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .pay_beat_valid   (pay_beat_valid),
      .pay_beat_ready   (pay_beat_ready),
      .pay_beat         (pay_beat),
      .pkt_info         (pkt_info),
      .chan_cfg_wr_valid(chan_cfg_wr_valid),
      .chan_cfg_wr      (chan_cfg_wr),
      .templates        (templates),
      .replay_beat_valid(replay_beat_valid),
      .replay_beat_ready(replay_beat_ready),
      .replay_beat      (replay_beat),
      .replay_desc      (replay_desc),
      .hole_evt_valid   (hole_evt_valid),
      .hole_evt_ready   (hole_evt_ready),
      .hole_evt         (hole_evt),
      .declare_cmd_valid(declare_cmd_valid),
      .declare_cmd_ready(declare_cmd_ready),
      .declare_cmd      (declare_cmd),
      .mrg_beat_valid   (mrg_beat_valid),
      .mrg_beat_ready   (mrg_beat_ready),
      .mrg_beat         (mrg_beat),
      .abort_rpt_valid  (abort_rpt_valid),
      .abort_rpt_ready  (abort_rpt_ready),
      .abort_rpt        (abort_rpt),
      .deferred_credit  (deferred_credit),
      .chan_read_valid  (chan_read_valid),
      .chan_read_ready  (chan_read_ready),
      .chan_read_channel(chan_read_channel),
      .chan_read_done   (chan_read_done),
      .chan_read_rsp    (chan_read_rsp),
      .stat_inc         (arb_stats)
  );

  for (genvar lane = 0; lane < ARB_STATS; lane++) begin : g_arb_stat
    assign stat_inc[STAT_ARB_BASE+lane] = arb_stats[lane];
  end

  logic                    outcome_valid;
  logic                    outcome_ready;
  outcome_t                outcome;
  logic [MAX_CHANNELS-1:0] chan_epoch;

  hfh_gap #(
      .CFG(CFG)
  ) u_gap (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .chan_cfg_wr_valid(chan_cfg_wr_valid),
      .chan_cfg_wr      (chan_cfg_wr),
      .templates        (templates[0:CFG.templates-1]),
      .chan_epoch       (chan_epoch),
      .ptp_time         (ptp_time),
      .init_done        (init_done),
      .hole_evt_valid   (hole_evt_valid),
      .hole_evt_ready   (hole_evt_ready),
      .hole_evt         (hole_evt),
      .declare_cmd_valid(declare_cmd_valid),
      .declare_cmd_ready(declare_cmd_ready),
      .declare_cmd      (declare_cmd),
      .outcome_valid    (outcome_valid),
      .outcome_ready    (outcome_ready),
      .outcome          (outcome),
      .replay_tvalid    (replay_tvalid),
      .replay_tready    (replay_tready),
      .replay_tdata     (replay_tdata),
      .replay_tkeep     (replay_tkeep),
      .replay_tlast     (replay_tlast),
      .replay_tdest     (replay_tdest),
      .replay_beat_valid(replay_beat_valid),
      .replay_beat_ready(replay_beat_ready),
      .replay_beat      (replay_beat),
      .replay_desc      (replay_desc),
      .replay_done_valid  (replay_done_valid),
      .replay_done_channel(replay_done_channel),
      .evt_tvalid       (m_evt_tvalid),
      .evt_tready       (m_evt_tready),
      .evt_tdata        (m_evt_tdata),
      .chan_record_open (chan_flags[4]),
      .chan_token_wait  (chan_flags[5]),
      .stat_inc         (stat_inc[hfh_stats_pkg::GAP_LANE])
  );

  // MESSAGE DECODE
  logic msg_valid;
  logic msg_ready;
  msg_t msg;
  logic lookup_valid;
  logic lookup_ready;
  lookup_t lookup;
  logic dec_valid;
  logic dec_ready;
  dec_t dec;
  logic fld_host_valid;
  logic fld_host_ready;
  logic fld_host_done;
  host_rsp_t fld_host_rsp;
  logic sym_host_valid;
  logic sym_host_ready;
  logic sym_host_done;
  host_rsp_t sym_host_rsp;
  logic upd_valid;
  logic upd_ready;
  book_upd_t upd;

  hfh_split #(
      .CFG(CFG)
  ) u_split (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .mrg_beat_valid     (mrg_beat_valid),
      .mrg_beat_ready     (mrg_beat_ready),
      .mrg_beat           (mrg_beat),
      .msg_valid          (msg_valid),
      .msg_ready          (msg_ready),
      .msg                (msg),
      .abort_rpt_valid    (abort_rpt_valid),
      .abort_rpt_ready    (abort_rpt_ready),
      .abort_rpt          (abort_rpt),
      .deferred_credit    (deferred_credit),
      .replay_done_valid  (replay_done_valid),
      .replay_done_channel(replay_done_channel),
      .templates          (templates[0:CFG.templates-1])
  );

  hfh_fld #(
      .CFG(CFG)
  ) u_fld (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .msg_valid     (msg_valid),
      .msg_ready     (msg_ready),
      .msg           (msg),
      .lookup_valid  (lookup_valid),
      .lookup_ready  (lookup_ready),
      .lookup        (lookup),
      .dec_valid     (dec_valid),
      .dec_ready     (dec_ready),
      .dec           (dec),
      .templates     (templates),
      .host_req_valid(fld_host_valid),
      .host_req_ready(fld_host_ready),
      .host_req      (host_req),
      .host_rsp_valid(fld_host_done),
      .host_rsp      (fld_host_rsp),
      .stat_inc      (stat_inc[hfh_stats_pkg::FLD_LANE])
  );

  hfh_sym #(
      .CFG(CFG)
  ) u_sym (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .lookup_valid  (lookup_valid),
      .lookup_ready  (lookup_ready),
      .lookup        (lookup),
      .dec_valid     (dec_valid),
      .dec_ready     (dec_ready),
      .dec           (dec),
      .upd_valid     (upd_valid),
      .upd_ready     (upd_ready),
      .upd           (upd),
      .host_req_valid(sym_host_valid),
      .host_req_ready(sym_host_ready),
      .host_req      (host_req),
      .host_rsp_valid(sym_host_done),
      .host_rsp      (sym_host_rsp),
      .stat_inc      (stat_inc[hfh_stats_pkg::SYM_LANE])
  );

  // BOOK AND SWEEP
  logic              reissue_valid;
  logic              reissue_ready;
  inst_t             reissue_instrument;
  logic              book_read_valid;
  logic              book_read_ready;
  book_read_req_t    book_read_req;
  logic              book_read_done;
  book_read_rsp_t    book_read_rsp;
  logic              sweep_valid;
  logic              sweep_ready;
  sweep_req_t        sweep;
  logic              pass_start_valid;
  pass_start_t       pass_start;
  logic              pass_end_valid;
  logic              pass_end_ready;
  chan_t             pass_end;
  logic              rec_credit;
  logic              marker_credit;
  logic              rec_valid;
  book_rec_t         rec;
  logic              rec_epoch;
  logic              dirty_push_valid;
  inst_t             dirty_push_instrument;
  logic              conflate_valid;

  hfh_book #(
      .CFG(CFG)
  ) u_book (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .upd_valid            (upd_valid),
      .upd_ready            (upd_ready),
      .upd                  (upd),
      .reissue_valid        (reissue_valid),
      .reissue_ready        (reissue_ready),
      .reissue_instrument   (reissue_instrument),
      .book_read_valid      (book_read_valid),
      .book_read_ready      (book_read_ready),
      .book_read_req        (book_read_req),
      .book_read_done       (book_read_done),
      .book_read_rsp        (book_read_rsp),
      .sweep_valid          (sweep_valid),
      .sweep_ready          (sweep_ready),
      .sweep                (sweep),
      .pass_start_valid     (pass_start_valid),
      .pass_start           (pass_start),
      .pass_end_valid       (pass_end_valid),
      .pass_end_ready       (pass_end_ready),
      .pass_end             (pass_end),
      .rec_credit           (rec_credit),
      .marker_credit        (marker_credit),
      .rec_valid            (rec_valid),
      .rec                  (rec),
      .dirty_push_valid     (dirty_push_valid),
      .dirty_push_instrument(dirty_push_instrument),
      .conflate_valid       (conflate_valid),
      .rec_epoch            (rec_epoch),
      .chan_epoch           (chan_flags[0]),
      .chan_merge_stale     (chan_flags[1]),
      .chan_fresh           (chan_flags[3]),
      .chan_sweeping        (chan_flags[2]),
      .stat_inc             (stat_inc[hfh_stats_pkg::STALE_LANE]),
      .stat_message         (stat_inc[hfh_stats_pkg::MESSAGE_LANE]),
      .init_done            (book_init_done)
  );

  hfh_sweep #(
      .CFG(CFG)
  ) u_sweep (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .sweep_valid     (sweep_valid),
      .sweep_ready     (sweep_ready),
      .sweep           (sweep),
      .pass_start_valid(pass_start_valid),
      .pass_start      (pass_start),
      .pass_end_valid  (pass_end_valid),
      .pass_end_ready  (pass_end_ready),
      .pass_end        (pass_end)
  );

  // RECORD OUTPUT
  hfh_out #(
      .CFG(CFG)
  ) u_out (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .rec_valid            (rec_valid),
      .rec                  (rec),
      .rec_epoch            (rec_epoch),
      .rec_credit           (rec_credit),
      .marker_credit        (marker_credit),
      .dirty_push_valid     (dirty_push_valid),
      .dirty_push_instrument(dirty_push_instrument),
      .conflate_valid       (conflate_valid),
      .reissue_valid        (reissue_valid),
      .reissue_ready        (reissue_ready),
      .reissue_instrument   (reissue_instrument),
      .m_rec_tdata          (m_rec_tdata),
      .m_rec_tvalid         (m_rec_tvalid),
      .m_rec_tready         (m_rec_tready),
      .outcome_valid        (outcome_valid),
      .outcome_ready        (outcome_ready),
      .outcome              (outcome),
      .chan_epoch           (chan_epoch),
      .stat_record          (stat_inc[hfh_stats_pkg::RECORD_LANE]),
      .stat_conflated       (stat_inc[hfh_stats_pkg::CONFLATED_LANE]),
      // The dirty FIFO level is for tests only
      /* verilator lint_off PINCONNECTEMPTY */
      .dirty_count          ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // REGISTERS
  assign stat_inc[hfh_stats_pkg::EVENT_LANE].valid = m_evt_tvalid && m_evt_tready;
  assign stat_inc[hfh_stats_pkg::EVENT_LANE].id = STAT_ID_W'(GLOBAL_STAT_BASE + STAT_EVENTS);

  // A lane from hfh_arb onward carries several counters, so its drops are told by counter id
  function automatic logic drop_counter(input logic [STAT_ID_W-1:0] id);
    if (id >= STAT_ID_W'(CHAN_STAT_BASE)) return id[3:0] == 4'(STAT_CHAN_BUFFER_FULL);
    if (id >= STAT_ID_W'(PORT_STAT_BASE))
      return id[3:0] >= 4'(STAT_PORT_FCS) && id[3:0] <= 4'(STAT_PORT_DISABLED);
    return 1'b0;
  endfunction

  for (genvar source = STAT_ARB_BASE; source < STAT_SOURCES; source++) begin : g_drop_lane
    assign stat_is_drop[source] = drop_counter(stat_inc[source].id);
  end

  hfh_csr #(
      .CFG           (CFG),
      .STAT_SOURCES  (STAT_SOURCES),
      .STAT_BANK_MAP (hfh_stats_pkg::TOP_BANKS),
      .STAT_FIXED_MAP(hfh_stats_pkg::TOP_FIXED),
      .STAT_DEEP     (hfh_stats_pkg::TOP_DEEP),
      .STAT_NO_QUEUE (hfh_stats_pkg::TOP_NO_QUEUE)
  ) u_csr (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (s_axil_rready),
      .ptp_time       (ptp_time),
      .chan_cfg_wr_valid(chan_cfg_wr_valid),
      .chan_cfg_wr    (chan_cfg_wr),
      .chan_cfg_done  (chan_cfg_done),
      .templates      (templates),
      // No unit reads the template broadcast yet
      /* verilator lint_off PINCONNECTEMPTY */
      .tmpl_wr_valid  (),
      .tmpl_wr        (),
      /* verilator lint_on PINCONNECTEMPTY */
      .accept         (accept),
      .chan_host_valid(chan_host_valid),
      .fld_host_valid (fld_host_valid),
      .sym_host_valid (sym_host_valid),
      .host_req       (host_req),
      .chan_host_ready(chan_host_ready),
      .fld_host_ready (fld_host_ready),
      .sym_host_ready (sym_host_ready),
      .chan_host_done (chan_host_done),
      .fld_host_done  (fld_host_done),
      .sym_host_done  (sym_host_done),
      .chan_host_rsp  (chan_host_rsp),
      .fld_host_rsp   (fld_host_rsp),
      .sym_host_rsp   (sym_host_rsp),
      .book_read_valid(book_read_valid),
      .book_read_ready(book_read_ready),
      .book_read_req  (book_read_req),
      .book_read_done (book_read_done),
      .book_read_rsp  (book_read_rsp),
      .chan_read_valid  (chan_read_valid),
      .chan_read_ready  (chan_read_ready),
      .chan_read_channel(chan_read_channel),
      .chan_read_done   (chan_read_done),
      .chan_read_rsp    (chan_read_rsp),
      .chan_flags       (chan_flags),
      .init_done      (init_done),
      .event_pending  (m_evt_tvalid),
      .stat_inc       (stat_inc),
      .stat_is_drop   (stat_is_drop),
      .irq            (irq)
  );

  // ASSERTIONS
`ifdef HFH_ASSERT
  localparam int unsigned AXIL_WAIT_LIMIT = 2048;  // a counter read can wait for the zeroing walk

  // Closed ports in reset and initialization
  // A reset is checked from the edge after the first one that sees it, because flops held in
  // reset from time zero take their reset value only at a clock edge in simulation.
  for (genvar port = 0; port < PORTS; port++) begin : g_port_assert
    assert property (@(posedge rx_clk[port]) !(rst_n && rx_rst_n[port]) |=> !rx_tready[port])
    else $error("hfh_top: port %0d ready in reset", port);

    assert property (@(posedge rx_clk[port]) rst_n && rx_rst_n[port] && !init_done |->
                     !rx_tready[port])
    else $error("hfh_top: port %0d ready before initialization finished", port);
  end

  assert property (@(posedge clk) !rst_n |=> !replay_tready)
  else $error("hfh_top: replay ready in reset");

  assert property (@(posedge clk) rst_n && !init_done |-> !replay_tready)
  else $error("hfh_top: replay ready before initialization finished");

  assert property (@(posedge clk) !rst_n |=> !s_axil_awready && !s_axil_wready && !s_axil_arready
                   ##1 !s_axil_awready && !s_axil_wready && !s_axil_arready
                   ##1 !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else $error("hfh_top: AXI4-Lite ready before the third edge after reset");

  assert property (@(posedge clk) !rst_n |=> !m_rec_tvalid && !m_evt_tvalid && !irq)
  else $error("hfh_top: output valid in reset or the cycle after it");

  // Streams held while stalled
  assert property (@(posedge clk) disable iff (!rst_n) m_rec_tvalid && !m_rec_tready |=> m_rec_tvalid
                   && $stable(
      m_rec_tdata
  ))
  else $error("hfh_top: record changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) m_evt_tvalid && !m_evt_tready |=> m_evt_tvalid
                   && $stable(
      m_evt_tdata
  ))
  else $error("hfh_top: event changed while stalled");

  // One AXI4-Lite response per request
  logic        write_open;
  logic        read_open;
  logic [11:0] write_wait;
  logic [11:0] read_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_open <= 1'b0;
      read_open  <= 1'b0;
      write_wait <= '0;
      read_wait  <= '0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        write_open <= 1'b1;
      end else if (s_axil_bvalid && s_axil_bready) begin
        write_open <= 1'b0;
      end
      if (s_axil_arvalid && s_axil_arready) begin
        read_open <= 1'b1;
      end else if (s_axil_rvalid && s_axil_rready) begin
        read_open <= 1'b0;
      end
      write_wait <= (write_open && !s_axil_bvalid) ? write_wait + 1'b1 : '0;
      read_wait  <= (read_open && !s_axil_rvalid) ? read_wait + 1'b1 : '0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) s_axil_awready == s_axil_wready)
  else $error("hfh_top: write address and data taken apart");

  assert property (@(posedge clk) disable iff (!rst_n) s_axil_awvalid && s_axil_awready |-> !write_open)
  else $error("hfh_top: write taken before the last one was answered");

  assert property (@(posedge clk) disable iff (!rst_n) s_axil_arvalid && s_axil_arready |-> !read_open)
  else $error("hfh_top: read taken before the last one was answered");

  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> write_open)
  else $error("hfh_top: write response without a request");

  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> read_open)
  else $error("hfh_top: read response without a request");

  assert property (@(posedge clk) disable iff (!rst_n) write_wait < 12'(AXIL_WAIT_LIMIT) && read_wait
                   < 12'(AXIL_WAIT_LIMIT))
  else $error("hfh_top: AXI4-Lite request left without a response");
`endif

endmodule
