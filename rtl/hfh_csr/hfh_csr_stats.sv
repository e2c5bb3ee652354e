// Statistics counters in SRAM fed from fixed counters, lane queues and channel counter banks.
module hfh_csr_stats #(
    parameter int unsigned SOURCES = hfh_stats_pkg::TOP_SOURCES,
    parameter int unsigned CHANNELS = hfh_pkg::MAX_CHANNELS,
    parameter hfh_stats_pkg::bank_map_t BANK_MAP = hfh_stats_pkg::TOP_BANKS,
    parameter hfh_stats_pkg::fixed_map_t FIXED_MAP = hfh_stats_pkg::TOP_FIXED,
    parameter hfh_stats_pkg::lane_mask_t DEEP = hfh_stats_pkg::TOP_DEEP,  // four entries, else one
    parameter hfh_stats_pkg::lane_mask_t NO_QUEUE = hfh_stats_pkg::TOP_NO_QUEUE,  // no entry
    parameter int unsigned BANK_LOW_W = 16,  // low bits of a channel counter kept in its bank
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
  import hfh_stats_pkg::BANKS;
  import hfh_stats_pkg::FIXED;
  import hfh_stats_pkg::FIELDS_MAX;
  import hfh_stats_pkg::INDEX_W;
  import hfh_stats_pkg::INDICES;

  localparam int unsigned ENTRIES = 4;

  function automatic int unsigned depth_of(input logic [5:0] source);
    return NO_QUEUE[source] ? 0 : DEEP[source] ? ENTRIES : 1;
  endfunction

  // Turn numbers of the built queues, fixed counters and banks, in that order, before the host
  function automatic int unsigned queue_party(input int unsigned source);
    int unsigned count;
    count = 0;
    for (int unsigned other = 0; other < source; other++) begin
      count += (depth_of(6'(other)) != 0) ? 1 : 0;
    end
    return count;
  endfunction

  function automatic int unsigned fixed_party(input int unsigned slot);
    int unsigned count;
    count = queue_party(SOURCES);
    for (int unsigned other = 0; other < slot; other++) begin
      count += (FIXED_MAP[other].lanes != '0) ? 1 : 0;
    end
    return count;
  endfunction

  function automatic int unsigned bank_party(input int unsigned bank);
    int unsigned count;
    count = fixed_party(FIXED);
    for (int unsigned other = 0; other < bank; other++) begin
      count += (BANK_MAP[other].lanes != '0) ? 1 : 0;
    end
    return count;
  endfunction

  // Every party gets a two-cycle turn at least once in TURN cycles. An entry waits at most ENTRIES
  // turns and takes one increment a cycle, and a fixed counter waits one turn and takes at most
  // ENTRIES a cycle, which sizes AMOUNT_W.
  localparam int unsigned HOST = bank_party(BANKS);
  localparam int unsigned PARTIES = HOST + 1;
  localparam int unsigned BANK_FIRST = fixed_party(FIXED);
  localparam int unsigned TURN = 2 * (PARTIES + 1);
  localparam int unsigned AMOUNT_W = $clog2(ENTRIES * (TURN + 4) + 1);
  localparam int unsigned PARTY_W = (PARTIES > 1) ? $clog2(PARTIES) : 1;

  typedef struct packed {
    logic [ID_W-1:0]     id;
    logic [AMOUNT_W-1:0] amount;
  } pending_t;

  // CHANNEL BANKS
  // A pulse of a channel counter on a bank's lane goes to that bank, a pulse that names a fixed
  // counter of its lane goes to that counter, and every other pulse to the lane's queue. The lanes
  // of one bank pulse together only for one channel, so a bank takes every one of them in the
  // cycle they arrive.
  localparam int unsigned ROW_W = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;
  localparam int unsigned BANK_AMOUNT_W = 3;
  localparam int unsigned BANK_CARRY_W = 4;
  localparam int unsigned BANK_COUNT_W = BANK_LOW_W + BANK_CARRY_W;
  localparam int unsigned BANK_WAIT_LIMIT = 16;

  if (SOURCES > hfh_stats_pkg::MAX_SOURCES) begin : g_too_many_sources
    $error("hfh_csr_stats: %0d sources do not fit the bank lane masks", SOURCES);
  end

  function automatic logic banked_id(input logic [ID_W-1:0] id);
    return id >= ID_W'(CHAN_STAT_BASE) && id < ID_W'(CHAN_STAT_BASE + 16 * CHANNELS);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [ROW_W-1:0] channel_of(input logic [ID_W-1:0] id);
    return ROW_W'(id[ID_W-1:4] - (ID_W - 4)'(CHAN_STAT_BASE / 16));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Position of a bank among the built banks that share one of its indices. A read adds at most
  // two banks.
  function automatic int unsigned part_of(input int unsigned bank);
    int unsigned count;
    count = 0;
    for (int unsigned other = 0; other < bank; other++) begin
      if (BANK_MAP[other].lanes != '0 && (BANK_MAP[other].indices & BANK_MAP[bank].indices) != '0)
      begin
        count++;
      end
    end
    return count;
  endfunction

  // These constant functions run during elaboration only, to give each bank field its INDEX.
  // verilator coverage_off
  // Field of an index in a bank row, and the index of a field
  function automatic int unsigned field_of(input int unsigned bank, input int unsigned index);
    int unsigned count;
    count = 0;
    for (int unsigned lower = 0; lower < index; lower++) begin
      count += BANK_MAP[bank].indices[lower] ? 1 : 0;
    end
    return count;
  endfunction

  function automatic int unsigned index_of(input int unsigned bank, input int unsigned field);
    int unsigned found;
    found = 0;
    for (int unsigned index = 0; index < INDICES; index++) begin
      if (BANK_MAP[bank].indices[index] && field_of(bank, index) == field) begin
        found = index;
      end
    end
    return found;
  endfunction
  // verilator coverage_on

  // Fixed counters, banks and queue of a lane, counted during elaboration only
  // verilator coverage_off
  function automatic int unsigned destinations(input logic [5:0] source);
    int unsigned count;
    count = (depth_of(source) != 0) ? 1 : 0;
    for (int unsigned slot = 0; slot < FIXED; slot++) begin
      count += FIXED_MAP[slot].lanes[source] ? 1 : 0;
    end
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      count += BANK_MAP[bank].lanes[source] ? 1 : 0;
    end
    return count;
  endfunction

  // A lane's pulse to a bank is told from its other counters by the index alone, unless the lane
  // has a queue or a fixed counter whose id has an index of the bank
  function automatic logic range_needed(input int unsigned bank, input logic [5:0] source);
    logic needed;
    needed = depth_of(source) != 0;
    for (int unsigned slot = 0; slot < FIXED; slot++) begin
      if (FIXED_MAP[slot].lanes[source] && BANK_MAP[bank].indices[FIXED_MAP[slot].id[INDEX_W-1:0]])
      begin
        needed = 1'b1;
      end
    end
    return needed;
  endfunction
  // verilator coverage_on

  logic [     SOURCES-1:0] banked;
  logic [     SOURCES-1:0] fixed;
  logic [     SOURCES-1:0] queued;
  logic [     SOURCES-1:0] fixed_take     [FIXED];
  logic [     SOURCES-1:0] bank_take      [BANKS];
  logic [       BANKS-1:0] bank_clearing;
  logic [       BANKS-1:0] sample_request;
  logic [       BANKS-1:0] sample_done;
  logic [BANK_COUNT_W-1:0] sample_value   [BANKS];
  logic [       ROW_W-1:0] sample_row;
  logic [       BANKS-1:0] drain_enable;
  logic [       BANKS-1:0] carry_valid;
  logic [       ROW_W-1:0] carry_row      [BANKS];
  logic [BANK_CARRY_W-1:0] carry_count    [BANKS];
  logic [     INDEX_W-1:0] carry_index    [BANKS];
  logic [       BANKS-1:0] carry_take;
  logic [       BANKS-1:0] carry_busy;

  for (genvar source = 0; source < SOURCES; source++) begin : g_route
    logic [BANKS-1:0] to_bank;
    logic [FIXED-1:0] to_fixed;

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_lane
      if (BANK_MAP[bank].lanes[source] && !range_needed(bank, 6'(source))) begin : g_index
        assign to_bank[bank] = increments[source].valid &&
            BANK_MAP[bank].indices[increments[source].id[INDEX_W-1:0]];
      end else if (BANK_MAP[bank].lanes[source]) begin : g_taken
        assign to_bank[bank] = increments[source].valid && banked_id(
            increments[source].id
        ) && BANK_MAP[bank].indices[increments[source].id[INDEX_W-1:0]];
      end else begin : g_other
        assign to_bank[bank] = 1'b0;
      end
      assign bank_take[bank][source] = to_bank[bank];
    end

    // A lane whose every pulse has one place to go takes no id compare
    for (genvar slot = 0; slot < FIXED; slot++) begin : g_fixed_lane
      if (FIXED_MAP[slot].lanes[source] && destinations(6'(source)) == 1) begin : g_only
        assign to_fixed[slot] = increments[source].valid;
      end else if (FIXED_MAP[slot].lanes[source]) begin : g_taken
        assign to_fixed[slot] = increments[source].valid &&
            increments[source].id == FIXED_MAP[slot].id;
      end else begin : g_other
        assign to_fixed[slot] = 1'b0;
      end
      assign fixed_take[slot][source] = to_fixed[slot];
    end

    assign banked[source] = |to_bank;
    assign fixed[source]  = |to_fixed;
    assign queued[source] = increments[source].valid && !banked[source] && !fixed[source];
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    if (BANK_MAP[bank].lanes != '0) begin : g_built
      localparam int unsigned FIELDS = $countones(BANK_MAP[bank].indices);
      localparam int unsigned FIELD_W = (FIELDS > 1) ? $clog2(FIELDS) : 1;

      logic                     hit;
      logic [        ROW_W-1:0] hit_row;
      logic [BANK_AMOUNT_W-1:0] hit_amount    [FIELDS];
      logic [      FIELD_W-1:0] field_read;
      logic [      FIELD_W-1:0] field_carried;

      if ($countones(BANK_MAP[bank].lanes) >= (1 << BANK_AMOUNT_W)) begin : g_too_many_lanes
        $error("hfh_csr_stats: bank %0d has too many lanes", bank);
      end
      if (part_of(bank) > 1) begin : g_too_many_banks
        $error("hfh_csr_stats: bank %0d shares an index with two others", bank);
      end
      if (FIELDS == 0 || FIELDS > FIELDS_MAX) begin : g_bad_fields
        $error("hfh_csr_stats: bank %0d keeps %0d indices", bank, FIELDS);
      end

      logic [INDEX_W-1:0] field_index[FIELDS];
      logic [ FIELDS-1:0] read_match;

      always_comb begin
        hit     = |bank_take[bank];
        hit_row = '0;
        for (int source = 0; source < int'(SOURCES); source++) begin
          if (bank_take[bank][source]) begin
            hit_row = hit_row | channel_of(increments[source].id);
          end
        end
      end

      for (genvar field = 0; field < FIELDS; field++) begin : g_field
        localparam logic [INDEX_W-1:0] INDEX = INDEX_W'(index_of(bank, field));

        assign field_index[field] = INDEX;
        assign read_match[field]  = read_id[INDEX_W-1:0] == INDEX;

        always_comb begin
          hit_amount[field] = '0;
          for (int source = 0; source < int'(SOURCES); source++) begin
            if (bank_take[bank][source] && increments[source].id[INDEX_W-1:0] == INDEX) begin
              hit_amount[field] = hit_amount[field] + 1'b1;
            end
          end
        end
      end

      always_comb begin
        field_read = '0;
        for (int field = 0; field < int'(FIELDS); field++) begin
          if (read_match[field]) begin
            field_read = FIELD_W'(field);
          end
        end
      end

      assign carry_index[bank] = field_index[field_carried];

      hfh_csr_bank #(
          .ROWS      (CHANNELS),
          .FIELDS    (FIELDS),
          .AMOUNT_W  (BANK_AMOUNT_W),
          .LOW_W     (BANK_LOW_W),
          .CARRY_W   (BANK_CARRY_W),
          .WAIT_LIMIT(BANK_WAIT_LIMIT)
      ) u_bank (
          .clk           (clk),
          .rst_n         (rst_n),
          .hit           (hit),
          .hit_row       (hit_row),
          .hit_amount    (hit_amount),
          .sample_request(sample_request[bank]),
          .sample_row    (sample_row),
          .sample_field  (field_read),
          .sample_done   (sample_done[bank]),
          .sample_value  (sample_value[bank]),
          .drain_enable  (drain_enable[bank]),
          .carry_valid   (carry_valid[bank]),
          .carry_row     (carry_row[bank]),
          .carry_field   (field_carried),
          .carry_count   (carry_count[bank]),
          .carry_take    (carry_take[bank]),
          .carry_busy    (carry_busy[bank]),
          .clearing      (bank_clearing[bank])
      );

`ifdef HFH_ASSERT
      for (genvar source = 0; source < SOURCES; source++) begin : g_lane_assert
        assert property (@(posedge clk) disable iff (!rst_n) bank_take[bank][source] |-> channel_of(
            increments[source].id
        ) == hit_row)
        else $error("hfh_csr_stats: bank %0d took two counters in one cycle", bank);
      end
`endif
    end else begin : g_absent
      assign bank_clearing[bank] = 1'b0;
      assign sample_done[bank]   = 1'b0;
      assign sample_value[bank]  = '0;
      assign carry_valid[bank]   = 1'b0;
      assign carry_row[bank]     = '0;
      assign carry_count[bank]   = '0;
      assign carry_index[bank]   = '0;
      assign carry_busy[bank]    = 1'b0;
    end
  end

  // LANE QUEUES
  // A repeat of a held id adds to its entry, a new id takes the first free entry, and each turn
  // folds the head entry into the SRAM. An entry present when a host read arrives is marked, and
  // the read waits until every marked entry has been folded.
  // A build without queues never reads the heads
  /* verilator lint_off UNUSEDSIGNAL */
  pending_t               head_of   [SOURCES];
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   take      [SOURCES];
  logic     [SOURCES-1:0] lost;
  logic     [SOURCES-1:0] saturated;
  logic     [SOURCES-1:0] waiting;
  logic     [SOURCES-1:0] marked;
  logic                   mark_now;

  for (genvar source = 0; source < SOURCES; source++) begin : g_source
    localparam int unsigned DEPTH = depth_of(6'(source));

    if (DEPTH == 0) begin : g_none
      assign head_of[source]   = '0;
      assign waiting[source]   = 1'b0;
      assign marked[source]    = 1'b0;
      assign lost[source]      = queued[source];
      assign saturated[source] = 1'b0;
    end else begin : g_queue
      pending_t             slot         [DEPTH];
      logic     [DEPTH-1:0] slot_used;
      logic     [DEPTH-1:0] slot_mark;
      pending_t             shifted      [DEPTH];
      logic     [DEPTH-1:0] shifted_used;
      logic     [DEPTH-1:0] shifted_mark;
      pending_t             next_slot    [DEPTH];
      logic     [DEPTH-1:0] next_used;

      assign head_of[source] = slot[0];
      assign waiting[source] = slot_used[0];
      assign marked[source]  = |slot_mark;

      always_comb begin
        logic placed;

        // Head leaves on its turn
        for (int entry = 0; entry < int'(DEPTH); entry++) begin
          if (take[source]) begin
            shifted[entry]      = (entry == int'(DEPTH) - 1) ? '0 : slot[entry+1];
            shifted_used[entry] = (entry == int'(DEPTH) - 1) ? 1'b0 : slot_used[entry+1];
            shifted_mark[entry] = (entry == int'(DEPTH) - 1) ? 1'b0 : slot_mark[entry+1];
          end else begin
            shifted[entry]      = slot[entry];
            shifted_used[entry] = slot_used[entry];
            shifted_mark[entry] = slot_mark[entry];
          end
        end

        // Merge or append
        next_slot = shifted;
        next_used = shifted_used;
        placed    = 1'b0;
        if (queued[source]) begin
          for (int entry = 0; entry < int'(DEPTH); entry++) begin
            if (!placed && shifted_used[entry] && shifted[entry].id == increments[source].id
                && shifted[entry].amount != '1) begin
              next_slot[entry].amount = shifted[entry].amount + 1'b1;
              placed = 1'b1;
            end
          end
          for (int entry = 0; entry < int'(DEPTH); entry++) begin
            if (!placed && !shifted_used[entry]) begin
              next_slot[entry] = '{id: increments[source].id, amount: AMOUNT_W'(1)};
              next_used[entry] = 1'b1;
              placed = 1'b1;
            end
          end
        end
        lost[source] = queued[source] && !placed;
      end

      always_comb begin
        saturated[source] = 1'b0;
        for (int entry = 0; entry < int'(DEPTH); entry++) begin
          if (slot_used[entry] && slot[entry].amount == '1) begin
            saturated[source] = 1'b1;
          end
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_used <= '0;
          slot_mark <= '0;
          for (int entry = 0; entry < int'(DEPTH); entry++) begin
            slot[entry] <= '0;
          end
        end else begin
          slot_used <= next_used;
          slot_mark <= mark_now ? next_used : shifted_mark;
          slot      <= next_slot;
        end
      end
    end
  end

  // FIXED COUNTERS
  // A fixed counter adds the number of its lanes that name it in a cycle and hands the sum over
  // on its turn. It is marked for a host read like a queue entry.
  logic [   FIXED-1:0] fixed_waiting;
  logic [   FIXED-1:0] fixed_marked;
  logic [AMOUNT_W-1:0] fixed_amount    [FIXED];
  logic [   FIXED-1:0] fixed_turn;
  logic [   FIXED-1:0] fixed_saturated;

  for (genvar slot = 0; slot < FIXED; slot++) begin : g_fixed
    if (FIXED_MAP[slot].lanes != '0) begin : g_built
      localparam int unsigned LANES = $countones(FIXED_MAP[slot].lanes);
      localparam int unsigned HELD_W = $clog2(LANES * (TURN + 4) + 1);
      localparam int unsigned ARRIVAL_W = $clog2(LANES + 1);

      logic [   HELD_W-1:0] count;
      logic [ARRIVAL_W-1:0] arrivals;
      logic [   HELD_W-1:0] kept;
      logic [     HELD_W:0] next_count;
      logic                 mark;

      if (HELD_W > AMOUNT_W) begin : g_too_many_lanes
        $error("hfh_csr_stats: fixed counter %0d has too many lanes", slot);
      end

      always_comb begin
        arrivals = '0;
        for (int source = 0; source < int'(SOURCES); source++) begin
          arrivals = arrivals + ARRIVAL_W'(fixed_take[slot][source]);
        end
      end

      assign kept                  = fixed_turn[slot] ? '0 : count;
      assign next_count            = kept + (HELD_W + 1)'(arrivals);
      assign fixed_waiting[slot]   = count != '0;
      assign fixed_marked[slot]    = mark;
      assign fixed_amount[slot]    = AMOUNT_W'(count);
      assign fixed_saturated[slot] = next_count[HELD_W];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count <= '0;
          mark  <= 1'b0;
        end else begin
          count <= next_count[HELD_W-1:0];
          mark  <= mark_now ? (fixed_waiting[slot] && !fixed_turn[slot]) || fixed_take[slot] != '0 :
              mark && !fixed_turn[slot];
        end
      end
    end else begin : g_absent
      assign fixed_waiting[slot]   = 1'b0;
      assign fixed_marked[slot]    = 1'b0;
      assign fixed_amount[slot]    = '0;
      assign fixed_saturated[slot] = 1'b0;
    end
  end

  // TURN ORDER
  // The turn moves to the next party in every read phase. A party that asks takes its read and
  // write phases, and one that does not costs a single cycle. The turn waits on the host while
  // nobody else asks, so a read of an idle engine is not held for a whole round.
  typedef enum logic [1:0] {
    PHASE_CLEAR,
    PHASE_READ,
    PHASE_WRITE
  } phase_e;

  phase_e                 phase;
  logic     [PARTIES-1:0] requests;
  pending_t               party_head    [PARTIES];
  logic     [PARTY_W-1:0] turn;
  logic                   others_asking;
  logic                   host_turn;
  logic                   fold_turn;
  logic                   host_open;
  logic                   host_ready;
  logic     [  BANKS-1:0] read_banks;
  logic                   read_busy;

  // A read is open from its first cycle to its turn, and its turn waits for the marked entries
  assign mark_now = read_valid && !host_open && !read_busy;
  assign host_ready = read_valid && host_open && !(|marked) && !(|fixed_marked) &&
      !(|(carry_busy & read_banks));
  assign requests[HOST] = host_ready;
  assign others_asking = (requests & ~(PARTIES'(1) << HOST)) != '0;
  assign party_head[HOST] = '0;

  for (genvar source = 0; source < SOURCES; source++) begin : g_queue_turn
    if (depth_of(6'(source)) != 0) begin : g_built
      assign requests[queue_party(source)] = waiting[source];
      assign party_head[queue_party(source)] = head_of[source];
      assign take[source] = fold_turn && (turn == PARTY_W'(queue_party(source)));
    end else begin : g_absent
      assign take[source] = 1'b0;
    end
  end

  for (genvar slot = 0; slot < FIXED; slot++) begin : g_fixed_turn
    if (FIXED_MAP[slot].lanes != '0) begin : g_built
      assign requests[fixed_party(slot)] = fixed_waiting[slot];
      assign party_head[fixed_party(
              slot
          )] =
          '{id: FIXED_MAP[slot].id, amount: fixed_amount[slot]};
      assign fixed_turn[slot] = fold_turn && (turn == PARTY_W'(fixed_party(slot)));
    end else begin : g_absent
      assign fixed_turn[slot] = 1'b0;
    end
  end

  // A carry is worth 2**BANK_LOW_W
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_turn
    if (BANK_MAP[bank].lanes != '0) begin : g_built
      assign requests[bank_party(bank)] = carry_valid[bank];
      assign party_head[bank_party(
              bank
          )] =
          '{
              id: ID_W'(CHAN_STAT_BASE + 16 * carry_row[bank] + carry_index[bank]),
              amount: AMOUNT_W'(carry_count[bank])
          };
      assign carry_take[bank] = fold_turn && (turn == PARTY_W'(bank_party(bank)));
    end else begin : g_absent
      assign carry_take[bank] = 1'b0;
    end
  end

  assign host_turn  = (phase == PHASE_READ) && (turn == PARTY_W'(HOST)) && host_ready;
  assign fold_turn  = (phase == PHASE_READ) && (turn != PARTY_W'(HOST)) && requests[turn];
  assign read_ready = host_turn;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_open <= 1'b0;
    end else if (host_turn) begin
      host_open <= 1'b0;
    end else if (mark_now) begin
      host_open <= 1'b1;
    end
  end

  // READ-MODIFY-WRITE
  logic     [ID_W-1:0] clear_id;
  pending_t            head;
  logic                head_carry;
  pending_t            update;
  logic                update_carry;
  logic                update_valid;
  logic     [ID_W-1:0] ram_addr;
  logic                ram_enable;
  logic                ram_write;
  logic     [    63:0] ram_wdata;
  logic     [    63:0] ram_rdata;

  assign head       = party_head[turn];
  assign head_carry = turn >= PARTY_W'(BANK_FIRST) && turn != PARTY_W'(HOST);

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
        ram_write = update_valid;
        ram_addr = update.id;
        ram_wdata  = ram_rdata + (update_carry ? 64'(update.amount) << BANK_LOW_W :
            64'(update.amount));
      end
      // Unreachable, because phase is reset and takes named states only.
      // verilator coverage_off
      default: ;
      // verilator coverage_on
    endcase
  end

  // A read-mux cell is weighted as a few bits, so the counters take five deep macros, not nine
  hfh_ram_sp #(
      .DEPTH   (COUNTERS),
      .WIDTH   (64),
      .MUX_BITS(8)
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
      turn         <= '0;
      update       <= '0;
      update_carry <= 1'b0;
      update_valid <= 1'b0;
    end else begin
      unique case (phase)
        PHASE_CLEAR: begin
          clear_id <= clear_id + 1'b1;
          if (clear_id == ID_W'(COUNTERS - 1)) begin
            phase <= PHASE_READ;
          end
        end
        PHASE_READ: begin
          turn <= !others_asking ? PARTY_W'(HOST) : (turn == PARTY_W'(HOST)) ? '0 : turn + 1'b1;
          phase <= (host_turn || fold_turn) ? PHASE_WRITE : PHASE_READ;
          update_valid <= fold_turn;
          update <= head;
          update_carry <= head_carry;
        end
        PHASE_WRITE: begin
          phase        <= PHASE_READ;
          update_valid <= 1'b0;
        end
        // Unreachable, because phase is reset and takes named states only.
        // verilator coverage_off
        default: phase <= PHASE_READ;
        // verilator coverage_on
      endcase
    end
  end

  assign clearing = (phase == PHASE_CLEAR) || (|bank_clearing);

  // HOST READ
  // The SRAM word of the host turn already holds every entry marked at the request and every
  // carry of the counter's banks, whose drains stop from the request to the answer. The banks
  // are sampled from the turn on, when each first has a cycle without an increment, and the
  // parts are added.
  logic             stored_valid;
  logic [     63:0] stored;
  logic [BANKS-1:0] outstanding;
  logic [     63:0] part_value   [2];
  logic [     63:0] bank_part;
  logic             finish;
  logic             finishing;
  logic             read_banked;
  logic [BANKS-1:0] held_banks;
  logic             read_active;

  assign read_banked = banked_id(read_id);
  assign sample_row  = channel_of(read_id);
  assign finish      = stored_valid && (outstanding == '0) && !finishing;
  assign read_busy   = host_open || stored_valid || finishing || read_done || (outstanding != '0);

  always_comb begin
    for (int bank = 0; bank < int'(BANKS); bank++) begin
      read_banks[bank] = read_banked && BANK_MAP[bank].lanes != '0
          && BANK_MAP[bank].indices[read_id[INDEX_W-1:0]];
    end
  end

  assign sample_request = host_turn ? read_banks : '0;
  assign drain_enable   = read_active ? ~held_banks : '1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_active <= 1'b0;
      held_banks  <= '0;
    end else if (mark_now) begin
      read_active <= 1'b1;
      held_banks  <= read_banks;
    end else if (read_done) begin
      read_active <= 1'b0;
    end
  end

  // Bank samples by part
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
      for (int part = 0; part < 2; part++) begin
        part_value[part] <= '0;
      end
    end else begin
      outstanding <= (outstanding | sample_request) & ~sample_done;
      for (int part = 0; part < 2; part++) begin
        logic [BANK_COUNT_W-1:0] value;
        logic                    seen;
        value = '0;
        seen  = 1'b0;
        for (int bank = 0; bank < int'(BANKS); bank++) begin
          if (sample_done[bank] && part_of(bank) == part) begin
            value = value | sample_value[bank];
            seen  = 1'b1;
          end
        end
        if (host_turn) begin
          part_value[part] <= '0;
        end else if (seen) begin
          part_value[part] <= 64'(value);
        end
      end
    end
  end

  logic host_read_cycle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_read_cycle <= 1'b0;
      stored_valid    <= 1'b0;
      stored          <= '0;
      bank_part       <= '0;
      finishing       <= 1'b0;
      read_done       <= 1'b0;
    end else begin
      host_read_cycle <= host_turn;
      finishing       <= finish;
      read_done       <= finishing;
      if (host_read_cycle) begin
        stored       <= ram_rdata;
        stored_valid <= 1'b1;
      end else if (finish) begin
        stored_valid <= 1'b0;
      end
      if (finish) begin
        bank_part <= part_value[0] + part_value[1];
      end
      if (finishing) begin
        stored <= stored + bank_part;
      end
    end
  end

  assign read_data = stored;

  // ASSERTIONS
`ifdef HFH_ASSERT
  for (genvar source = 0; source < SOURCES; source++) begin : g_source_assert
    assert property (@(posedge clk) disable iff (!rst_n) !lost[source])
    else $error("hfh_csr_stats: source %0d lost an increment with all entries taken", source);
    assert property (@(posedge clk) disable iff (!rst_n) !saturated[source])
    else $error("hfh_csr_stats: source %0d saturated a queued count", source);
    assert property (@(posedge clk) disable iff (!rst_n) take[source] |-> waiting[source])
    else $error("hfh_csr_stats: turn of source %0d with an empty queue", source);
  end
  for (genvar source = 0; source < SOURCES; source++) begin : g_banked_assert
    assert property (@(posedge clk) disable iff (!rst_n) banked[source] |-> banked_id(
        increments[source].id
    ))
    else
      $error("hfh_csr_stats: source %0d pulsed a bank index outside the channel counters", source);
  end
  for (genvar source = 0; source < SOURCES; source++) begin : g_only_assert
    for (genvar slot = 0; slot < FIXED; slot++) begin : g_slot
      if (FIXED_MAP[slot].lanes[source] && destinations(6'(source)) == 1) begin : g_only
        assert property (@(posedge clk) disable iff (!rst_n) increments[source].valid |->
            increments[source].id == FIXED_MAP[slot].id)
        else $error("hfh_csr_stats: source %0d pulsed an id without a counter", source);
      end
    end
  end
  for (genvar slot = 0; slot < FIXED; slot++) begin : g_fixed_assert
    assert property (@(posedge clk) disable iff (!rst_n) !fixed_saturated[slot])
    else $error("hfh_csr_stats: fixed counter %0d saturated", slot);
    assert property (@(posedge clk) disable iff (!rst_n) fixed_turn[slot] |-> fixed_waiting[slot])
    else $error("hfh_csr_stats: turn of fixed counter %0d with nothing held", slot);
  end
  assert property (@(posedge clk) disable iff (!rst_n) read_valid && read_ready |-> read_id < ID_W'(COUNTERS))
  else $error("hfh_csr_stats: counter id out of range");
  assert property (@(posedge clk) disable iff (!rst_n) host_turn |-> !update_valid)
  else $error("hfh_csr_stats: host read overlaps a fold");
  assert property (@(posedge clk) disable iff (!rst_n) (sample_done & ~outstanding) == '0)
  else $error("hfh_csr_stats: bank sample nobody asked for");
  assert property (@(posedge clk) disable iff (!rst_n) read_valid && !read_ready |=> read_valid && $stable(
      read_id
  ))
  else $error("hfh_csr_stats: host read withdrawn");
  assert property (@(posedge clk) disable iff (!rst_n) phase == PHASE_WRITE |-> !host_turn && !fold_turn)
  else $error("hfh_csr_stats: turn taken in a write phase");
`endif

endmodule
