// Dirty-instrument FIFO in single-port SRAM, several instruments to a word, with a small flop head.
module hfh_out_dirty #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    localparam int unsigned COUNT_W = $clog2(CFG.instruments + 1)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         push_valid,
    input  hfh_pkg::inst_t               push_instrument,
    output logic                         pop_valid,
    input  logic                         pop_ready,
    output hfh_pkg::inst_t               pop_instrument,
    output logic           [COUNT_W-1:0] count
);

  import hfh_pkg::*;

  localparam int unsigned PACK = hfh_ram_pkg::MACROS[0].width / INST_W;  // instruments a word
  localparam int unsigned WORD_W = PACK * INST_W;
  localparam int unsigned WORDS = (CFG.instruments + PACK - 1) / PACK;
  localparam int unsigned PTR_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int unsigned WORD_COUNT_W = $clog2(WORDS + 1);
  localparam int unsigned SLOT_W = $clog2(PACK + 1);
  localparam int unsigned HEAD_DEPTH = 2;
  localparam int unsigned HEAD_COUNT_W = $clog2(HEAD_DEPTH + 1);

  typedef inst_t [PACK-1:0] word_t;  // oldest instrument in slot 0

  // Pushes fill a gather word, which is written when full. Words are read back into an unpack
  // word and leave one instrument a cycle. While the RAM and the unpack word are empty, the
  // gathered instruments are the oldest, so the head takes them straight from the gather word.
  logic  [       PTR_W-1:0] write_ptr;
  logic  [       PTR_W-1:0] read_ptr;
  logic  [WORD_COUNT_W-1:0] body_count;
  word_t                    gather;
  logic  [      SLOT_W-1:0] gather_count;
  word_t                    unpack;
  logic  [      SLOT_W-1:0] unpack_count;
  logic                     ram_write;
  logic                     fetch;
  logic                     fetch_q;
  word_t                    ram_rdata;
  logic  [HEAD_COUNT_W-1:0] head_count;
  logic                     head_push;
  logic                     head_room;
  inst_t                    head_item;
  logic                     from_unpack;
  logic                     from_gather;
  word_t                    gather_word;

  // ROUTING
  assign head_push = head_room &&
      (unpack_count != '0 || (body_count == '0 && !fetch_q && gather_count != '0));
  assign from_unpack = head_push && (unpack_count != '0);
  assign from_gather = head_push && (unpack_count == '0);
  assign head_item = from_unpack ? unpack[0] : gather[0];

  // GATHER WORD
  // A push into a full gather word writes the word, unless the head takes one from it in the
  // same cycle.
  assign ram_write = push_valid && !from_gather && (gather_count == SLOT_W'(PACK - 1));

  always_comb begin
    gather_word = gather;
    gather_word[PACK-1] = push_instrument;
  end

  always_ff @(posedge clk) begin
    if (from_gather) begin
      for (int slot = 0; slot < PACK - 1; slot++) begin
        gather[slot] <= gather[slot+1];
      end
      if (push_valid) begin
        gather[gather_count-SLOT_W'(1)] <= push_instrument;
      end
    end else if (push_valid && !ram_write) begin
      gather[gather_count] <= push_instrument;
    end
  end

  // SRAM BODY
  // Push owns the port, so a fetch waits for a cycle without a write
  assign fetch = !ram_write && (body_count != '0) && !fetch_q &&
      (unpack_count == '0 || (unpack_count == SLOT_W'(1) && from_unpack));

  hfh_ram_sp #(
      .DEPTH   (WORDS),
      .WIDTH   (WORD_W),
      .MUX_BITS(64)
  ) u_ram (
      .clk   (clk),
      .enable(ram_write || fetch),
      .write (ram_write),
      .addr  (ram_write ? write_ptr : read_ptr),
      .wdata (gather_word),
      .rdata (ram_rdata)
  );

  // UNPACK WORD
  always_ff @(posedge clk) begin
    if (fetch_q) begin
      unpack <= ram_rdata;
    end else if (from_unpack) begin
      for (int slot = 0; slot < PACK - 1; slot++) begin
        unpack[slot] <= unpack[slot+1];
      end
    end
  end

  // HEAD REGISTERS
  hfh_fifo #(
      .item_t(inst_t),
      .DEPTH (HEAD_DEPTH)
  ) u_head (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (head_push),
      .in_ready (head_room),
      .in_item  (head_item),
      .out_valid(pop_valid),
      .out_ready(pop_ready),
      .out_item (pop_instrument),
      .count    (head_count)
  );

  // POINTERS AND COUNTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr    <= '0;
      read_ptr     <= '0;
      body_count   <= '0;
      fetch_q      <= 1'b0;
      gather_count <= '0;
      unpack_count <= '0;
      count        <= '0;
    end else begin
      fetch_q <= fetch;
      if (ram_write) begin
        write_ptr <= (write_ptr == PTR_W'(WORDS - 1)) ? '0 : write_ptr + 1'b1;
      end
      if (fetch) begin
        read_ptr <= (read_ptr == PTR_W'(WORDS - 1)) ? '0 : read_ptr + 1'b1;
      end
      body_count <= body_count + WORD_COUNT_W'(ram_write) - WORD_COUNT_W'(fetch);
      if (ram_write) begin
        gather_count <= '0;
      end else begin
        gather_count <= gather_count + SLOT_W'(push_valid) - SLOT_W'(from_gather);
      end
      if (fetch_q) begin
        unpack_count <= SLOT_W'(PACK);
      end else begin
        unpack_count <= unpack_count - SLOT_W'(from_unpack);
      end
      count <= count + COUNT_W'(push_valid) - COUNT_W'(pop_valid && pop_ready);
    end
  end

  // ASSERTIONS
`ifdef HFH_ASSERT
  // The dirty bit admits an instrument once, so the FIFO can never hold more than every instrument
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> count < COUNT_W'(CFG.instruments))
  else $error("hfh_out_dirty: push into a full FIFO");
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |=> !push_valid)
  else $error("hfh_out_dirty: pushes on consecutive cycles");
  assert property (@(posedge clk) disable iff (!rst_n) head_push |-> head_room)
  else $error("hfh_out_dirty: head overflow");
  assert property (@(posedge clk) disable iff (!rst_n) ram_write |-> body_count < WORD_COUNT_W'(WORDS))
  else $error("hfh_out_dirty: word written into a full RAM");
  assert property (@(posedge clk) disable iff (!rst_n) fetch_q |-> unpack_count == '0)
  else $error("hfh_out_dirty: word fetched over a full unpack word");
  assert property (@(posedge clk) disable iff (!rst_n)
                   32'(count) == 32'(body_count) * PACK + 32'(gather_count) + 32'(unpack_count)
                   + 32'(head_count) + 32'(fetch_q) * PACK)
  else $error("hfh_out_dirty: count disagrees with the stored instruments");
`endif

endmodule
