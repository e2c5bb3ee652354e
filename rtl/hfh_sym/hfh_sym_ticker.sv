// Ticker map: two single-port cuckoo tables of 4-slot buckets, a stash and a hitless insert engine.
module hfh_sym_ticker #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    localparam int unsigned SLOTS = 4,
    localparam int unsigned BUCKETS = CFG.ticker_slots / (2 * SLOTS),
    localparam int unsigned BUCKET_W = (BUCKETS > 1) ? $clog2(BUCKETS) : 1
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_busy,
    output logic init_busy_next,

    input  logic           lookup_read,
    input  hfh_pkg::key_t  lookup_key,
    output logic           engine_force,
    output logic           engine_force_next,
    output logic           result_hit,
    output hfh_pkg::inst_t result_instrument,

    input  logic                  op_valid,
    output logic                  op_ready,
    input  logic                  op_delete,
    input  hfh_pkg::key_t         op_key,
    input  hfh_pkg::inst_t        op_instrument,
    output logic                  done_valid,
    output hfh_pkg::host_status_e done_status
);

  import hfh_pkg::*;

  localparam int unsigned TABLES = 2;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned STASH = CFG.stash_entries;
  localparam int unsigned STASH_W = clog2_min1(STASH);
  localparam int unsigned MAX_KICKS = 64;
  localparam int unsigned KICK_W = $clog2(MAX_KICKS + 1);
  localparam int unsigned ENGINE_WAIT_LIMIT = 8;
  localparam int unsigned ENGINE_WAIT_W = $clog2(ENGINE_WAIT_LIMIT + 1);

  typedef struct packed {
    logic  valid;
    inst_t instrument;
    key_t  key;
  } slot_t;

  typedef slot_t [SLOTS-1:0] row_t;
  typedef logic [BUCKET_W-1:0] bucket_t;

  localparam int unsigned ROW_W = $bits(row_t);

  // RESET INITIALIZATION
  bucket_t init_bucket;

  assign init_busy_next = init_busy && (init_bucket != bucket_t'(BUCKETS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy   <= 1'b1;
      init_bucket <= '0;
    end else if (init_busy) begin
      init_bucket <= init_bucket + 1'b1;
      if (init_bucket == bucket_t'(BUCKETS - 1)) begin
        init_busy <= 1'b0;
      end
    end
  end

  // ENGINE STATE
  typedef enum logic [2:0] {
    ENGINE_IDLE,
    ENGINE_PROBE,
    ENGINE_PROBE_CAPTURE,
    ENGINE_MOVE_READ,
    ENGINE_MOVE_CAPTURE,
    ENGINE_WRITE,
    ENGINE_DONE
  } engine_state_e;

  typedef enum logic [1:0] {
    WRITE_PLAIN,  // the operation ends with this write
    WRITE_EVICT,  // the victim becomes the key in motion
    WRITE_SETTLE  // the key in motion lands, nothing moves on
  } write_kind_e;

  engine_state_e                     engine_state;
  logic                              op_delete_held;
  key_t                              op_key_held;
  inst_t                             op_instrument_held;
  host_status_e                      done_status_next;

  // Key in motion and the table it goes to next
  logic                              motion_valid;
  key_t                              motion_key;
  inst_t                             motion_instrument;
  logic                              motion_table;
  slot_t                             motion;

  // Stash
  logic                              stash_valid        [STASH];
  key_t                              stash_key          [STASH];
  inst_t                             stash_instrument   [STASH];

  // Move sequence
  logic          [       KICK_W-1:0] kicks;
  logic          [             15:0] lfsr;
  logic          [ENGINE_WAIT_W-1:0] engine_wait;
  row_t                              write_row;
  logic                              write_table;
  bucket_t                           write_bucket;
  write_kind_e                       write_kind;
  slot_t                             victim;

  // Table access
  logic                              engine_want;
  logic                              engine_grant;
  key_t                              engine_key;

  assign op_ready = (engine_state == ENGINE_IDLE) && !init_busy;
  assign engine_want  = (engine_state == ENGINE_PROBE) || (engine_state == ENGINE_MOVE_READ) ||
      (engine_state == ENGINE_WRITE);
  assign engine_force = engine_want && (engine_wait == ENGINE_WAIT_W'(ENGINE_WAIT_LIMIT));

  // The engine leaves a state that wants the table only when granted, and the grant clears the
  // wait, so the force follows one refused cycle at ENGINE_WAIT_LIMIT - 1.
  assign engine_force_next = engine_want && !engine_grant &&
      (engine_wait == ENGINE_WAIT_W'(ENGINE_WAIT_LIMIT - 1));
  assign engine_grant = engine_want && !lookup_read;
  assign engine_key   = ((engine_state == ENGINE_PROBE) || (engine_state == ENGINE_PROBE_CAPTURE)) ?
      op_key_held : motion_key;

  // BUCKET HASH
  // One pair of hash units serves the lookups and the engine, which only reads in cycles without
  // a lookup. The engine keeps the buckets of its last read for the write that follows, because a
  // lookup may hold the hash units in the cycle the write is staged.
  key_t    hash_key;
  bucket_t hash_bucket [TABLES];
  bucket_t engine_read_bucket[TABLES];

  assign hash_key = lookup_read ? lookup_key : engine_key;

  for (genvar table_index = 0; table_index < TABLES; table_index++) begin : g_hash
    hfh_sym_hash #(
        .WHICH  (table_index),
        .BUCKETS(BUCKETS)
    ) u_hash (
        .key   (hash_key),
        .bucket(hash_bucket[table_index])
    );

    always_ff @(posedge clk) begin
      if (engine_grant && (engine_state != ENGINE_WRITE)) begin
        engine_read_bucket[table_index] <= hash_bucket[table_index];
      end
    end
  end

  // TABLE PORTS
  logic    ram_enable[TABLES];
  logic    ram_write [TABLES];
  bucket_t ram_addr  [TABLES];
  row_t    ram_wdata [TABLES];
  row_t    ram_rdata [TABLES];

  for (genvar table_index = 0; table_index < TABLES; table_index++) begin : g_table
    logic engine_uses;

    always_comb begin
      unique case (engine_state)
        ENGINE_PROBE: engine_uses = 1'b1;
        ENGINE_MOVE_READ: engine_uses = (motion_table == 1'(table_index));
        ENGINE_WRITE: engine_uses = (write_table == 1'(table_index));
        default: engine_uses = 1'b0;
      endcase
    end

    assign ram_enable[table_index] = init_busy || lookup_read || (engine_grant && engine_uses);
    assign ram_write[table_index] = init_busy ||
        (!lookup_read && engine_uses && (engine_state == ENGINE_WRITE));
    assign ram_wdata[table_index] = init_busy ? '0 : write_row;

    always_comb begin
      if (init_busy) begin
        ram_addr[table_index] = init_bucket;
      end else if (engine_state == ENGINE_WRITE && !lookup_read) begin
        ram_addr[table_index] = write_bucket;
      end else begin
        ram_addr[table_index] = hash_bucket[table_index];
      end
    end

    hfh_ram_sp #(
        .DEPTH(1 << BUCKET_W),  // one row of deep macros, so no read mux between rows
        .WIDTH(ROW_W)
    ) u_table (
        .clk   (clk),
        .enable(ram_enable[table_index]),
        .write (ram_write[table_index]),
        .addr  (ram_addr[table_index]),
        .wdata (ram_wdata[table_index]),
        .rdata (ram_rdata[table_index])
    );
  end

  // LOOKUP
  // The stash and the key in motion are compared in the read cycle, so all four places are seen
  // at one instant and a key moved by the engine is never missed. A probe of the engine uses the
  // same comparators with the operation's key, in a cycle without a lookup.
  key_t                     compare_key;
  logic  [       STASH-1:0] stash_hit;
  logic                     motion_hit;
  logic  [       STASH-1:0] stash_hit_held;
  logic                     motion_hit_held;
  inst_t                    early_instrument;
  inst_t                    early_instrument_held;
  key_t                     compare_key_held;
  logic  [TABLES*SLOTS-1:0] table_match;

  assign compare_key = lookup_read ? lookup_key : op_key_held;

  always_comb begin
    motion_hit       = motion_valid && (motion_key == compare_key);
    early_instrument = motion_hit ? motion_instrument : '0;
    for (int unsigned entry = 0; entry < STASH; entry++) begin
      stash_hit[entry] = stash_valid[entry] && (stash_key[entry] == compare_key);
      if (stash_hit[entry]) begin
        early_instrument = early_instrument | stash_instrument[entry];
      end
    end
  end

  always_ff @(posedge clk) begin
    stash_hit_held        <= stash_hit;
    motion_hit_held       <= motion_hit;
    early_instrument_held <= early_instrument;
    compare_key_held      <= compare_key;
  end

  always_comb begin
    result_instrument = early_instrument_held;
    for (int unsigned table_index = 0; table_index < TABLES; table_index++) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        table_match[table_index*SLOTS+slot] = ram_rdata[table_index][slot].valid &&
            (ram_rdata[table_index][slot].key == compare_key_held);
        if (table_match[table_index*SLOTS+slot]) begin
          result_instrument = result_instrument | ram_rdata[table_index][slot].instrument;
        end
      end
    end
    result_hit = motion_hit_held || (stash_hit_held != '0) || (table_match != '0);
  end

  // ENGINE DECISIONS
  // A probe reads both buckets of the operation's key, a move reads the bucket the key in motion
  // goes to. The decision is taken in the cycle the row arrives.
  logic [  SLOTS-1:0] match             [TABLES];
  logic [  SLOTS-1:0] free              [TABLES];
  logic [ SLOT_W-1:0] match_slot        [TABLES];
  logic [ SLOT_W-1:0] free_slot         [TABLES];
  logic [STASH_W-1:0] stash_match_index;
  logic [STASH_W-1:0] stash_free_index;
  logic               stash_full;
  logic [ SLOT_W-1:0] victim_slot;

  assign victim_slot = lfsr[SLOT_W-1:0];

  always_comb begin
    for (int unsigned table_index = 0; table_index < TABLES; table_index++) begin
      match_slot[table_index] = '0;
      free_slot[table_index]  = '0;
      for (int slot = SLOTS - 1; slot >= 0; slot--) begin
        match[table_index][slot] = table_match[table_index*SLOTS+slot];
        free[table_index][slot]  = !ram_rdata[table_index][slot].valid;
        if (match[table_index][slot]) match_slot[table_index] = SLOT_W'(slot);
        if (free[table_index][slot]) free_slot[table_index] = SLOT_W'(slot);
      end
    end
    stash_match_index = '0;
    stash_free_index  = '0;
    stash_full        = 1'b1;
    for (int entry = STASH - 1; entry >= 0; entry--) begin
      if (stash_hit_held[entry]) stash_match_index = STASH_W'(entry);
      if (!stash_valid[entry]) begin
        stash_free_index = STASH_W'(entry);
        stash_full       = 1'b0;
      end
    end
  end

  // ENGINE SEQUENCE
  // Every row write replaces one slot of a row just read: the operation's key after a probe, the
  // key in motion after a move read.
  engine_state_e               state_next;
  logic                        motion_valid_next;
  logic          [  STASH-1:0] stash_valid_next;
  logic                        stash_write;
  logic          [STASH_W-1:0] stash_write_index;
  key_t                        stash_write_key;
  inst_t                       stash_write_instrument;
  logic                        motion_load;
  logic                        stage_write;
  logic                        stage_table;
  logic          [ SLOT_W-1:0] stage_slot;
  write_kind_e                 stage_kind;
  slot_t                       stage_content;
  row_t                        stage_source;
  row_t                        stage_row;
  slot_t                       stage_victim;

  assign motion = '{valid: motion_valid, instrument: motion_instrument, key: motion_key};

  always_comb begin
    state_next        = engine_state;
    motion_valid_next = motion_valid;
    for (int unsigned entry = 0; entry < STASH; entry++) begin
      stash_valid_next[entry] = stash_valid[entry];
    end
    stash_write = 1'b0;
    stash_write_index = stash_match_index;
    stash_write_key = op_key_held;
    stash_write_instrument = op_instrument_held;
    motion_load = 1'b0;
    stage_write = 1'b0;
    stage_table = 1'b0;
    stage_slot = victim_slot;
    stage_kind = WRITE_PLAIN;
    stage_content = '{valid: !op_delete_held, instrument: op_instrument_held, key: op_key_held};
    done_status_next = done_status;

    unique case (engine_state)
      ENGINE_IDLE: begin
        if (op_valid && op_ready) state_next = ENGINE_PROBE;
      end

      ENGINE_PROBE: begin
        if (engine_grant) state_next = ENGINE_PROBE_CAPTURE;
      end

      ENGINE_PROBE_CAPTURE: begin
        done_status_next = HOST_OK;
        state_next       = ENGINE_WRITE;
        stage_write      = 1'b1;
        if (match[0] != '0) begin
          stage_slot = match_slot[0];
        end else if (match[1] != '0) begin
          stage_table = 1'b1;
          stage_slot  = match_slot[1];
        end else if (stash_hit_held != '0) begin
          state_next                          = ENGINE_DONE;
          stage_write                         = 1'b0;
          stash_write                         = 1'b1;
          stash_valid_next[stash_match_index] = !op_delete_held;
        end else if (op_delete_held) begin
          state_next       = ENGINE_DONE;
          stage_write      = 1'b0;
          done_status_next = HOST_NOT_FOUND;
        end else if (free[0] != '0) begin
          stage_slot = free_slot[0];
        end else if (free[1] != '0) begin
          stage_table = 1'b1;
          stage_slot  = free_slot[1];
        end else if (stash_full) begin
          state_next       = ENGINE_DONE;
          stage_write      = 1'b0;
          done_status_next = HOST_FULL;
        end else begin
          stage_kind = WRITE_EVICT;
        end
      end

      ENGINE_MOVE_READ: begin
        if (engine_grant) state_next = ENGINE_MOVE_CAPTURE;
      end

      // Past MAX_KICKS the key in motion parks in the stash, which had a free entry at the start
      ENGINE_MOVE_CAPTURE: begin
        stage_table   = motion_table;
        stage_content = motion;
        if (free[motion_table] != '0) begin
          state_next  = ENGINE_WRITE;
          stage_write = 1'b1;
          stage_kind  = WRITE_SETTLE;
          stage_slot  = free_slot[motion_table];
        end else if (kicks == KICK_W'(MAX_KICKS)) begin
          state_next                         = ENGINE_DONE;
          motion_valid_next                  = 1'b0;
          stash_write                        = 1'b1;
          stash_write_index                  = stash_free_index;
          stash_write_key                    = motion_key;
          stash_write_instrument             = motion_instrument;
          stash_valid_next[stash_free_index] = 1'b1;
        end else begin
          state_next  = ENGINE_WRITE;
          stage_write = 1'b1;
          stage_kind  = WRITE_EVICT;
        end
      end

      // The row write and the change of the key in motion share one clock edge
      ENGINE_WRITE: begin
        if (engine_grant) begin
          unique case (write_kind)
            WRITE_EVICT: begin
              state_next        = ENGINE_MOVE_READ;
              motion_valid_next = victim.valid;
              motion_load       = 1'b1;
            end
            WRITE_SETTLE: begin
              state_next        = ENGINE_DONE;
              motion_valid_next = 1'b0;
            end
            default: state_next = ENGINE_DONE;
          endcase
        end
      end

      default: state_next = ENGINE_IDLE;
    endcase
  end

  // Slot replacement
  always_comb begin
    stage_source = ram_rdata[stage_table];
    stage_victim = stage_source[stage_slot];
    stage_row    = stage_source;
    stage_row[stage_slot] = stage_content;
  end

  // Control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_state <= ENGINE_IDLE;
      engine_wait  <= '0;
      motion_valid <= 1'b0;
      lfsr         <= 16'hACE1;
      done_valid   <= 1'b0;
      for (int unsigned entry = 0; entry < STASH; entry++) begin
        stash_valid[entry] <= 1'b0;
      end
    end else begin
      engine_state <= state_next;
      motion_valid <= motion_valid_next;
      done_valid   <= (engine_state == ENGINE_DONE);
      lfsr         <= {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
      if (engine_want) begin
        engine_wait <= engine_grant ? '0 : engine_wait + 1'b1;
      end
      for (int unsigned entry = 0; entry < STASH; entry++) begin
        stash_valid[entry] <= stash_valid_next[entry];
      end
    end
  end

  // Datapath state
  always_ff @(posedge clk) begin
    done_status <= done_status_next;
    if (op_valid && op_ready) begin
      op_delete_held     <= op_delete;
      op_key_held        <= op_key;
      op_instrument_held <= op_instrument;
    end
    if (stage_write) begin
      write_table  <= stage_table;
      write_bucket <= engine_read_bucket[stage_table];
      write_row    <= stage_row;
      write_kind   <= stage_kind;
      victim       <= stage_victim;
    end
    if (engine_state == ENGINE_PROBE_CAPTURE) begin
      kicks <= '0;
    end else if (engine_state == ENGINE_MOVE_CAPTURE && stage_write) begin
      kicks <= kicks + 1'b1;
    end
    if (motion_load) begin
      motion_key        <= victim.key;
      motion_instrument <= victim.instrument;
      motion_table      <= !write_table;
    end
    if (stash_write) begin
      stash_key[stash_write_index]        <= stash_write_key;
      stash_instrument[stash_write_index] <= stash_write_instrument;
    end
  end

  // ASSERTIONS
`ifdef HFH_ASSERT
  logic lookup_read_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_read_held <= 1'b0;
    end else begin
      lookup_read_held <= lookup_read;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !(engine_force && lookup_read))
  else $error("hfh_sym_ticker: lookup issued while the engine holds the tables");
  assert property (@(posedge clk) disable iff (!rst_n) !(init_busy && lookup_read))
  else $error("hfh_sym_ticker: lookup during initialization");
  assert property (@(posedge clk) disable iff (!rst_n) lookup_read_held |-> $onehot0(
      {motion_hit_held, stash_hit_held, table_match}
  ))
  else $error("hfh_sym_ticker: ticker key present in two places");
  assert property (@(posedge clk) disable iff (!rst_n)
                   engine_wait <= ENGINE_WAIT_W'(ENGINE_WAIT_LIMIT))
  else $error("hfh_sym_ticker: engine wait past its limit");
  assert property (@(posedge clk) disable iff (!rst_n)
                   (engine_state == ENGINE_IDLE) |-> !motion_valid)
  else $error("hfh_sym_ticker: key left in motion after an operation");
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |=> !done_valid)
  else $error("hfh_sym_ticker: done longer than one cycle");
`endif

endmodule
