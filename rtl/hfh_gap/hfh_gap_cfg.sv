// The gap unit's copy of channel configuration, with one read port shared by three readers.
module hfh_gap_cfg #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    parameter type chan_cfg_wr_t = hfh_pkg::chan_cfg_wr_t,
    localparam int unsigned CHAN_IDX_W = hfh_pkg::clog2_min1(CFG.channels)
) (
    input logic clk,
    input logic rst_n,

    input logic         chan_cfg_wr_valid,
    // Arbitration mode and ahead cap belong to hfh_arb
    /* verilator lint_off UNUSEDSIGNAL */
    input chan_cfg_wr_t chan_cfg_wr,
    /* verilator lint_on UNUSEDSIGNAL */

    // Readers, highest priority first
    input logic timer_read,
    input logic [CHAN_IDX_W-1:0] timer_channel,
    input logic engine_read,
    input logic [CHAN_IDX_W-1:0] engine_channel,
    output logic engine_grant,
    input logic replay_read,
    input logic [CHAN_IDX_W-1:0] replay_channel,
    output logic replay_grant,
    output hfh_gap_pkg::gap_cfg_t read_data,  // the cycle after a granted read

    output logic [CFG.channels-1:0] short_window,  // wait window of 0 or 1
    output logic [CFG.channels-1:0] window_two,    // wait window of 2
    output logic [CFG.channels-1:0] timeout_on     // recovery timeout not 0
);

  import hfh_pkg::*;
  import hfh_gap_pkg::*;

  localparam int unsigned CHANNELS = CFG.channels;

  logic                      write;
  logic     [CHAN_IDX_W-1:0] write_channel;
  gap_cfg_t                  write_word;
  logic                      read;
  logic     [CHAN_IDX_W-1:0] read_channel;

  // BROADCAST
  assign write = chan_cfg_wr_valid && (32'(chan_cfg_wr.channel) < CHANNELS);
  assign write_channel = chan_cfg_wr.channel[CHAN_IDX_W-1:0];

  always_comb begin
    write_word                  = '0;
    write_word.enable           = chan_cfg_wr.cfg.enable;
    write_word.replay_on        = chan_cfg_wr.cfg.replay_on;
    write_word.template_id      = chan_cfg_wr.cfg.template_id;
    write_word.venue            = chan_cfg_wr.cfg.venue;
    write_word.key_kind         = chan_cfg_wr.cfg.key_kind;
    write_word.every_change     = chan_cfg_wr.cfg.every_change;
    write_word.wait_window      = chan_cfg_wr.cfg.wait_window;
    write_word.recovery_timeout = chan_cfg_wr.cfg.recovery_timeout;
  end

  // The flags reset to the safe side: a window taken as long is only offered late
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      short_window <= '0;
      window_two   <= '0;
      timeout_on   <= '0;
    end else if (write) begin
      short_window[write_channel] <= (chan_cfg_wr.cfg.wait_window <= 16'd1);
      window_two[write_channel]   <= (chan_cfg_wr.cfg.wait_window == 16'd2);
      timeout_on[write_channel]   <= (chan_cfg_wr.cfg.recovery_timeout != '0);
    end
  end

  // READ PORT
  assign engine_grant = engine_read && !timer_read;
  assign replay_grant = replay_read && !timer_read && !engine_read;
  assign read = timer_read || engine_read || replay_read;
  assign read_channel = timer_read ? timer_channel : (engine_read ? engine_channel : replay_channel);

  hfh_ram_rf #(
      .DEPTH(CHANNELS),
      .WIDTH($bits(gap_cfg_t))
  ) u_words (
      .write_clk (clk),
      .write     (write),
      .write_addr(write_channel),
      .wdata     (write_word),
      .read_clk  (clk),
      .read      (read),
      .read_addr (read_channel),
      .rdata     (read_data)
  );

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n) !(engine_grant && replay_grant))
  else $error("hfh_gap_cfg: two readers granted");
`endif

endmodule
