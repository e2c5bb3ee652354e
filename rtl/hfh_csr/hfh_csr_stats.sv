// Statistics engine: per-source accumulators folded into a counter SRAM by read-modify-write.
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

    output logic        clearing,  // counters being zeroed after reset
    output logic [15:0] overruns   // increments lost to full accumulators
);

  import hfh_pkg::*;

  localparam int unsigned ADD_W = 8;
  localparam int unsigned SOURCE_W = (SOURCES > 1) ? $clog2(SOURCES) : 1;

  typedef struct packed {
    logic [ID_W-1:0]  id;
    logic [ADD_W-1:0] amount;
  } pending_t;

  // SOURCE ACCUMULATORS
  // Each source keeps a short queue of pending counters and merges a repeat of any queued id, so a
  // burst on one counter costs one read-modify-write.
  localparam int unsigned SLOTS = 4;

  pending_t               slot         [SOURCES] [SLOTS];
  logic     [  SLOTS-1:0] slot_used    [SOURCES];
  logic                   take         [SOURCES];
  logic     [SOURCES-1:0] lost;
  logic     [SOURCES-1:0] ready_vector;
  logic     [SOURCES-1:0] full_vector;
  logic     [SOURCES-1:0] pick_vector;

  for (genvar source = 0; source < SOURCES; source++) begin : g_source
    pending_t             shifted      [SLOTS];
    logic     [SLOTS-1:0] shifted_used;
    pending_t             next_slot    [SLOTS];
    logic     [SLOTS-1:0] next_used;
    logic                 next_lost;

    assign ready_vector[source] = slot_used[source][0];
    assign full_vector[source]  = slot_used[source][SLOTS-1];

    always_comb begin
      logic placed;

      // Head leaves when the engine takes it
      for (int index = 0; index < int'(SLOTS); index++) begin
        if (take[source]) begin
          shifted[index] = (index == int'(SLOTS) - 1) ? '0 : slot[source][index+1];
          shifted_used[index] = (index == int'(SLOTS) - 1) ? 1'b0 : slot_used[source][index+1];
        end else begin
          shifted[index] = slot[source][index];
          shifted_used[index] = slot_used[source][index];
        end
      end

      // Merge into a queued id, else append
      next_slot = shifted;
      next_used = shifted_used;
      next_lost = 1'b0;
      placed    = 1'b0;
      if (increments[source].valid) begin
        for (int index = 0; index < int'(SLOTS); index++) begin
          if (!placed && shifted_used[index] && shifted[index].id == increments[source].id
              && shifted[index].amount != '1) begin
            next_slot[index].amount = shifted[index].amount + 1'b1;
            placed = 1'b1;
          end
        end
        for (int index = 0; index < int'(SLOTS); index++) begin
          if (!placed && !shifted_used[index]) begin
            next_slot[index] = '{id: increments[source].id, amount: ADD_W'(1)};
            next_used[index] = 1'b1;
            placed = 1'b1;
          end
        end
        next_lost = !placed;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_used[source] <= '0;
        lost[source]      <= 1'b0;
        for (int index = 0; index < int'(SLOTS); index++) begin
          slot[source][index] <= '0;
        end
      end else begin
        slot_used[source] <= next_used;
        lost[source]      <= next_lost;
        for (int index = 0; index < int'(SLOTS); index++) begin
          slot[source][index] <= next_slot[index];
        end
      end
    end
  end

  // ROUND-ROBIN PICK
  // A source with a full queue goes first, because its next new id would be lost.
  assign pick_vector = (|full_vector) ? full_vector : ready_vector;

  logic [SOURCE_W-1:0] last_pick;
  logic [SOURCE_W-1:0] pick;
  logic                pick_valid;

  always_comb begin
    pick       = '0;
    pick_valid = 1'b0;
    for (int offset = 1; offset <= int'(SOURCES); offset++) begin
      int unsigned candidate;
      candidate = int'(last_pick) + offset;
      if (candidate >= SOURCES) begin
        candidate = candidate - SOURCES;
      end
      if (!pick_valid && pick_vector[candidate]) begin
        pick       = SOURCE_W'(candidate);
        pick_valid = 1'b1;
      end
    end
  end

  // READ-MODIFY-WRITE
  // Even phase reads a counter, odd phase writes it back. A host read takes a read phase when no
  // increment is waiting on the write.
  typedef enum logic [1:0] {
    PHASE_CLEAR,
    PHASE_READ,
    PHASE_WRITE
  } phase_e;

  phase_e              phase;
  logic     [ID_W-1:0] clear_id;
  pending_t            update;
  logic                update_valid;
  logic                host_read;
  logic                host_pending;
  logic     [ID_W-1:0] ram_addr;
  logic                ram_enable;
  logic                ram_write;
  logic     [    63:0] ram_wdata;
  logic     [    63:0] ram_rdata;

  assign host_read  = (phase == PHASE_READ) && read_valid;
  assign read_ready = host_read;

  always_comb begin
    for (int source = 0; source < int'(SOURCES); source++) begin
      take[source] = (phase == PHASE_READ) && !read_valid && pick_valid && (SOURCE_W'(source) == pick);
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
        ram_enable = read_valid || pick_valid;
        ram_addr   = read_valid ? read_id : slot[pick][0].id;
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
      last_pick    <= '0;
      update       <= '0;
      update_valid <= 1'b0;
      host_pending <= 1'b0;
      read_done    <= 1'b0;
      read_data    <= '0;
      overruns     <= '0;
    end else begin
      read_done <= 1'b0;
      if (|lost && overruns != '1) begin
        overruns <= overruns + 1'b1;
      end
      unique case (phase)
        PHASE_CLEAR: begin
          clear_id <= clear_id + 1'b1;
          if (clear_id == ID_W'(COUNTERS - 1)) begin
            phase <= PHASE_READ;
          end
        end
        PHASE_READ: begin
          phase        <= PHASE_WRITE;
          host_pending <= host_read;
          update_valid <= take[pick];
          update       <= slot[pick][0];
          if (take[pick]) begin
            last_pick <= pick;
          end
        end
        PHASE_WRITE: begin
          phase <= PHASE_READ;
          if (host_pending) begin
            read_done <= 1'b1;
            read_data <= ram_rdata;
          end
          host_pending <= 1'b0;
        end
        default: phase <= PHASE_READ;
      endcase
    end
  end

  assign clearing = (phase == PHASE_CLEAR);

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n) read_valid && read_ready |-> read_id < ID_W'(COUNTERS))
  else $error("hfh_csr_stats: counter id out of range");
  assert property (@(posedge clk) disable iff (!rst_n) host_pending |-> !update_valid)
  else $error("hfh_csr_stats: host read and update in one phase");
`endif

endmodule
