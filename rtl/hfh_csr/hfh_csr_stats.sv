// Statistics counters in SRAM, fed from short per-source queues of pending counts.
module hfh_csr_stats #(
    parameter int unsigned SOURCES = 32,
    localparam int unsigned COUNTERS = hfh_pkg::STAT_COUNTERS,
    localparam int unsigned ID_W = hfh_pkg::STAT_ID_W
) (
    input logic               clk,
    input logic               rst_n,
    input hfh_pkg::stat_inc_t increments[SOURCES],

    // Host read of one counter
    input  logic            read_valid,
    output logic            read_ready,
    input  logic [ID_W-1:0] read_id,
    output logic            read_done,
    output logic [    63:0] read_data,

    output logic clearing  // counters being zeroed after reset
);

  import hfh_pkg::*;

  // Every source and the host get a two-cycle turn at least once in TURN cycles. An entry waits at
  // most ENTRIES turns and takes at most one increment a cycle, which sizes AMOUNT_W.
  localparam int unsigned ENTRIES = 4;
  localparam int unsigned PARTIES = SOURCES + 1;
  localparam int unsigned HOST = SOURCES;
  localparam int unsigned TURN = 2 * PARTIES;
  localparam int unsigned AMOUNT_W = $clog2(ENTRIES * (TURN + 4) + 1);
  localparam int unsigned PARTY_W = $clog2(PARTIES);
  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUPS = (SOURCES + GROUP - 1) / GROUP;
  localparam int unsigned HELD_W = AMOUNT_W + $clog2(ENTRIES);
  localparam int unsigned GROUP_W = HELD_W + $clog2(GROUP);
  localparam int unsigned PENDING_W = GROUP_W + $clog2(GROUPS + 1);

  typedef struct packed {
    logic [ID_W-1:0]     id;
    logic [AMOUNT_W-1:0] amount;
  } pending_t;

  // INPUT STAGE
  stat_inc_t incoming[SOURCES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int source = 0; source < int'(SOURCES); source++) begin
        incoming[source] <= '0;
      end
    end else begin
      incoming <= increments;
    end
  end

  // SOURCE QUEUES
  // A repeat of a held id adds to its entry, a new id takes the first free entry, and each turn
  // folds the head entry into the SRAM.
  pending_t               slot      [SOURCES] [ENTRIES];
  logic     [ENTRIES-1:0] slot_used [SOURCES];
  logic                   take      [SOURCES];
  logic     [SOURCES-1:0] lost;
  logic     [SOURCES-1:0] saturated;
  logic     [SOURCES-1:0] waiting;

  for (genvar source = 0; source < SOURCES; source++) begin : g_source
    pending_t               shifted      [ENTRIES];
    logic     [ENTRIES-1:0] shifted_used;
    pending_t               next_slot    [ENTRIES];
    logic     [ENTRIES-1:0] next_used;

    assign waiting[source] = slot_used[source][0];

    always_comb begin
      logic placed;

      // Head leaves on its turn
      for (int entry = 0; entry < int'(ENTRIES); entry++) begin
        if (take[source]) begin
          shifted[entry] = (entry == int'(ENTRIES) - 1) ? '0 : slot[source][entry+1];
          shifted_used[entry] = (entry == int'(ENTRIES) - 1) ? 1'b0 : slot_used[source][entry+1];
        end else begin
          shifted[entry] = slot[source][entry];
          shifted_used[entry] = slot_used[source][entry];
        end
      end

      // Merge or append
      next_slot = shifted;
      next_used = shifted_used;
      placed    = 1'b0;
      if (incoming[source].valid) begin
        for (int entry = 0; entry < int'(ENTRIES); entry++) begin
          if (!placed && shifted_used[entry] && shifted[entry].id == incoming[source].id
              && shifted[entry].amount != '1) begin
            next_slot[entry].amount = shifted[entry].amount + 1'b1;
            placed = 1'b1;
          end
        end
        for (int entry = 0; entry < int'(ENTRIES); entry++) begin
          if (!placed && !shifted_used[entry]) begin
            next_slot[entry] = '{id: incoming[source].id, amount: AMOUNT_W'(1)};
            next_used[entry] = 1'b1;
            placed = 1'b1;
          end
        end
      end
      lost[source] = incoming[source].valid && !placed;
    end

    always_comb begin
      saturated[source] = 1'b0;
      for (int entry = 0; entry < int'(ENTRIES); entry++) begin
        if (slot_used[source][entry] && slot[source][entry].amount == '1) begin
          saturated[source] = 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_used[source] <= '0;
        for (int entry = 0; entry < int'(ENTRIES); entry++) begin
          slot[source][entry] <= '0;
        end
      end else begin
        slot_used[source] <= next_used;
        for (int entry = 0; entry < int'(ENTRIES); entry++) begin
          slot[source][entry] <= next_slot[entry];
        end
      end
    end
  end

  // TURN ORDER
  // Round robin over the sources and the host. The choice is registered every cycle and used in
  // the read phase, so it always reflects the previous turn's take.
  typedef enum logic [1:0] {
    PHASE_CLEAR,
    PHASE_READ,
    PHASE_WRITE
  } phase_e;

  phase_e               phase;
  logic   [PARTIES-1:0] requests;
  logic   [PARTIES-1:0] after_last;
  logic   [PARTIES-1:0] eligible;
  logic   [PARTY_W-1:0] last_turn;
  logic   [PARTY_W-1:0] pick;
  logic                 pick_valid;
  logic   [PARTY_W-1:0] turn;
  logic                 turn_valid;
  logic                 host_turn;
  logic                 fold_turn;

  assign requests = {read_valid, waiting};

  always_comb begin
    for (int party = 0; party < int'(PARTIES); party++) begin
      after_last[party] = PARTY_W'(party) > last_turn;
    end
    eligible = (|(requests & after_last)) ? (requests & after_last) : requests;
    pick = '0;
    for (int party = int'(PARTIES) - 1; party >= 0; party--) begin
      if (eligible[party]) begin
        pick = PARTY_W'(party);
      end
    end
  end

  assign pick_valid = |requests;

  assign host_turn  = (phase == PHASE_READ) && turn_valid && (turn == PARTY_W'(HOST));
  assign fold_turn  = (phase == PHASE_READ) && turn_valid && (turn != PARTY_W'(HOST));
  assign read_ready = host_turn;

  always_comb begin
    for (int source = 0; source < int'(SOURCES); source++) begin
      take[source] = fold_turn && (turn == PARTY_W'(source));
    end
  end

  // READ-MODIFY-WRITE
  logic     [ID_W-1:0] clear_id;
  pending_t            head;
  pending_t            update;
  logic                update_valid;
  logic     [ID_W-1:0] ram_addr;
  logic                ram_enable;
  logic                ram_write;
  logic     [    63:0] ram_wdata;
  logic     [    63:0] ram_rdata;

  always_comb begin
    head = '0;
    for (int source = 0; source < int'(SOURCES); source++) begin
      if (turn == PARTY_W'(source)) begin
        head = slot[source][0];
      end
    end
  end

  always_comb begin
    ram_enable = 1'b0;
    ram_write  = 1'b0;
    ram_addr   = '0;
    ram_wdata  = '0;
    unique case (phase)
      PHASE_CLEAR: begin
        ram_enable = 1'b1;
        ram_write  = 1'b1;
        ram_addr   = clear_id;
      end
      PHASE_READ: begin
        ram_enable = host_turn || fold_turn;
        ram_addr   = host_turn ? read_id : head.id;
      end
      PHASE_WRITE: begin
        ram_enable = update_valid;
        ram_write  = update_valid;
        ram_addr   = update.id;
        ram_wdata  = ram_rdata + 64'(update.amount);
      end
      default: ;
    endcase
  end

  hfh_ram_sp #(
      .DEPTH(COUNTERS),
      .WIDTH(64)
  ) u_counters (
      .clk   (clk),
      .enable(ram_enable),
      .write (ram_write),
      .addr  (ram_addr),
      .wdata (ram_wdata),
      .rdata (ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase        <= PHASE_CLEAR;
      clear_id     <= '0;
      last_turn    <= PARTY_W'(PARTIES - 1);
      turn         <= '0;
      turn_valid   <= 1'b0;
      update       <= '0;
      update_valid <= 1'b0;
    end else begin
      turn       <= pick;
      turn_valid <= pick_valid;
      unique case (phase)
        PHASE_CLEAR: begin
          clear_id <= clear_id + 1'b1;
          if (clear_id == ID_W'(COUNTERS - 1)) begin
            phase <= PHASE_READ;
          end
        end
        PHASE_READ: begin
          phase        <= PHASE_WRITE;
          update_valid <= fold_turn;
          update       <= head;
          if (turn_valid) begin
            last_turn <= turn;
          end
        end
        PHASE_WRITE: begin
          phase        <= PHASE_READ;
          update_valid <= 1'b0;
        end
        default: phase <= PHASE_READ;
      endcase
    end
  end

  assign clearing = (phase == PHASE_CLEAR);

  // HOST READ
  // The host's turn reads the SRAM and, in the same cycle, every queued count of the counter, so
  // the sum is exact for the increments queued by then.
  logic [   HELD_W-1:0] held       [SOURCES];
  logic [  GROUP_W-1:0] group_sum  [ GROUPS];
  logic [PENDING_W-1:0] pending;
  logic [         63:0] stored;
  logic [          2:0] host_stage;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_stage <= '0;
      read_done  <= 1'b0;
      read_data  <= '0;
      stored     <= '0;
      pending    <= '0;
      for (int source = 0; source < int'(SOURCES); source++) begin
        held[source] <= '0;
      end
      for (int group = 0; group < int'(GROUPS); group++) begin
        group_sum[group] <= '0;
      end
    end else begin
      host_stage <= {host_stage[1:0], host_turn};
      read_done  <= host_stage[2];

      // Queued counts of the counter
      if (host_turn) begin
        for (int source = 0; source < int'(SOURCES); source++) begin
          logic [HELD_W-1:0] sum;
          sum = '0;
          for (int entry = 0; entry < int'(ENTRIES); entry++) begin
            if (slot_used[source][entry] && slot[source][entry].id == read_id) begin
              sum = sum + HELD_W'(slot[source][entry].amount);
            end
          end
          held[source] <= sum;
        end
      end

      // Sum by groups
      if (host_stage[0]) begin
        stored <= ram_rdata;
        for (int group = 0; group < int'(GROUPS); group++) begin
          logic [GROUP_W-1:0] sum;
          sum = '0;
          for (int member = 0; member < int'(GROUP); member++) begin
            if (group * GROUP + member < int'(SOURCES)) begin
              sum = sum + GROUP_W'(held[group*GROUP+member]);
            end
          end
          group_sum[group] <= sum;
        end
      end

      if (host_stage[1]) begin
        logic [PENDING_W-1:0] sum;
        sum = '0;
        for (int group = 0; group < int'(GROUPS); group++) begin
          sum = sum + PENDING_W'(group_sum[group]);
        end
        pending <= sum;
      end

      if (host_stage[2]) begin
        read_data <= stored + 64'(pending);
      end
    end
  end

  // ASSERTIONS
`ifdef HFH_ASSERT
  for (genvar source = 0; source < SOURCES; source++) begin : g_source_assert
    assert property (@(posedge clk) disable iff (!rst_n) !lost[source])
    else $error("hfh_csr_stats: source %0d lost an increment with all entries taken", source);
    assert property (@(posedge clk) disable iff (!rst_n) !saturated[source])
    else $error("hfh_csr_stats: source %0d saturated a queued count", source);
  end
  assert property (@(posedge clk) disable iff (!rst_n) read_valid && read_ready |-> read_id < ID_W'(COUNTERS))
  else $error("hfh_csr_stats: counter id out of range");
  assert property (@(posedge clk) disable iff (!rst_n) host_turn |-> !update_valid && host_stage == '0)
  else $error("hfh_csr_stats: host read overlaps a fold or an earlier read");
  assert property (@(posedge clk) disable iff (!rst_n) read_valid && !read_ready |=> read_valid && $stable(
      read_id
  ))
  else $error("hfh_csr_stats: host read withdrawn");
  assert property (@(posedge clk) disable iff (!rst_n) phase == PHASE_WRITE |-> !host_turn && !fold_turn)
  else $error("hfh_csr_stats: turn taken in a write phase");
`endif

endmodule
