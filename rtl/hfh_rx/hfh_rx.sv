// Receive port crossing from the MAC clock into the core clock.
module hfh_rx #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    parameter type beat_t = hfh_pkg::rx_beat_t,
    parameter int unsigned PORT = 0,
    parameter int unsigned DEPTH = 512,
    localparam int unsigned STAT_LANES = 5
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        rx_clk,
    input  logic                                        rx_rst_n,
    input  logic               [hfh_pkg::RX_DATA_W-1:0] s_axis_tdata,
    input  logic               [hfh_pkg::RX_KEEP_W-1:0] s_axis_tkeep,
    input  logic                                        s_axis_tlast,
    input  logic                                        s_axis_tuser,
    input  logic                                        s_axis_tvalid,
    output logic                                        s_axis_tready,
    input  hfh_pkg::time_t                              time_now,
    input  logic                                        accept_enable,
    output logic                                        beat_valid,
    input  logic                                        beat_ready,
    output beat_t                                       beat,
    output hfh_pkg::stat_inc_t [        STAT_LANES-1:0] stat_inc
);

  import hfh_pkg::*;

  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = INDEX_W + 1;
  localparam int unsigned BANK_WORDS = (DEPTH > 128) ? 128 : DEPTH;  // deepest register file
  localparam int unsigned BANKS = DEPTH / BANK_WORDS;
  localparam int unsigned BANK_W = $clog2(BANK_WORDS);
  localparam int unsigned BANK_SELECT_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned STAMPS = 64;  // frames whose first beat may wait in the FIFO
  localparam int unsigned STAMP_INDEX_W = $clog2(STAMPS);
  localparam int unsigned TALLY_W = STAMP_INDEX_W + 1;
  localparam int unsigned DROP_W = 4;
  localparam int unsigned STAT_PORT = PORT_STAT_BASE + 16 * PORT;

  typedef struct packed {
    logic [RX_DATA_W-1:0] data;
    logic [RX_KEEP_W-1:0] keep;
    logic                 last;
    logic                 fcs_error;
    logic                 overflow;   // entry closes a frame cut by overflow
  } entry_t;

  // What the output shows: nothing since reset, a FIFO word, or a close beat
  typedef enum logic [1:0] {
    SHOWN_NONE,
    SHOWN_DATA,
    SHOWN_CLOSE
  } shown_e;

  function automatic logic [PTR_W-1:0] to_gray(input logic [PTR_W-1:0] value);
    return value ^ (value >> 1);
  endfunction

  function automatic logic [PTR_W-1:0] from_gray(input logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] value;
    value[PTR_W-1] = gray[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) begin
      value[i] = value[i+1] ^ gray[i];
    end
    return value;
  endfunction

  function automatic logic [TALLY_W-1:0] tally_to_gray(input logic [TALLY_W-1:0] value);
    return value ^ (value >> 1);
  endfunction

  function automatic logic [TALLY_W-1:0] tally_from_gray(input logic [TALLY_W-1:0] gray);
    logic [TALLY_W-1:0] value;
    value[TALLY_W-1] = gray[TALLY_W-1];
    for (int i = TALLY_W - 2; i >= 0; i--) begin
      value[i] = value[i+1] ^ gray[i];
    end
    return value;
  endfunction

  function automatic logic [DROP_W-1:0] drop_to_gray(input logic [DROP_W-1:0] value);
    return value ^ (value >> 1);
  endfunction

  function automatic logic [DROP_W-1:0] drop_from_gray(input logic [DROP_W-1:0] gray);
    logic [DROP_W-1:0] value;
    value[DROP_W-1] = gray[DROP_W-1];
    for (int i = DROP_W - 2; i >= 0; i--) begin
      value[i] = value[i+1] ^ gray[i];
    end
    return value;
  endfunction

  if (PORT >= CFG.ports || DEPTH < 8 || (1 << INDEX_W) != DEPTH) begin : g_bad_parameters
    $error("hfh_rx: PORT must name a receive port and DEPTH must be a power of two from 8");
  end

  // RESETS
  // The receive FIFO logic is held while either domain is in reset. The frame tracker sees only
  // the port reset, so after a core reset it still knows whether the MAC is in mid-frame. The
  // write-side counts and their Gray copies take only the core reset, because the core side
  // samples them, and a receive reset clears them later through the flush handshake.
  logic both_rst_n;
  logic rx_port_rst_n;
  logic rx_fifo_rst_n;
  logic rx_count_rst_n;

  assign both_rst_n = rst_n & rx_rst_n;

  hfh_reset_sync u_port_reset (
      .clk      (rx_clk),
      .rst_n_in (rx_rst_n),
      .rst_n_out(rx_port_rst_n)
  );

  hfh_reset_sync u_fifo_reset (
      .clk      (rx_clk),
      .rst_n_in (both_rst_n),
      .rst_n_out(rx_fifo_rst_n)
  );

  hfh_reset_sync u_count_reset (
      .clk      (rx_clk),
      .rst_n_in (rst_n),
      .rst_n_out(rx_count_rst_n)
  );

  // STORAGE
  // The FIFO words sit in two-clock register files, written on rx_clk and read on clk, in banks
  // of 128 words. A word is read only after its write pointer has crossed, so the read never
  // meets the write. The register file output is the output beat itself: it changes only on a
  // read, and a read is made only when the beat shown has been taken.
  entry_t                     write_entry;
  logic                       write_enable;
  logic   [        PTR_W-1:0] write_ptr;
  logic   [        PTR_W-1:0] write_gray;
  logic   [        PTR_W-1:0] read_ptr;
  logic   [        PTR_W-1:0] read_gray;
  logic                       fetch;
  logic   [BANK_SELECT_W-1:0] write_bank;
  logic   [BANK_SELECT_W-1:0] read_bank;
  logic   [        BANKS-1:0] shown_bank;  // one-hot
  entry_t                     bank_word              [BANKS];
  entry_t                     fetched;

  if (BANKS > 1) begin : g_banked
    assign write_bank = write_ptr[INDEX_W-1:BANK_W];
    assign read_bank  = read_ptr[INDEX_W-1:BANK_W];
  end else begin : g_single
    assign write_bank = '0;
    assign read_bank  = '0;
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    hfh_ram_rf #(
        .DEPTH(BANK_WORDS),
        .WIDTH($bits(entry_t))
    ) u_cells (
        .write_clk (rx_clk),
        .write     (write_enable && (write_bank == BANK_SELECT_W'(bank))),
        .write_addr(write_ptr[BANK_W-1:0]),
        .wdata     (write_entry),
        .read_clk  (clk),
        .read      (fetch && (read_bank == BANK_SELECT_W'(bank))),
        .read_addr (read_ptr[BANK_W-1:0]),
        .rdata     (bank_word[bank])
    );
  end

  // The bank select is one-hot, so the read mux is an and-or with no decode per bit
  always_comb begin
    fetched = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      fetched |= bank_word[bank] & {$bits(entry_t) {shown_bank[bank]}};
    end
  end

  // RECEIVE SIDE
  logic               rx_live;  // receive side out of reset with its counts cleared
  logic               rx_open;  // core side seen out of its flush, beats may be taken
  logic               rx_read_rst_n;
  logic               read_live_rx;
  logic               counts_cleared;
  logic               release_pending;
  logic               clear_counts;
  logic               accept_rx;
  logic               mid_frame;
  logic               keeping;
  logic [  PTR_W-1:0] read_gray_rx;
  logic [  PTR_W-1:0] used_rx;
  logic [TALLY_W-1:0] starts_written;
  logic [TALLY_W-1:0] starts_gray;
  logic [TALLY_W-1:0] starts_read_gray;
  logic [TALLY_W-1:0] starts_read_gray_rx;
  logic [TALLY_W-1:0] frames_waiting;
  logic [ DROP_W-1:0] drops_written;
  logic [ DROP_W-1:0] drops_gray;
  logic               fresh;  // no beat taken since the FIFO logic left reset
  logic               orphan;
  logic [ DROP_W-1:0] orphan_tally;
  logic [ DROP_W-1:0] orphan_gray;
  logic               read_rst_n;
  logic               transfer;
  logic               frame_start;
  logic               room_beat;
  logic               room_frame;
  logic               write_data;
  logic               write_close;
  logic               refuse;

  hfh_sync #(
      .WIDTH(1)
  ) u_accept_sync (
      .clk  (rx_clk),
      .rst_n(rx_fifo_rst_n),
      .d    (accept_enable),
      .q    (accept_rx)
  );

  hfh_sync #(
      .WIDTH(1)
  ) u_read_live_sync (
      .clk  (rx_clk),
      .rst_n(rx_count_rst_n),
      .d    (read_rst_n),
      .q    (read_live_rx)
  );

  // The read pointers jump to zero when the core side flushes, so they are sampled only once the
  // port has opened again, long after the jump
  hfh_reset_sync u_read_reset_rx (
      .clk      (rx_clk),
      .rst_n_in (rx_open),
      .rst_n_out(rx_read_rst_n)
  );

  hfh_sync #(
      .WIDTH(PTR_W)
  ) u_read_sync (
      .clk  (rx_clk),
      .rst_n(rx_read_rst_n),
      .d    (read_gray),
      .q    (read_gray_rx)
  );

  hfh_sync #(
      .WIDTH(TALLY_W)
  ) u_starts_read_sync (
      .clk  (rx_clk),
      .rst_n(rx_read_rst_n),
      .d    (starts_read_gray),
      .q    (starts_read_gray_rx)
  );

  assign s_axis_tready = accept_rx && rx_open;
  assign transfer = s_axis_tvalid && s_axis_tready;
  assign frame_start = !mid_frame;
  assign used_rx = write_ptr - from_gray(read_gray_rx);
  assign frames_waiting = starts_written - tally_from_gray(starts_read_gray_rx);

  // One slot is kept back so that a frame cut by overflow can always be closed at once.
  assign room_beat = used_rx < PTR_W'(DEPTH - 1);
  assign room_frame = room_beat && (frames_waiting < TALLY_W'(STAMPS));

  assign write_data = transfer && (frame_start ? room_frame : keeping && (room_beat || s_axis_tlast));
  assign write_close = transfer && !frame_start && keeping && !room_beat && !s_axis_tlast;
  assign refuse = transfer && frame_start && !room_frame;
  assign write_enable = write_data || write_close;

  // The rest of a frame that was in progress at a core reset is dropped and counted once
  assign orphan = transfer && fresh && !frame_start;

  always_comb begin
    write_entry = '0;
    write_entry.last = 1'b1;
    write_entry.overflow = 1'b1;
    if (write_data) begin
      write_entry.data      = s_axis_tdata;
      write_entry.keep      = s_axis_tkeep;
      write_entry.last      = s_axis_tlast;
      write_entry.fcs_error = s_axis_tlast && s_axis_tuser;
      write_entry.overflow  = 1'b0;
    end
  end

  always_ff @(posedge rx_clk or negedge rx_port_rst_n) begin
    if (!rx_port_rst_n) begin
      mid_frame <= 1'b0;
    end else if (transfer) begin
      mid_frame <= !s_axis_tlast;
    end
  end

  // FLUSH HANDSHAKE
  // After a reset the counts are cleared only once the core side is seen holding its read side,
  // so it never samples them mid-clear. A hold still shown from the previous reset is not taken
  // for this one, so a reset that closely follows another waits for a release and a new hold.
  assign clear_counts = !read_live_rx && !release_pending && !counts_cleared;

  always_ff @(posedge rx_clk or negedge rx_fifo_rst_n) begin
    if (!rx_fifo_rst_n) begin
      counts_cleared <= 1'b0;
      rx_live        <= 1'b0;
      rx_open        <= 1'b0;
      keeping        <= 1'b0;
      fresh          <= 1'b1;
    end else begin
      counts_cleared <= counts_cleared || clear_counts;
      rx_live        <= counts_cleared;
      rx_open        <= rx_open || (rx_live && read_live_rx);
      if (transfer) begin
        fresh   <= 1'b0;
        keeping <= write_data && !s_axis_tlast;
      end
    end
  end

  always_ff @(posedge rx_clk or negedge rx_count_rst_n) begin
    if (!rx_count_rst_n) begin
      release_pending <= 1'b0;
    end else begin
      release_pending <= (release_pending && !read_live_rx) || (counts_cleared && !rx_live);
    end
  end

  // WRITE-SIDE COUNTS
  // The Gray copies follow the counts one edge late and hold while the port is not live. A beat
  // taken at the edge where a receive reset lands can be counted without being written, and the
  // late copy never shows it to the core side.
  always_ff @(posedge rx_clk or negedge rx_count_rst_n) begin
    if (!rx_count_rst_n) begin
      write_ptr      <= '0;
      write_gray     <= '0;
      starts_written <= '0;
      starts_gray    <= '0;
      drops_written  <= '0;
      drops_gray     <= '0;
      orphan_tally   <= '0;
      orphan_gray    <= '0;
    end else if (clear_counts) begin
      write_ptr      <= '0;
      write_gray     <= '0;
      starts_written <= '0;
      starts_gray    <= '0;
      drops_written  <= '0;
      drops_gray     <= '0;
      orphan_tally   <= '0;
      orphan_gray    <= '0;
    end else begin
      if (write_enable) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (write_data && frame_start) begin
        starts_written <= starts_written + 1'b1;
      end
      if (write_close || refuse) begin
        drops_written <= drops_written + 1'b1;
      end
      if (orphan) begin
        orphan_tally <= orphan_tally + 1'b1;
      end
      if (rx_live) begin
        write_gray  <= to_gray(write_ptr);
        starts_gray <= tally_to_gray(starts_written);
        drops_gray  <= drop_to_gray(drops_written);
        orphan_gray <= drop_to_gray(orphan_tally);
      end
    end
  end

  // CORE SIDE CROSSINGS
  // The read side is held by a reset synchronizer on clk fed from the crossed live bit, so it
  // asserts just after a clock edge and the output stage, which a receive reset leaves running,
  // sees it like any other registered change.
  logic               rx_live_core;
  logic               flushing;
  logic [  PTR_W-1:0] write_gray_core;
  logic [TALLY_W-1:0] starts_gray_core;
  logic [ DROP_W-1:0] drops_gray_core;
  logic [ DROP_W-1:0] orphan_gray_core;

  hfh_sync #(
      .WIDTH(1)
  ) u_live_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (rx_live),
      .q    (rx_live_core)
  );

  hfh_reset_sync u_read_reset (
      .clk      (clk),
      .rst_n_in (rx_live_core),
      .rst_n_out(read_rst_n)
  );

  hfh_sync #(
      .WIDTH(PTR_W)
  ) u_write_sync (
      .clk  (clk),
      .rst_n(read_rst_n),
      .d    (write_gray),
      .q    (write_gray_core)
  );

  hfh_sync #(
      .WIDTH(TALLY_W)
  ) u_starts_sync (
      .clk  (clk),
      .rst_n(read_rst_n),
      .d    (starts_gray),
      .q    (starts_gray_core)
  );

  hfh_sync #(
      .WIDTH(DROP_W)
  ) u_drops_sync (
      .clk  (clk),
      .rst_n(read_rst_n),
      .d    (drops_gray),
      .q    (drops_gray_core)
  );

  hfh_sync #(
      .WIDTH(DROP_W)
  ) u_orphan_sync (
      .clk  (clk),
      .rst_n(read_rst_n),
      .d    (orphan_gray),
      .q    (orphan_gray_core)
  );

  // The core side stops reading before the receive side clears its counts, because the receive
  // side waits for read_rst_n to cross before clearing them. The counts are cleared one receive
  // edge before rx_live rises, so they are settled when read_rst_n releases.
  assign flushing = !read_rst_n;

  // FRAME STAMPS
  // Stamps wait in a register file of their own. Its output is read when a frame's first word is
  // read and then holds, so it carries the stamp for every beat of the frame.
  logic  [TALLY_W-1:0] starts_seen;  // stamps written
  logic  [TALLY_W-1:0] starts_read;  // stamps read with a first word
  logic                stamp_due;
  logic                stamp_read;
  logic                stamp_ready;
  time_t               stamp_word;

  assign stamp_due   = !flushing && (starts_seen != tally_from_gray(starts_gray_core));
  assign stamp_ready = (starts_seen != starts_read);

  hfh_ram_rf #(
      .DEPTH(STAMPS),
      .WIDTH($bits(time_t))
  ) u_stamps (
      .write_clk (clk),
      .write     (stamp_due),
      .write_addr(starts_seen[STAMP_INDEX_W-1:0]),
      .wdata     (time_now),
      .read_clk  (clk),
      .read      (stamp_read),
      .read_addr (starts_read[STAMP_INDEX_W-1:0]),
      .rdata     (stamp_word)
  );

  // READ SIDE
  shown_e shown;
  logic   shown_first;
  logic   out_open;  // a frame has begun at the output and not yet ended
  logic   next_first;
  logic   close_pending;
  logic   can_show;
  logic   fifo_empty;
  logic   load_close;
  logic   drop_seen;
  logic   fetched_now;  // the word shown was read at the last edge

  assign fifo_empty = (read_gray == write_gray_core);
  assign out_open = (shown == SHOWN_DATA) && !fetched.last;
  assign next_first = !out_open;
  assign can_show = !beat_valid || beat_ready;
  assign load_close = can_show && close_pending;
  assign fetch = can_show && !close_pending && !flushing && !fifo_empty &&
      (!next_first || stamp_ready);
  assign stamp_read = fetch && next_first;

  always_ff @(posedge clk or negedge read_rst_n) begin
    if (!read_rst_n) begin
      read_ptr         <= '0;
      read_gray        <= '0;
      starts_seen      <= '0;
      starts_read      <= '0;
      starts_read_gray <= '0;
    end else begin
      if (fetch) begin
        read_ptr  <= read_ptr + 1'b1;
        read_gray <= to_gray(read_ptr + 1'b1);
      end
      if (stamp_due) begin
        starts_seen <= starts_seen + 1'b1;
      end
      if (stamp_read) begin
        starts_read      <= starts_read + 1'b1;
        starts_read_gray <= tally_to_gray(starts_read + 1'b1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shown         <= SHOWN_NONE;
      shown_first   <= 1'b0;
      shown_bank    <= '0;
      close_pending <= 1'b0;
      beat_valid    <= 1'b0;
      fetched_now   <= 1'b0;
    end else begin
      close_pending <= (close_pending || (flushing && out_open)) && !load_close;
      fetched_now   <= fetch;
      if (fetch) begin
        shown       <= SHOWN_DATA;
        shown_first <= next_first;
        for (int bank = 0; bank < BANKS; bank++) begin
          shown_bank[bank] <= (read_bank == BANK_SELECT_W'(bank));
        end
      end else if (load_close) begin
        shown       <= SHOWN_CLOSE;
        shown_first <= 1'b0;
      end
      if (fetch || load_close) begin
        beat_valid <= 1'b1;
      end else if (beat_ready) begin
        beat_valid <= 1'b0;
      end
    end
  end

  // OUTPUT BEAT
  // A close beat shows the data of the word before it, with keep 0
  always_comb begin
    beat         = '0;
    beat.data    = fetched.data;
    beat.keep    = fetched.keep;
    beat.first   = shown_first;
    beat.last    = fetched.last;
    beat.aborted = fetched.last && (fetched.fcs_error || fetched.overflow);
    beat.stamp   = stamp_word;
    if (shown == SHOWN_CLOSE) begin
      beat.keep    = '0;
      beat.last    = 1'b1;
      beat.aborted = 1'b1;
    end
  end

  // STATISTICS
  logic [DROP_W-1:0] drops_seen;
  logic [DROP_W-1:0] orphan_tally_seen;
  logic              orphan_seen;

  assign drop_seen   = !flushing && (drops_seen != drop_from_gray(drops_gray_core));
  assign orphan_seen = !flushing && (orphan_tally_seen != drop_from_gray(orphan_gray_core));

  always_ff @(posedge clk or negedge read_rst_n) begin
    if (!read_rst_n) begin
      drops_seen        <= '0;
      orphan_tally_seen <= '0;
    end else begin
      if (drop_seen) begin
        drops_seen <= drops_seen + 1'b1;
      end
      if (orphan_seen) begin
        orphan_tally_seen <= orphan_tally_seen + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_inc <= '0;
    end else begin
      stat_inc[0].valid <= stamp_read;
      stat_inc[0].id <= STAT_ID_W'(STAT_PORT + STAT_PORT_FRAMES);
      stat_inc[1].valid <= fetched_now && (shown == SHOWN_DATA) && fetched.last &&
          fetched.fcs_error;
      stat_inc[1].id <= STAT_ID_W'(STAT_PORT + STAT_PORT_FCS);
      stat_inc[2].valid <= drop_seen;
      stat_inc[2].id <= STAT_ID_W'(STAT_PORT + STAT_PORT_OVERFLOW);
      stat_inc[3].valid <= load_close;
      stat_inc[3].id <= STAT_ID_W'(STAT_PORT + STAT_PORT_RESET_ABORT);
      stat_inc[4].valid <= orphan_seen;
      stat_inc[4].id <= STAT_ID_W'(GLOBAL_STAT_BASE + STAT_INIT_DROP);
    end
  end

  // ASSERTIONS
`ifdef HFH_ASSERT
  // The receive side checks apply while the port is open. They also wait for both reset inputs,
  // because a reset held from time zero reaches the synchronizer only at its first clock edge.
  logic rx_checks_off;
  logic core_checks_off;

  assign rx_checks_off   = !rx_open || !rx_rst_n || !rst_n;
  assign core_checks_off = !read_rst_n || !rst_n;

  assert property (@(posedge rx_clk) disable iff (rx_checks_off) used_rx <= PTR_W'(DEPTH))
  else $error("hfh_rx: receive side sees more entries than the FIFO holds");

  assert property (@(posedge rx_clk) disable iff (rx_checks_off)
      write_enable |-> used_rx < PTR_W'(DEPTH))
  else $error("hfh_rx: write into a full FIFO");

  assert property (@(posedge rx_clk) disable iff (rx_checks_off)
      keeping |-> used_rx < PTR_W'(DEPTH))
  else $error("hfh_rx: open frame without room for its close");

  assert property (@(posedge clk) disable iff (core_checks_off) PTR_W'(from_gray(
      write_gray_core
  ) - read_ptr) <= PTR_W'(DEPTH))
  else $error("hfh_rx: core side sees more entries than the FIFO holds");

  assert property (@(posedge clk) disable iff (!rst_n)
      stamp_due |-> TALLY_W'(starts_seen - starts_read) < TALLY_W'(STAMPS))
  else $error("hfh_rx: stamp register file overflow");

  assert property (@(posedge clk) disable iff (!rst_n) !(fetch && load_close))
  else $error("hfh_rx: data and close loaded together");

  assert property (@(posedge clk) disable iff (!rst_n) close_pending |-> out_open)
  else $error("hfh_rx: close pending without an open frame");

  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && !beat_ready |=> beat_valid && $stable(
      beat
  ))
  else $error("hfh_rx: output beat changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && beat.aborted |-> beat.last)
  else $error("hfh_rx: abort mark on a beat that is not last");
`endif

endmodule
