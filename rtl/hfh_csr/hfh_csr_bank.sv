// One bank of channel counters, a register file updated by read-modify-write every cycle.
module hfh_csr_bank #(
    parameter  int unsigned ROWS       = 64,
    parameter  int unsigned AMOUNT_W   = 3,
    parameter  int unsigned WAIT_LIMIT = 16,
    localparam int unsigned ROW_W      = (ROWS > 1) ? $clog2(ROWS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Increment of one counter
    input logic                hit,
    input logic [   ROW_W-1:0] hit_row,
    input logic [AMOUNT_W-1:0] hit_amount,

    // Host sample
    input  logic              sample_request,
    input  logic [ ROW_W-1:0] sample_row,
    output logic              sample_done,
    output logic [      63:0] sample_value,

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
  // Increments own the read port, and a host sample takes it in the first cycle without one.
  logic             pending;
  logic [ROW_W-1:0] pending_row;
  logic             want;
  logic [ROW_W-1:0] want_row;
  logic             sample_read;
  logic             read_enable;
  logic [ROW_W-1:0] read_addr;

  assign want        = sample_request || pending;
  assign want_row    = sample_request ? sample_row : pending_row;
  assign sample_read = want && !hit;
  assign read_enable = hit || sample_read;
  assign read_addr   = hit ? hit_row : want_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending     <= 1'b0;
      pending_row <= '0;
    end else begin
      pending     <= want && hit;
      pending_row <= want_row;
    end
  end

  // MODIFY AND WRITE
  // The word written in the previous cycle is not yet visible to a read on the same edge, so it
  // is forwarded.
  logic                m_increment;
  logic                m_sample;
  logic [   ROW_W-1:0] m_row;
  logic [AMOUNT_W-1:0] m_amount;
  logic                last_valid;
  logic [   ROW_W-1:0] last_row;
  logic [        63:0] last_value;
  logic [        63:0] rdata;
  logic [        63:0] base;
  logic [        63:0] sum;
  logic                write;
  logic [   ROW_W-1:0] write_addr;
  logic [        63:0] wdata;

  assign base         = (last_valid && last_row == m_row) ? last_value : rdata;
  assign sum          = base + 64'(m_amount);
  assign write        = clearing || m_increment;
  assign write_addr   = clearing ? clear_row : m_row;
  assign wdata        = clearing ? '0 : sum;
  assign sample_done  = m_sample;
  assign sample_value = base;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_increment <= 1'b0;
      m_sample    <= 1'b0;
      m_row       <= '0;
      m_amount    <= '0;
      last_valid  <= 1'b0;
      last_row    <= '0;
      last_value  <= '0;
    end else begin
      m_increment <= hit;
      m_sample    <= sample_read;
      m_row       <= read_addr;
      m_amount    <= hit_amount;
      last_valid  <= m_increment && !clearing;
      last_row    <= m_row;
      last_value  <= sum;
    end
  end

  hfh_ram_rf #(
      .DEPTH(ROWS),
      .WIDTH(64)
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
  assert property (@(posedge clk) disable iff (!rst_n) m_sample |-> !m_increment)
  else $error("hfh_csr_bank: sample and increment in one read");
`endif

endmodule
