// One bank of channel counters: low bits and unmoved carries of up to three indices per row.
module hfh_csr_bank #(
    parameter int unsigned ROWS = 64,
    parameter int unsigned FIELDS = 1,  // counter indices kept side by side in a row
    parameter int unsigned AMOUNT_W = 3,
    parameter int unsigned LOW_W = 16,
    parameter int unsigned CARRY_W = 4,
    parameter int unsigned WAIT_LIMIT = 16,
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1,
    localparam int unsigned FIELD_W = (FIELDS > 1) ? $clog2(FIELDS) : 1,
    localparam int unsigned COUNT_W = LOW_W + CARRY_W
) (
    input logic clk,
    input logic rst_n,

    // Increments of one row
    input logic                hit,
    input logic [   ROW_W-1:0] hit_row,
    input logic [AMOUNT_W-1:0] hit_amount[FIELDS],

    // Host sample
    input  logic               sample_request,
    input  logic [  ROW_W-1:0] sample_row,
    input  logic [FIELD_W-1:0] sample_field,
    output logic               sample_done,
    output logic [COUNT_W-1:0] sample_value,

    // Carries moved to the SRAM, each worth 2**LOW_W
    input  logic               drain_enable,
    output logic               carry_valid,
    output logic [  ROW_W-1:0] carry_row,
    output logic [FIELD_W-1:0] carry_field,
    output logic [CARRY_W-1:0] carry_count,
    input  logic               carry_take,
    output logic               carry_busy,    // a carry is held or on its way

    output logic clearing
);

  localparam int unsigned WAIT_W = $clog2(WAIT_LIMIT + 1);
  localparam int unsigned WORD_W = FIELDS * COUNT_W;

  if (FIELDS > 3) begin : g_too_many_fields
    $error("hfh_csr_bank: %0d fields do not fit a 64-bit row", FIELDS);
  end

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
  logic               pending;
  logic [  ROW_W-1:0] pending_row;
  logic [FIELD_W-1:0] pending_field;
  logic               want;
  logic [  ROW_W-1:0] want_row;
  logic [FIELD_W-1:0] want_field;
  logic               sample_read;
  logic               drain_read;
  logic [  ROW_W-1:0] drain_row;
  logic               read_enable;
  logic [  ROW_W-1:0] read_addr;
  logic               m_drain;

  assign want        = sample_request || pending;
  assign want_row    = sample_request ? sample_row : pending_row;
  assign want_field  = sample_request ? sample_field : pending_field;
  assign sample_read = want && !hit;
  assign drain_read  = drain_enable && !clearing && !hit && !want && !carry_valid && !m_drain;
  assign read_enable = hit || sample_read || drain_read;
  assign read_addr   = hit ? hit_row : want ? want_row : drain_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending       <= 1'b0;
      pending_row   <= '0;
      pending_field <= '0;
      drain_row     <= '0;
    end else begin
      pending       <= want && hit;
      pending_row   <= want_row;
      pending_field <= want_field;
      if (drain_read) begin
        drain_row <= drain_row + 1'b1;
      end
    end
  end

  // MODIFY AND WRITE
  // The word written in the previous cycle is not yet visible to a read on the same edge. Rather
  // than forward the whole word, the read is corrected by what that write changed: its amounts
  // are added again, or after a drain the carry bits are taken as zero. An increment carries out
  // of a field's low bits into its carry bits, and a drain hands every field's carry bits on and
  // writes them back as zero.
  logic                m_increment;
  logic                m_sample;
  logic [   ROW_W-1:0] m_row;
  logic [ FIELD_W-1:0] m_field;
  logic [AMOUNT_W-1:0] m_amount    [FIELDS];
  logic                last_valid;
  logic                last_drain;
  logic [   ROW_W-1:0] last_row;
  logic [AMOUNT_W-1:0] last_amount [FIELDS];
  logic                forward;
  logic [  WORD_W-1:0] rdata;
  logic [  WORD_W-1:0] current;
  logic [  WORD_W-1:0] next_word;
  logic [  FIELDS-1:0] carries;
  logic [  FIELDS-1:0] overflow;
  logic                write;
  logic [   ROW_W-1:0] write_addr;
  logic [  WORD_W-1:0] wdata;

  assign forward = last_valid && last_row == m_row;

  // Samples and drains carry no amount, so for them the current word is the stored count
  always_comb begin
    for (int field = 0; field < int'(FIELDS); field++) begin
      logic [COUNT_W-1:0] stored;
      logic [ AMOUNT_W:0] added;
      logic [  COUNT_W:0] sum;
      stored = rdata[field*COUNT_W+:COUNT_W];
      added  = (AMOUNT_W + 1)'(m_amount[field]);
      if (forward && last_drain) begin
        stored[COUNT_W-1:LOW_W] = '0;
      end else if (forward) begin
        added = added + (AMOUNT_W + 1)'(last_amount[field]);
      end
      sum = (COUNT_W + 1)'(stored) + (COUNT_W + 1)'(added);
      overflow[field] = sum[COUNT_W];
      current[field*COUNT_W+:COUNT_W] = sum[COUNT_W-1:0];
      carries[field] = sum[COUNT_W-1:LOW_W] != '0;
      next_word[field*COUNT_W+:COUNT_W] = m_drain ? {CARRY_W'(0), sum[LOW_W-1:0]} :
          sum[COUNT_W-1:0];
    end
  end

  assign write        = clearing || m_increment || m_drain;
  assign write_addr   = clearing ? clear_row : m_row;
  assign wdata        = clearing ? '0 : next_word;
  assign sample_done  = m_sample;
  assign sample_value = current[m_field*COUNT_W+:COUNT_W];
  assign carry_busy   = carry_valid || m_drain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_increment <= 1'b0;
      m_sample    <= 1'b0;
      m_drain     <= 1'b0;
      m_row       <= '0;
      m_field     <= '0;
      last_valid  <= 1'b0;
      last_drain  <= 1'b0;
      last_row    <= '0;
      for (int field = 0; field < int'(FIELDS); field++) begin
        m_amount[field]    <= '0;
        last_amount[field] <= '0;
      end
    end else begin
      m_increment <= hit;
      m_sample    <= sample_read;
      m_drain     <= drain_read;
      m_row       <= read_addr;
      m_field     <= want_field;
      last_valid  <= (m_increment || m_drain) && !clearing;
      last_drain  <= m_drain;
      last_row    <= m_row;
      for (int field = 0; field < int'(FIELDS); field++) begin
        m_amount[field]    <= hit ? hit_amount[field] : '0;
        last_amount[field] <= m_amount[field];
      end
    end
  end

  // CARRY HAND-OFF
  // A drain holds the carry bits of every field that has any, and the engine takes them one
  // field at a time, lowest first. No drain starts until all are taken.
  logic [ FIELDS-1:0] held;
  logic [CARRY_W-1:0] held_count[FIELDS];

  assign carry_valid = held != '0;

  always_comb begin
    carry_field = '0;
    for (int field = int'(FIELDS) - 1; field >= 0; field--) begin
      if (held[field]) begin
        carry_field = FIELD_W'(field);
      end
    end
  end

  assign carry_count = held_count[carry_field];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held      <= '0;
      carry_row <= '0;
      for (int field = 0; field < int'(FIELDS); field++) begin
        held_count[field] <= '0;
      end
    end else begin
      if (carry_take) begin
        held[carry_field] <= 1'b0;
      end
      if (m_drain) begin
        held      <= carries;
        carry_row <= m_row;
        for (int field = 0; field < int'(FIELDS); field++) begin
          held_count[field] <= current[field*COUNT_W+LOW_W+:CARRY_W];
        end
      end
    end
  end

  hfh_ram_rf #(
      .DEPTH(ROWS),
      .WIDTH(WORD_W)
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
  logic [FIELDS-1:0] field_hit;

  always_comb begin
    for (int field = 0; field < int'(FIELDS); field++) begin
      field_hit[field] = hit_amount[field] != '0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) hit |-> field_hit != '0)
  else $error("hfh_csr_bank: increment of zero");
  assert property (@(posedge clk) disable iff (!rst_n) sample_request |-> !pending && !m_sample)
  else $error("hfh_csr_bank: sample requested while one is open");
  assert property (@(posedge clk) disable iff (!rst_n) m_increment |-> overflow == '0)
  else $error("hfh_csr_bank: carry bits of row %0d overflowed", m_row);
  assert property (@(posedge clk) disable iff (!rst_n) carry_take |-> carry_valid)
  else $error("hfh_csr_bank: carry taken when none is held");
  assert property (@(posedge clk) disable iff (!rst_n) m_sample |-> !m_increment && !m_drain)
  else $error("hfh_csr_bank: sample and another operation in one read");
  assert property (@(posedge clk) disable iff (!rst_n) m_drain |-> !carry_valid)
  else $error("hfh_csr_bank: drain while a carry is held");
`endif

endmodule
