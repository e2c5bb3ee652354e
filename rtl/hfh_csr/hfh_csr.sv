// AXI4-Lite registers, table commands, book read window, statistics and interrupt.
module hfh_csr #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    parameter int unsigned STAT_SOURCES = hfh_stats_pkg::TOP_SOURCES,
    parameter hfh_stats_pkg::bank_map_t STAT_BANK_MAP = hfh_stats_pkg::TOP_BANKS,
    parameter hfh_stats_pkg::fixed_map_t STAT_FIXED_MAP = hfh_stats_pkg::TOP_FIXED,
    parameter hfh_stats_pkg::lane_mask_t STAT_DEEP = hfh_stats_pkg::TOP_DEEP,
    parameter hfh_stats_pkg::lane_mask_t STAT_NO_QUEUE = hfh_stats_pkg::TOP_NO_QUEUE,
    parameter type host_req_t = hfh_pkg::host_req_t,
    parameter type host_rsp_t = hfh_pkg::host_rsp_t,
    parameter type book_read_req_t = hfh_pkg::book_read_req_t,
    parameter type book_read_rsp_t = hfh_pkg::book_read_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite
    input  logic [  hfh_pkg::AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                              s_axil_awvalid,
    output logic                              s_axil_awready,
    input  logic [  hfh_pkg::AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [hfh_pkg::AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input  logic                              s_axil_wvalid,
    output logic                              s_axil_wready,
    output logic [                       1:0] s_axil_bresp,
    output logic                              s_axil_bvalid,
    input  logic                              s_axil_bready,
    input  logic [  hfh_pkg::AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic                              s_axil_arvalid,
    output logic                              s_axil_arready,
    output logic [  hfh_pkg::AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [                       1:0] s_axil_rresp,
    output logic                              s_axil_rvalid,
    input  logic                              s_axil_rready,

    input hfh_pkg::time_t ptp_time,

    // Configuration out
    output logic chan_cfg_wr_valid,
    output hfh_pkg::chan_cfg_wr_t chan_cfg_wr,
    output logic chan_cfg_done,  // every channel sent once since reset
    output hfh_pkg::template_t templates[hfh_pkg::MAX_TEMPLATES],
    output logic tmpl_wr_valid,
    output hfh_pkg::tmpl_wr_t tmpl_wr,
    output logic accept,

    // Table commands, one target at a time
    output logic      chan_host_valid,
    output logic      fld_host_valid,
    output logic      sym_host_valid,
    output host_req_t host_req,
    input  logic      chan_host_ready,
    input  logic      fld_host_ready,
    input  logic      sym_host_ready,
    input  logic      chan_host_done,
    input  logic      fld_host_done,
    input  logic      sym_host_done,
    input  host_rsp_t chan_host_rsp,
    input  host_rsp_t fld_host_rsp,
    input  host_rsp_t sym_host_rsp,

    // Book read window
    output logic           book_read_valid,
    input  logic           book_read_ready,
    output book_read_req_t book_read_req,
    input  logic           book_read_done,
    input  book_read_rsp_t book_read_rsp,

    // Channel state for CHAN_NEXT and CHAN_STATE
    output logic chan_read_valid,
    input logic chan_read_ready,
    output hfh_pkg::chan_t chan_read_channel,
    input logic chan_read_done,
    input hfh_pkg::chan_read_rsp_t chan_read_rsp,
    input logic [hfh_pkg::MAX_CHANNELS-1:0] chan_flags[6],  // epoch to token wait

    // Status and statistics
    input  logic                                  init_done,
    input  logic                                  event_pending,
    input  hfh_pkg::stat_inc_t                    stat_inc     [STAT_SOURCES],
    input  logic               [STAT_SOURCES-1:0] stat_is_drop,
    output logic                                  irq
);

  import hfh_pkg::*;

  localparam int unsigned TEMPLATE_W = $bits(template_t);
  localparam int unsigned TEMPLATE_WORDS = (TEMPLATE_W + 31) / 32;
  localparam logic [TEMPLATE_WORDS*32-1:0] TEMPLATE_MASK = (TEMPLATE_WORDS * 32)'({TEMPLATE_W{1'b1}});
  localparam int unsigned BOOK_WINDOW_W = $bits(book_read_rsp_t);
  localparam int unsigned IRQ_CAUSES = 4;
  localparam int unsigned CHANNELS = CFG.channels;
  localparam int unsigned CFG_ADDR_W = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // REGISTER STATE
  logic                             ctrl_accept;
  logic         [   IRQ_CAUSES-1:0] irq_status;
  logic         [   IRQ_CAUSES-1:0] irq_enable;
  logic         [  HOST_ADDR_W-1:0] table_addr;
  logic         [  HOST_DATA_W-1:0] table_data;
  logic                             table_busy;
  host_status_e                     table_status;
  logic         [BOOK_WINDOW_W-1:0] book_window;
  logic         [             31:0] time_high_latch;
  logic         [             31:0] stat_high_latch;
  logic                             init_done_q;
  logic         [   TEMPLATE_W-1:0] tmpl_bits       [MAX_TEMPLATES];
  logic                             cfg_write_busy;


  for (genvar index = 0; index < MAX_TEMPLATES; index++) begin : g_tmpl_out
    assign templates[index] = template_t'(tmpl_bits[index]);
  end

  // TABLE COMMAND STATE
  typedef enum logic [2:0] {
    TARGET_NONE,
    TARGET_CHAN,
    TARGET_FLD,
    TARGET_SYM,
    TARGET_BOOK
  } target_e;

  target_e                        target;
  target_e                        command_target;
  logic                           book_addr_outside;  // registered compare of table_addr
  logic                           table_refused;  // an unknown or outside command just finished
  logic                           request_pending;
  logic                           table_done_any;
  logic                           table_result_is_read;
  logic         [HOST_DATA_W-1:0] table_result_data;
  host_status_e                   table_result_status;
  host_op_e                       table_op;

  // ADDRESS DECODE
  typedef enum logic [3:0] {
    SPACE_NONE,
    SPACE_GLOBAL,
    SPACE_TABLE,
    SPACE_WINDOW,
    SPACE_CHAN,
    SPACE_TMPL,
    SPACE_STAT
  } space_e;

  // A range is matched as its aligned block of the next power of two and an offset inside it,
  // because a compare of the whole address against both ends costs two subtractors.
  function automatic logic in_range(input logic [AXIL_ADDR_W-1:0] address,
                                    input logic [AXIL_ADDR_W-1:0] base, input int unsigned size);
    int unsigned span;
    span = $clog2(size);
    return (address >> span) == (base >> span) &&
        (address & AXIL_ADDR_W'((1 << span) - 1)) < AXIL_ADDR_W'(size);
  endfunction

  function automatic space_e decode(input logic [AXIL_ADDR_W-1:0] address);
    // Arms that leave the function by return are not counted by Verilator 5.052.
    // verilator coverage_off
    if (address[1:0] != 2'b00) return SPACE_NONE;
    if (in_range(address, STAT_BASE, 8 * STAT_COUNTERS)) return SPACE_STAT;
    if (in_range(address, TMPL_BASE, TMPL_STRIDE * MAX_TEMPLATES)) begin
      return (address[5:2] < 4'(TEMPLATE_WORDS)) ? SPACE_TMPL : SPACE_NONE;
    end
    if (in_range(address, CHAN_BASE, CHAN_STRIDE * CFG.channels)) return SPACE_CHAN;
    if (in_range(address, BOOK_WINDOW_BASE, 4 * BOOK_WINDOW_WORDS)) return SPACE_WINDOW;
    if (in_range(address, REG_TABLE_ADDR, 32'(REG_TABLE_STATUS - REG_TABLE_ADDR) + 4)) begin
      return SPACE_TABLE;
    end
    if (in_range(address, REG_ID, 32'(REG_TIME_HI - REG_ID) + 4)) return SPACE_GLOBAL;
    // verilator coverage_on
    return SPACE_NONE;
  endfunction

  // Register offsets are taken from address bits 4:2 once the space is known, and channel,
  // template and counter numbers from the bits above them
  localparam int unsigned GLOBAL_SPAN = 32'(REG_TIME_HI - REG_ID) + 4;
  localparam int unsigned TABLE_SPAN = 32'(REG_TABLE_STATUS - REG_TABLE_ADDR) + 4;

  if (GLOBAL_SPAN > 32 || REG_ID % 32 != 0 || TABLE_SPAN > 32 || REG_TABLE_ADDR % 32 != 0)
  begin : g_register_blocks
    $error("hfh_csr: a register block does not fit bits 4:2");
  end
  if (32'(CHAN_BASE) % (CHAN_STRIDE * MAX_CHANNELS) != 0 ||
      32'(TMPL_BASE) % (TMPL_STRIDE * MAX_TEMPLATES) != 0 || 32'(STAT_BASE) % (8 << STAT_ID_W) != 0)
  begin : g_array_blocks
    $error("hfh_csr: a register array is not aligned to its whole size");
  end

  function automatic logic [31:0] merge_bytes(input logic [31:0] old, input logic [31:0] data,
                                              input logic [3:0] strobe);
    logic [31:0] result;
    for (int lane = 0; lane < 4; lane++) begin
      result[lane*8+:8] = strobe[lane] ? data[lane*8+:8] : old[lane*8+:8];
    end
    return result;
  endfunction

  // PORT OPENING
  // Both AXI4-Lite channels open at the first edge after reset, so with the two-stage reset
  // synchronizer ahead of the block a transfer is taken from the third cycle after rst_n rises.
  logic axil_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axil_open <= 1'b0;
    end else begin
      axil_open <= 1'b1;
    end
  end

  // WRITE CHANNEL
  // Address and data are taken together, and the response is held until accepted.
  logic                       write_fire;
  logic     [AXIL_ADDR_W-1:0] write_addr;
  space_e                     write_space;
  logic     [ CFG_ADDR_W-1:0] write_channel;
  logic     [     TMPL_W-1:0] write_template;
  logic     [            2:0] write_word;
  logic     [            2:0] write_chan_word;
  logic     [           31:0] chan_word_old;
  logic     [           31:0] chan_word_new;
  logic                       command_start;
  host_op_e                   command_op;

  assign write_fire = axil_open && s_axil_awvalid && s_axil_wvalid && !s_axil_bvalid && !cfg_write_busy;
  assign s_axil_awready = write_fire;
  assign s_axil_wready = write_fire;
  assign write_addr = s_axil_awaddr;
  assign write_space = decode(write_addr);

  // ACCEPT
  // The enable crosses into every receive clock, so it leaves a register of this clock. The
  // register takes the next value of the control bit, so a write reaches it in the same cycle.
  logic global_write;
  logic ctrl_accept_next;

  assign global_write = write_fire && write_space == SPACE_GLOBAL;
  assign ctrl_accept_next = (global_write && write_word == REG_CTRL[4:2] && s_axil_wstrb[0]) ?
      s_axil_wdata[0] : ctrl_accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept <= 1'b0;
    end else begin
      accept <= ctrl_accept_next && init_done;
    end
  end

  assign write_channel = CFG_ADDR_W'(write_addr >> $clog2(CHAN_STRIDE));
  assign write_template = TMPL_W'(write_addr >> $clog2(TMPL_STRIDE));
  assign write_word = write_addr[4:2];
  assign write_chan_word = write_addr[4:2];
  assign command_op = host_op_e'(s_axil_wdata[3:0]);
  assign command_start = write_fire && write_space == SPACE_TABLE &&
      write_word == REG_TABLE_CMD[4:2] && s_axil_wstrb[0] && !table_busy;

  function automatic logic [31:0] chan_word(input chan_cfg_t config_value, input logic [2:0] word);
    logic [31:0] value;
    value = '0;
    unique case (word)
      3'd0: begin
        value[CHAN_CFG_ENABLE]           = config_value.enable;
        value[CHAN_CFG_MODE+:2]          = config_value.arb_mode;
        value[CHAN_CFG_TEMPLATE+:TMPL_W] = config_value.template_id;
        value[CHAN_CFG_VENUE+:VENUE_W]   = config_value.venue;
        value[CHAN_CFG_KEY]              = config_value.key_kind;
        value[CHAN_CFG_REPLAY]           = config_value.replay_on;
        value[CHAN_CFG_EVERY]            = config_value.every_change;
      end
      3'd1: value = {config_value.ahead_cap, config_value.wait_window};
      3'd2: value = config_value.recovery_timeout;
      default: value = '0;
    endcase
    return value;
  endfunction

  function automatic chan_cfg_t chan_update(input chan_cfg_t config_value, input logic [2:0] word,
                                            input logic [31:0] value);
    chan_cfg_t result;
    result = config_value;
    unique case (word)
      3'd0: begin
        result.enable       = value[CHAN_CFG_ENABLE];
        result.arb_mode     = arb_mode_e'(value[CHAN_CFG_MODE+:2]);
        result.template_id  = value[CHAN_CFG_TEMPLATE+:TMPL_W];
        result.venue        = value[CHAN_CFG_VENUE+:VENUE_W];
        result.key_kind     = key_kind_e'(value[CHAN_CFG_KEY]);
        result.replay_on    = value[CHAN_CFG_REPLAY];
        result.every_change = value[CHAN_CFG_EVERY];
      end
      3'd1: begin
        result.wait_window = value[15:0];
        result.ahead_cap   = value[31:16];
      end
      3'd2: result.recovery_timeout = value;
      default: ;
    endcase
    return result;
  endfunction

  // CHANNEL CONFIGURATION AND TEMPLATES
  // The host copy of every channel word sits in one RAM. A write of a channel word reads the
  // channel, merges the word and writes it back, and the whole new word is broadcast to the
  // units. After reset every channel is written and broadcast with its reset value. Templates
  // are written the same way through a register file of one template a row, and the whole new
  // template is broadcast.
  typedef enum logic [1:0] {
    CFG_WRITE_IDLE,
    CFG_WRITE_READ,
    CFG_WRITE_MERGE
  } cfg_write_e;

  cfg_write_e                  cfg_write_state;
  logic       [CFG_ADDR_W-1:0] cfg_write_channel;
  logic       [           2:0] cfg_write_word;
  logic       [          31:0] cfg_write_data;
  logic       [           3:0] cfg_write_strobe;
  logic                        cfg_write_tmpl;  // a template word rather than a channel word
  logic       [    TMPL_W-1:0] cfg_write_template;
  logic                        tmpl_walking;
  logic       [    TMPL_W-1:0] tmpl_walk_row;
  logic                        walking;
  logic                        tmpl_read_issue;
  logic       [    TMPL_W-1:0] tmpl_read_row;
  logic       [           2:0] tmpl_read_word;
  logic                        tmpl_read_answer;  // a host read of a template word answers
  logic                        tmpl_ram_write;
  logic       [    TMPL_W-1:0] tmpl_ram_write_row;
  logic       [TEMPLATE_W-1:0] tmpl_ram_wdata;
  logic                        tmpl_ram_read;
  logic       [    TMPL_W-1:0] tmpl_ram_read_row;
  logic       [TEMPLATE_W-1:0] tmpl_ram_rdata;
  logic       [           2:0] tmpl_pick;
  logic       [          31:0] tmpl_old_word;
  logic       [          31:0] tmpl_merged;
  logic       [TEMPLATE_W-1:0] tmpl_new;
  chan_cfg_t                   cfg_merged;
  logic                        cfg_walking;
  logic       [CFG_ADDR_W-1:0] cfg_walk_channel;
  logic                        cfg_read_issue;
  logic       [CFG_ADDR_W-1:0] cfg_read_channel;
  logic       [           2:0] cfg_read_word;
  logic                        cfg_read_answer;  // a host read of a channel word answers
  logic       [           2:0] cfg_pick;
  logic                        cfg_ram_enable;
  logic                        cfg_ram_write;
  logic       [CFG_ADDR_W-1:0] cfg_ram_addr;
  chan_cfg_t                   cfg_ram_wdata;
  chan_cfg_t                   cfg_ram_rdata;

  assign cfg_write_busy = cfg_write_state != CFG_WRITE_IDLE;
  assign cfg_pick = cfg_read_answer ? cfg_read_word : cfg_write_word;
  assign chan_word_old = chan_word(cfg_ram_rdata, cfg_pick);
  assign chan_word_new = merge_bytes(chan_word_old, cfg_write_data, cfg_write_strobe);
  assign cfg_merged = chan_update(cfg_ram_rdata, cfg_write_word, chan_word_new);
  assign walking = cfg_walking || tmpl_walking;

  // Template words
  // One word of a read row is picked for a host read in its answer cycle, and for a write in its
  // merge cycle. Reserved bits above the template vector are never stored, so they read zero.
  logic [TEMPLATE_WORDS-1:0][31:0] tmpl_words;

  assign tmpl_words = (TEMPLATE_WORDS * 32)'(tmpl_ram_rdata);
  assign tmpl_pick = tmpl_read_answer ? tmpl_read_word : cfg_write_word;
  assign tmpl_old_word = tmpl_words[tmpl_pick];
  assign tmpl_merged = merge_bytes(
      tmpl_old_word, cfg_write_data, cfg_write_strobe
  ) & TEMPLATE_MASK[cfg_write_word*32+:32];

  always_comb begin
    for (int bit_index = 0; bit_index < int'(TEMPLATE_W); bit_index++) begin
      tmpl_new[bit_index] = (bit_index / 32 == int'(cfg_write_word)) ?
          tmpl_merged[bit_index%32] : tmpl_ram_rdata[bit_index];
    end
  end

  // The walk, then the write, then a read own the RAM port in that order. The write data is the
  // merged word outside the walk, because the RAM ignores it in a read.
  assign cfg_ram_wdata = cfg_walking ? '0 : cfg_merged;

  always_comb begin
    cfg_ram_enable = 1'b0;
    cfg_ram_write  = 1'b0;
    cfg_ram_addr   = '0;
    if (cfg_walking) begin
      cfg_ram_enable = 1'b1;
      cfg_ram_write  = 1'b1;
      cfg_ram_addr   = cfg_walk_channel;
    end else if (cfg_write_state == CFG_WRITE_READ && !cfg_write_tmpl) begin
      cfg_ram_enable = !walking;
      cfg_ram_addr   = cfg_write_channel;
    end else if (cfg_write_state == CFG_WRITE_MERGE && !cfg_write_tmpl) begin
      cfg_ram_enable = 1'b1;
      cfg_ram_write  = 1'b1;
      cfg_ram_addr   = cfg_write_channel;
    end else if (cfg_read_issue) begin
      cfg_ram_enable = 1'b1;
      cfg_ram_addr   = cfg_read_channel;
    end
  end

  hfh_ram_sp #(
      .DEPTH(CHANNELS),
      .WIDTH($bits(chan_cfg_t))
  ) u_chan_cfg (
      .clk   (clk),
      .enable(cfg_ram_enable),
      .write (cfg_ram_write),
      .addr  (cfg_ram_addr),
      .wdata (cfg_ram_wdata),
      .rdata (cfg_ram_rdata)
  );

  // The register file is written from the broadcast, the cycle after the merge
  assign tmpl_ram_write = tmpl_wr_valid;
  assign tmpl_ram_write_row = tmpl_wr.id;
  assign tmpl_ram_wdata = tmpl_wr.tmpl;
  assign tmpl_ram_read = (cfg_write_state == CFG_WRITE_READ && cfg_write_tmpl && !walking) ||
      tmpl_read_issue;
  assign tmpl_ram_read_row = tmpl_read_issue ? tmpl_read_row : cfg_write_template;

  hfh_ram_rf #(
      .DEPTH(MAX_TEMPLATES),
      .WIDTH(TEMPLATE_W)
  ) u_templates (
      .write_clk (clk),
      .write     (tmpl_ram_write),
      .write_addr(tmpl_ram_write_row),
      .wdata     (tmpl_ram_wdata),
      .read_clk  (clk),
      .read      (tmpl_ram_read),
      .read_addr (tmpl_ram_read_row),
      .rdata     (tmpl_ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_walking        <= 1'b1;
      cfg_walk_channel   <= '0;
      chan_cfg_done      <= 1'b0;
      cfg_write_state    <= CFG_WRITE_IDLE;
      cfg_write_channel  <= '0;
      cfg_write_word     <= '0;
      cfg_write_data     <= '0;
      cfg_write_strobe   <= '0;
      cfg_write_tmpl     <= 1'b0;
      cfg_write_template <= '0;
      tmpl_walking       <= 1'b1;
      tmpl_walk_row      <= '0;
      chan_cfg_wr_valid  <= 1'b0;
      chan_cfg_wr        <= '0;
    end else begin
      chan_cfg_wr_valid <= 1'b0;
      chan_cfg_done     <= !walking;
      if (tmpl_walking) begin
        tmpl_walk_row <= tmpl_walk_row + 1'b1;
        if (tmpl_walk_row == TMPL_W'(MAX_TEMPLATES - 1)) begin
          tmpl_walking <= 1'b0;
        end
      end
      if (cfg_walking || (cfg_write_state == CFG_WRITE_MERGE && !cfg_write_tmpl)) begin
        chan_cfg_wr_valid <= 1'b1;
        chan_cfg_wr <= '{
            channel: cfg_walking ? chan_t'(cfg_walk_channel) : chan_t'(cfg_write_channel),
            cfg: cfg_ram_wdata
        };
      end
      if (cfg_walking) begin
        cfg_walk_channel <= cfg_walk_channel + 1'b1;
        if (cfg_walk_channel == CFG_ADDR_W'(CHANNELS - 1)) begin
          cfg_walking <= 1'b0;
        end
      end
      unique case (cfg_write_state)
        CFG_WRITE_IDLE: begin
          if (write_fire && write_space == SPACE_CHAN && write_chan_word < 3'd3) begin
            cfg_write_state   <= CFG_WRITE_READ;
            cfg_write_tmpl    <= 1'b0;
            cfg_write_channel <= write_channel;
            cfg_write_word    <= write_chan_word;
            cfg_write_data    <= s_axil_wdata;
            cfg_write_strobe  <= s_axil_wstrb;
          end else if (write_fire && write_space == SPACE_TMPL) begin
            cfg_write_state    <= CFG_WRITE_READ;
            cfg_write_tmpl     <= 1'b1;
            cfg_write_template <= write_template;
            cfg_write_word     <= write_word;
            cfg_write_data     <= s_axil_wdata;
            cfg_write_strobe   <= s_axil_wstrb;
          end
        end
        CFG_WRITE_READ: begin
          if (!walking) begin
            cfg_write_state <= CFG_WRITE_MERGE;
          end
        end
        CFG_WRITE_MERGE: cfg_write_state <= CFG_WRITE_IDLE;
        // Unreachable, because cfg_write_state is reset and takes named states only.
        // verilator coverage_off
        default: cfg_write_state <= CFG_WRITE_IDLE;
        // verilator coverage_on
      endcase
    end
  end

  // TEMPLATE BROADCAST
  // The walk after reset sends every template's reset value, and the template half of the
  // broadcast is still zero from reset then, because no host write is taken during the walk.
  // A host write sends the merged template with its write response.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmpl_wr_valid <= 1'b0;
      tmpl_wr       <= '0;
    end else begin
      tmpl_wr_valid <= 1'b0;
      if (tmpl_walking) begin
        tmpl_wr_valid <= 1'b1;
        tmpl_wr.id    <= tmpl_walk_row;
      end else if (cfg_write_state == CFG_WRITE_MERGE && cfg_write_tmpl) begin
        tmpl_wr_valid <= 1'b1;
        tmpl_wr       <= '{id: cfg_write_template, tmpl: template_t'(tmpl_new)};
      end
    end
  end

  // Template outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < int'(MAX_TEMPLATES); index++) begin
        tmpl_bits[index] <= '0;
      end
    end else if (cfg_write_state == CFG_WRITE_MERGE && cfg_write_tmpl) begin
      tmpl_bits[cfg_write_template] <= tmpl_new;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= RESP_OKAY;
      ctrl_accept   <= 1'b1;
      irq_enable    <= '0;
      table_addr    <= '0;
      table_data    <= '0;
    end else begin
      if (s_axil_bvalid && s_axil_bready) begin
        s_axil_bvalid <= 1'b0;
      end
      if (cfg_write_state == CFG_WRITE_MERGE) begin
        s_axil_bvalid <= 1'b1;
        s_axil_bresp  <= RESP_OKAY;
      end
      if (write_fire) begin
        // Channel and template words answer once they have been merged
        s_axil_bvalid <= !((write_space == SPACE_CHAN && write_chan_word < 3'd3) ||
                           write_space == SPACE_TMPL);
        s_axil_bresp <= RESP_OKAY;
        unique case (write_space)
          SPACE_GLOBAL: begin
            if (write_word == REG_CTRL[4:2]) begin
              ctrl_accept <= s_axil_wstrb[0] ? s_axil_wdata[0] : ctrl_accept;
            end else if (write_word == REG_IRQ_ENABLE[4:2]) begin
              irq_enable <= s_axil_wstrb[0] ? s_axil_wdata[IRQ_CAUSES-1:0] : irq_enable;
            end else if (write_word != REG_IRQ_STATUS[4:2]) begin
              s_axil_bresp <= RESP_SLVERR;
            end
          end
          SPACE_TABLE: begin
            if (table_busy && write_word != REG_TABLE_STATUS[4:2]) begin
              s_axil_bresp <= RESP_SLVERR;
            end else if (write_word == REG_TABLE_ADDR[4:2]) begin
              table_addr <= HOST_ADDR_W'(merge_bytes(32'(table_addr), s_axil_wdata, s_axil_wstrb));
            end else if (write_word == REG_TABLE_DATA0[4:2]) begin
              table_data[31:0] <= merge_bytes(table_data[31:0], s_axil_wdata, s_axil_wstrb);
            end else if (write_word == REG_TABLE_DATA1[4:2]) begin
              table_data[63:32] <= merge_bytes(table_data[63:32], s_axil_wdata, s_axil_wstrb);
            end else if (write_word == REG_TABLE_DATA2[4:2]) begin
              table_data[95:64] <= merge_bytes(table_data[95:64], s_axil_wdata, s_axil_wstrb);
            end else if (write_word == REG_TABLE_CMD[4:2]) begin
              if (!command_start) begin
                s_axil_bresp <= RESP_SLVERR;
              end
            end else begin
              s_axil_bresp <= RESP_SLVERR;
            end
          end
          SPACE_CHAN: begin
            if (write_chan_word >= 3'd3) begin
              s_axil_bresp <= RESP_SLVERR;
            end
          end
          SPACE_TMPL: ;
          default: s_axil_bresp <= RESP_SLVERR;
        endcase
      end
      if (table_done_any && table_result_is_read) begin
        table_data <= table_result_data;
      end
    end
  end

  // TABLE COMMANDS
  // One command runs at a time; the owning unit applies it in its own spare cycles.

  function automatic target_e route(input host_op_e op);
    // Arms that leave the function by return are not counted by Verilator 5.052.
    // verilator coverage_off
    unique case (op)
      HOST_MATCH_INSERT, HOST_MATCH_DELETE, HOST_MATCH_READ: return TARGET_CHAN;
      HOST_TYPE_WRITE, HOST_TYPE_READ: return TARGET_FLD;
      HOST_MAP_WRITE, HOST_MAP_READ, HOST_TICKER_INSERT, HOST_TICKER_DELETE: return TARGET_SYM;
      HOST_BOOK_READ: return TARGET_BOOK;
      default: return TARGET_NONE;
    endcase
    // verilator coverage_on
  endfunction

  assign host_req.op = table_op;
  assign host_req.addr = table_addr;
  assign host_req.data = table_data;

  // Each target has a valid register of its own, set with the command and cleared when taken
  assign request_pending = chan_host_valid || fld_host_valid || sym_host_valid || book_read_valid;

  assign book_read_req.instrument = INST_W'(table_addr);
  assign book_read_req.venue = table_addr[INST_W+:VENUE_W];
  assign book_read_req.consolidated = table_addr[INST_W+VENUE_W];

  // BUILD RANGE
  // The book read range is compared a cycle ahead of the command. table_addr cannot change in
  // the cycle before a command write, because every table write holds bvalid for that cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      book_addr_outside <= 1'b0;
    end else begin
      book_addr_outside <= (32'(book_read_req.instrument) >= CFG.instruments) ||
          (32'(book_read_req.venue) >= CFG.venues);
    end
  end

  always_comb begin
    command_target = route(command_op);
    if (command_target == TARGET_BOOK && book_addr_outside) begin
      command_target = TARGET_NONE;
    end
  end

  always_comb begin
    table_done_any = 1'b0;
    table_result_status = HOST_OK;
    // Match inserts and deletes answer with the slot they used
    table_result_is_read = (table_op == HOST_MATCH_READ) || (table_op == HOST_TYPE_READ)
        || (table_op == HOST_MAP_READ) || (table_op == HOST_MATCH_INSERT)
        || (table_op == HOST_MATCH_DELETE);
    // Data is kept only from the three table units, so the last of them needs no target check
    table_result_data = (target == TARGET_CHAN) ? chan_host_rsp.data :
        (target == TARGET_FLD) ? fld_host_rsp.data : sym_host_rsp.data;
    unique case (target)
      TARGET_CHAN: begin
        table_done_any      = chan_host_done;
        table_result_status = chan_host_rsp.status;
      end
      TARGET_FLD: begin
        table_done_any      = fld_host_done;
        table_result_status = fld_host_rsp.status;
      end
      TARGET_SYM: begin
        table_done_any      = sym_host_done;
        table_result_status = sym_host_rsp.status;
      end
      TARGET_BOOK: table_done_any = book_read_done;
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target          <= TARGET_NONE;
      chan_host_valid <= 1'b0;
      fld_host_valid  <= 1'b0;
      sym_host_valid  <= 1'b0;
      book_read_valid <= 1'b0;
      table_busy      <= 1'b0;
      table_status    <= HOST_OK;
      table_op        <= host_op_e'(4'd0);
      table_refused   <= 1'b0;
      book_window     <= '0;
    end else begin
      table_refused <= command_start && (command_target == TARGET_NONE);
      if (command_start) begin
        table_op        <= command_op;
        target          <= command_target;
        table_busy      <= (command_target != TARGET_NONE);
        chan_host_valid <= (command_target == TARGET_CHAN);
        fld_host_valid  <= (command_target == TARGET_FLD);
        sym_host_valid  <= (command_target == TARGET_SYM);
        book_read_valid <= (command_target == TARGET_BOOK);
        table_status    <= (command_target == TARGET_NONE) ? HOST_ERROR : HOST_OK;
      end
      if ((chan_host_valid && chan_host_ready) || (fld_host_valid && fld_host_ready)
          || (sym_host_valid && sym_host_ready) || (book_read_valid && book_read_ready)) begin
        chan_host_valid <= 1'b0;
        fld_host_valid  <= 1'b0;
        sym_host_valid  <= 1'b0;
        book_read_valid <= 1'b0;
      end
      if (table_busy && table_done_any) begin
        table_busy   <= 1'b0;
        table_status <= table_result_status;
        target       <= TARGET_NONE;
        if (target == TARGET_BOOK) begin
          book_window <= book_read_rsp;
        end
      end
    end
  end

  // STATISTICS
  logic                 stat_read_valid;
  logic                 stat_read_ready;
  logic [STAT_ID_W-1:0] stat_read_id;
  logic                 stat_read_done;
  logic [         63:0] stat_read_data;
  logic                 stat_clearing;

  hfh_csr_stats #(
      .SOURCES  (STAT_SOURCES),
      .CHANNELS (CFG.channels),
      .BANK_MAP (STAT_BANK_MAP),
      .FIXED_MAP(STAT_FIXED_MAP),
      .DEEP     (STAT_DEEP),
      .NO_QUEUE (STAT_NO_QUEUE)
  ) u_stats (
      .clk       (clk),
      .rst_n     (rst_n),
      .increments(stat_inc),
      .read_valid(stat_read_valid),
      .read_ready(stat_read_ready),
      .read_id   (stat_read_id),
      .read_done (stat_read_done),
      .read_data (stat_read_data),
      .clearing  (stat_clearing)
  );

  // READ CHANNEL
  // A read of a counter waits for the statistics engine; every other read answers the next cycle.
  typedef enum logic [3:0] {
    READ_IDLE,
    READ_STAT,
    READ_RESPOND,
    READ_CHAN,          // channel state asked of hfh_arb
    READ_CHAN_RESPOND,
    READ_CFG,           // channel word from the configuration RAM
    READ_CFG_RESPOND,
    READ_TMPL,          // template word from its register file
    READ_TMPL_RESPOND
  } read_state_e;

  logic chan_read_live;  // the read is of CHAN_NEXT_LO or CHAN_STATE
  logic chan_read_cfg;  // the read is of CHAN_CFG, CHAN_WINDOW or CHAN_RECOVERY
  logic chan_read_state;  // CHAN_STATE rather than CHAN_NEXT_LO
  logic [31:0] chan_next_latch;
  logic [31:0] chan_state_word;

  read_state_e read_state;
  logic [AXIL_ADDR_W-1:0] read_addr;
  space_e read_space;
  logic [31:0] read_value;
  logic read_error;
  logic [CHAN_W-1:0] read_channel;
  logic [TMPL_W-1:0] read_template;
  logic [2:0] read_word;

  logic [BOOK_WINDOW_WORDS-1:0][31:0] window_words;

  assign window_words   = (BOOK_WINDOW_WORDS * 32)'(book_window);
  assign s_axil_arready = axil_open && (read_state == READ_IDLE) && !s_axil_rvalid;
  assign read_addr      = s_axil_araddr;
  assign read_space     = decode(read_addr);
  assign read_channel   = CHAN_W'(read_addr >> $clog2(CHAN_STRIDE));
  assign read_template  = TMPL_W'(read_addr >> $clog2(TMPL_STRIDE));
  assign read_word      = read_addr[4:2];

  always_comb begin
    read_value = '0;
    read_error = 1'b0;
    unique case (read_space)
      SPACE_GLOBAL: begin
        unique case (read_word)
          REG_ID[4:2]:         read_value = HFH_ID;
          REG_VERSION[4:2]:    read_value = HFH_VERSION;
          REG_CTRL[4:2]:       read_value = 32'(ctrl_accept);
          REG_STATUS[4:2]:     read_value = {29'd0, stat_clearing, table_busy, init_done};
          REG_IRQ_STATUS[4:2]: read_value = 32'(irq_status);
          REG_IRQ_ENABLE[4:2]: read_value = 32'(irq_enable);
          REG_TIME_LO[4:2]:    read_value = ptp_time[31:0];
          default:             read_value = time_high_latch;  // REG_TIME_HI
        endcase
      end
      SPACE_TABLE: begin
        unique case (read_word)
          REG_TABLE_ADDR[4:2]:  read_value = 32'(table_addr);
          REG_TABLE_DATA0[4:2]: read_value = table_data[31:0];
          REG_TABLE_DATA1[4:2]: read_value = table_data[63:32];
          REG_TABLE_DATA2[4:2]: read_value = table_data[95:64];
          REG_TABLE_CMD[4:2]:   read_value = 32'(table_op);
          default:              read_value = {29'd0, table_status, table_busy};  // REG_TABLE_STATUS
        endcase
      end
      SPACE_WINDOW: read_value = window_words[read_addr[5:2]];
      SPACE_CHAN: read_value = (read_addr[4:2] == 3'd5) ? chan_next_latch : '0;
      default: read_error = 1'b1;
    endcase
  end

  assign stat_read_valid = (read_state == READ_STAT);

  // CHANNEL STATE
  // CHAN_NEXT_LO and CHAN_STATE wait for an operation of the decision engine on the channel.
  assign chan_read_live  = (read_space == SPACE_CHAN) &&
      (read_addr[4:2] == 3'd4 || read_addr[4:2] == 3'd6);
  assign chan_read_valid = (read_state == READ_CHAN);
  assign chan_read_cfg = (read_space == SPACE_CHAN) && (read_addr[4:2] < 3'd3);
  assign cfg_read_issue  = (read_state == READ_CFG) && !walking &&
      (cfg_write_state == CFG_WRITE_IDLE);
  assign tmpl_read_answer = read_state == READ_TMPL_RESPOND;
  assign cfg_read_answer = read_state == READ_CFG_RESPOND;
  assign tmpl_read_issue = (read_state == READ_TMPL) && !walking && !tmpl_wr_valid &&
      (cfg_write_state == CFG_WRITE_IDLE);

  always_comb begin
    chan_state_word = '0;
    chan_state_word[5:0] = {
      chan_read_rsp.hole,
      chan_read_rsp.started,
      chan_flags[3][chan_read_channel],
      chan_flags[2][chan_read_channel],
      chan_flags[1][chan_read_channel],
      chan_flags[0][chan_read_channel]
    };
    chan_state_word[6] = chan_flags[4][chan_read_channel];
    chan_state_word[7] = chan_flags[5][chan_read_channel];
    chan_state_word[15:8] = chan_read_rsp.ahead_pages;
    chan_state_word[23:16] = chan_read_rsp.buffer_pages;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_state        <= READ_IDLE;
      s_axil_rvalid     <= 1'b0;
      s_axil_rdata      <= '0;
      s_axil_rresp      <= RESP_OKAY;
      time_high_latch   <= '0;
      stat_high_latch   <= '0;
      chan_next_latch   <= '0;
      chan_read_channel <= '0;
      chan_read_state   <= 1'b0;
      cfg_read_channel  <= '0;
      cfg_read_word     <= '0;
      stat_read_id      <= '0;
      tmpl_read_row     <= '0;
      tmpl_read_word    <= '0;
    end else begin
      if (s_axil_rvalid && s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end
      unique case (read_state)
        READ_IDLE: begin
          if (s_axil_arvalid && s_axil_arready) begin
            if (read_space == SPACE_STAT) begin
              if (read_addr[2]) begin
                s_axil_rvalid <= 1'b1;
                s_axil_rdata  <= stat_high_latch;
                s_axil_rresp  <= RESP_OKAY;
              end else begin
                read_state   <= READ_STAT;
                stat_read_id <= STAT_ID_W'(read_addr >> 3);
              end
            end else if (chan_read_live) begin
              read_state        <= READ_CHAN;
              chan_read_channel <= chan_t'(read_channel);
              chan_read_state   <= read_addr[3];
            end else if (chan_read_cfg) begin
              read_state       <= READ_CFG;
              cfg_read_channel <= CFG_ADDR_W'(read_channel);
              cfg_read_word    <= read_addr[4:2];
            end else if (read_space == SPACE_TMPL) begin
              read_state     <= READ_TMPL;
              tmpl_read_row  <= read_template;
              tmpl_read_word <= read_word;
            end else begin
              s_axil_rvalid <= 1'b1;
              s_axil_rdata  <= read_value;
              s_axil_rresp  <= read_error ? RESP_SLVERR : RESP_OKAY;
              if (read_space == SPACE_GLOBAL && read_word == REG_TIME_LO[4:2]) begin
                time_high_latch <= ptp_time[63:32];
              end
            end
          end
        end
        READ_STAT: begin
          if (stat_read_ready) begin
            read_state <= READ_RESPOND;
          end
        end
        READ_CHAN: begin
          if (chan_read_ready) begin
            read_state <= READ_CHAN_RESPOND;
          end
        end
        READ_CFG: begin
          if (cfg_read_issue) begin
            read_state <= READ_CFG_RESPOND;
          end
        end
        READ_TMPL: begin
          if (tmpl_read_issue) begin
            read_state <= READ_TMPL_RESPOND;
          end
        end
        READ_TMPL_RESPOND: begin
          read_state    <= READ_IDLE;
          s_axil_rvalid <= 1'b1;
          s_axil_rdata  <= tmpl_old_word;
          s_axil_rresp  <= RESP_OKAY;
        end
        READ_CFG_RESPOND: begin
          read_state    <= READ_IDLE;
          s_axil_rvalid <= 1'b1;
          s_axil_rdata  <= chan_word_old;
          s_axil_rresp  <= RESP_OKAY;
        end
        READ_CHAN_RESPOND: begin
          if (chan_read_done) begin
            read_state    <= READ_IDLE;
            s_axil_rvalid <= 1'b1;
            s_axil_rdata  <= chan_read_state ? chan_state_word : chan_read_rsp.next[31:0];
            s_axil_rresp  <= RESP_OKAY;
            if (!chan_read_state) begin
              chan_next_latch <= chan_read_rsp.next[63:32];
            end
          end
        end
        READ_RESPOND: begin
          if (stat_read_done) begin
            read_state      <= READ_IDLE;
            s_axil_rvalid   <= 1'b1;
            s_axil_rdata    <= stat_read_data[31:0];
            s_axil_rresp    <= RESP_OKAY;
            stat_high_latch <= stat_read_data[63:32];
          end
        end
        // Unreachable, because read_state is reset and takes named states only.
        // verilator coverage_off
        default: read_state <= READ_IDLE;
        // verilator coverage_on
      endcase
    end
  end

  // INTERRUPT
  logic [IRQ_CAUSES-1:0] irq_set;
  logic [IRQ_CAUSES-1:0] irq_clear;
  logic                  drop_seen;

  always_comb begin
    drop_seen = 1'b0;
    for (int source = 0; source < int'(STAT_SOURCES); source++) begin
      drop_seen = drop_seen || (stat_is_drop[source] && stat_inc[source].valid);
    end
  end

  assign irq_set[IRQ_EVENT] = event_pending;
  assign irq_set[IRQ_TABLE_DONE] = (table_busy && table_done_any) || table_refused;
  assign irq_set[IRQ_INIT_DONE] = init_done && !init_done_q;
  assign irq_set[IRQ_DROP] = drop_seen;
  assign irq_clear = (global_write && write_word == REG_IRQ_STATUS[4:2] && s_axil_wstrb[0]) ?
      s_axil_wdata[IRQ_CAUSES-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status  <= '0;
      init_done_q <= 1'b0;
      irq         <= 1'b0;
    end else begin
      init_done_q <= init_done;
      irq_status  <= (irq_status & ~irq_clear) | irq_set;
      irq         <= |(irq_status & irq_enable);
    end
  end

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid
                   && $stable(
      s_axil_bresp
  ))
  else $error("hfh_csr: write response dropped");
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid
                   && $stable(
      s_axil_rdata
  ))
  else $error("hfh_csr: read data changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {chan_host_valid, fld_host_valid, sym_host_valid, book_read_valid}
  ))
  else $error("hfh_csr: two table targets at once");
  assert property (@(posedge clk) disable iff (!rst_n) request_pending |-> table_busy)
  else $error("hfh_csr: request outside a command");
  assert property (@(posedge clk) disable iff (!rst_n) command_start |-> $stable(table_addr))
  else $error("hfh_csr: table address changed in the cycle before a command");
`endif

endmodule
