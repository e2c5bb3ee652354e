// One bank of channel counters: the low bits and the carries not yet moved, in a register file.
module hfh_csr_bank #(
    parameter  int unsigned ROWS       = 64,
    parameter  int unsigned AMOUNT_W   = 3,
    parameter  int unsigned LOW_W      = 16,
    parameter  int unsigned CARRY_W    = 4,
    parameter  int unsigned WAIT_LIMIT = 16,
    localparam int unsigned ROW_W      = (ROWS > 1) ? $clog2(ROWS) : 1,
    localparam int unsigned COUNT_W    = LOW_W + CARRY_W
) (
    input logic clk,
    input logic rst_n,

    // Increment of one counter
    input logic                hit,
    input logic [   ROW_W-1:0] hit_row,
    input logic [AMOUNT_W-1:0] hit_amount,

    // Host sample
    input  logic               sample_request,
    input  logic [  ROW_W-1:0] sample_row,
    output logic               sample_done,
    output logic [COUNT_W-1:0] sample_value,

    // Carries moved to the SRAM, each worth 2**LOW_W
    input  logic               drain_enable,
    output logic               carry_valid,
    output logic [  ROW_W-1:0] carry_row,
    output logic [CARRY_W-1:0] carry_count,
    input  logic               carry_take,
    output logic               carry_busy,    // a carry is held or on its way

    output logic clearing
);

  localparam int unsigned WAIT_W = $clog2(WAIT_LIMIT + 1);

  // ZEROING WALK
  logic [ROW_W-1:0] clear_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clearing  <= 1'b1;
      clear_row <= '0;
    end else if (clearing) begin
      clear_row <= clear_row + 1'b1;
      if (clear_row == ROW_W'(ROWS - 1)) begin
        clearing <= 1'b0;
      end
    end
  end

  // READ PORT
  // Increments own the read port. A host sample takes it in the first cycle without one, and a
  // drain of the next row in turn takes a cycle that neither needs.
  logic             pending;
  logic [ROW_W-1:0] pending_row;
  logic             want;
  logic [ROW_W-1:0] want_row;
  logic             sample_read;
  logic             drain_read;
  logic [ROW_W-1:0] drain_row;
  logic             read_enable;
  logic [ROW_W-1:0] read_addr;
  logic             m_drain;

  assign want        = sample_request || pending;
  assign want_row    = sample_request ? sample_row : pending_row;
  assign sample_read = want && !hit;
  assign drain_read  = drain_enable && !clearing && !hit && !want && !carry_valid && !m_drain;
  assign read_enable = hit || sample_read || drain_read;
  assign read_addr   = hit ? hit_row : want ? want_row : drain_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending     <= 1'b0;
      pending_row <= '0;
      drain_row   <= '0;
    end else begin
      pending     <= want && hit;
      pending_row <= want_row;
      if (drain_read) begin
        drain_row <= drain_row + 1'b1;
      end
    end
  end

  // MODIFY AND WRITE
  // The word written in the previous cycle is not yet visible to a read on the same edge, so it
  // is forwarded. An increment carries out of the low bits into the carry field, and a drain
  // hands the carry field on and writes it back as zero.
  logic                m_increment;
  logic                m_sample;
  logic [   ROW_W-1:0] m_row;
  logic [AMOUNT_W-1:0] m_amount;
  logic                last_valid;
  logic [   ROW_W-1:0] last_row;
  logic [ COUNT_W-1:0] last_value;
  logic [ COUNT_W-1:0] rdata;
  logic [ COUNT_W-1:0] base;
  logic [ COUNT_W-1:0] sum;
  logic                write;
  logic [   ROW_W-1:0] write_addr;
  logic [ COUNT_W-1:0] wdata;
  logic [ COUNT_W-1:0] next_value;

  assign base         = (last_valid && last_row == m_row) ? last_value : rdata;
  assign sum          = base + COUNT_W'(m_amount);
  assign next_value   = m_drain ? {CARRY_W'(0), base[LOW_W-1:0]} : sum;
  assign write        = clearing || m_increment || m_drain;
  assign write_addr   = clearing ? clear_row : m_row;
  assign wdata        = clearing ? '0 : next_value;
  assign sample_done  = m_sample;
  assign sample_value = base;
  assign carry_busy   = carry_valid || m_drain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_increment <= 1'b0;
      m_sample    <= 1'b0;
      m_drain     <= 1'b0;
      m_row       <= '0;
      m_amount    <= '0;
      last_valid  <= 1'b0;
      last_row    <= '0;
      last_value  <= '0;
      carry_valid <= 1'b0;
      carry_row   <= '0;
      carry_count <= '0;
    end else begin
      m_increment <= hit;
      m_sample    <= sample_read;
      m_drain     <= drain_read;
      m_row       <= read_addr;
      m_amount    <= hit_amount;
      last_valid  <= (m_increment || m_drain) && !clearing;
      last_row    <= m_row;
      last_value  <= next_value;
      if (carry_take) begin
        carry_valid <= 1'b0;
      end
      if (m_drain && base[COUNT_W-1:LOW_W] != '0) begin
        carry_valid <= 1'b1;
        carry_row   <= m_row;
        carry_count <= base[COUNT_W-1:LOW_W];
      end
    end
  end

  hfh_ram_rf #(
      .DEPTH(ROWS),
      .WIDTH(COUNT_W)
  ) u_counters (
      .write_clk (clk),
      .write     (write),
      .write_addr(write_addr),
      .wdata     (wdata),
      .read_clk  (clk),
      .read      (read_enable),
      .read_addr (read_addr),
      .rdata     (rdata)
  );

  // ASSERTIONS
`ifdef HFH_ASSERT
  // A run of increments in consecutive cycles delays a host sample by as long
  logic [WAIT_W-1:0] run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run <= '0;
    end else if (!hit) begin
      run <= '0;
    end else if (run != '1) begin
      run <= run + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) run < WAIT_W'(WAIT_LIMIT))
  else $error("hfh_csr_bank: increments in %0d cycles in a row", run);
  assert property (@(posedge clk) disable iff (!rst_n) clearing |-> !hit)
  else $error("hfh_csr_bank: increment during the zeroing walk");
  assert property (@(posedge clk) disable iff (!rst_n) hit |-> hit_amount != '0)
  else $error("hfh_csr_bank: increment of zero");
  assert property (@(posedge clk) disable iff (!rst_n) sample_request |-> !pending && !m_sample)
  else $error("hfh_csr_bank: sample requested while one is open");
  assert property (@(posedge clk) disable iff (!rst_n) m_increment |-> sum >= base)
  else $error("hfh_csr_bank: carry field of row %0d overflowed", m_row);
  assert property (@(posedge clk) disable iff (!rst_n) carry_take |-> carry_valid)
  else $error("hfh_csr_bank: carry taken when none is held");
  assert property (@(posedge clk) disable iff (!rst_n) m_sample |-> !m_increment && !m_drain)
  else $error("hfh_csr_bank: sample and another operation in one read");
`endif

endmodule
