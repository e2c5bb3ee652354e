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

    input  logic           lookup_valid,
    input  logic           lookup_ready,
    input  logic           lookup_read,
    input  hfh_pkg::key_t  lookup_key,
    output logic           engine_hold,       // the engine owns the tables, lookup_ready is low
    output logic           engine_hold_next,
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

  typedef logic [BUCKET_W-1:0] bucket_t;
  typedef logic [SLOT_W-1:0] slot_index_t;

  localparam int unsigned ENTRY_W = $bits(slot_t);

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
    ENGINE_PROBE_WRITE,
    ENGINE_MOVE,
    ENGINE_MOVE_WRITE,
    ENGINE_DONE
  } engine_state_e;

  engine_state_e                     engine_state;
  engine_state_e                     state_next;
  logic                              op_delete_held;
  host_status_e                      done_status_next;

  // Key in motion and the table it goes to next. During a probe it holds the operation's key,
  // with motion_valid low because that key is not in the map yet.
  logic                              motion_valid;
  key_t                              motion_key;
  inst_t                             motion_instrument;
  logic                              motion_table;

  // Stash
  logic                              stash_valid       [ STASH];
  key_t                              stash_key         [ STASH];
  inst_t                             stash_instrument  [ STASH];

  // Move sequence
  logic          [       KICK_W-1:0] kicks;
  logic          [             15:0] lfsr;
  logic          [ENGINE_WAIT_W-1:0] engine_wait;
  bucket_t                           engine_bucket     [TABLES];

  // Table access
  // The engine reads only in a cycle with lookup_ready low, and writes in the next one, which
  // engine_hold keeps free of lookups. The hash input then needs no select from the port.
  logic                              engine_reading;
  logic                              engine_writing;
  logic                              engine_grant;

  assign op_ready = (engine_state == ENGINE_IDLE) && !init_busy;
  assign engine_reading = (engine_state == ENGINE_PROBE) || (engine_state == ENGINE_MOVE);
  assign engine_writing = (engine_state == ENGINE_PROBE_WRITE) ||
      (engine_state == ENGINE_MOVE_WRITE);
  assign engine_grant = engine_reading && !lookup_ready;

  // An access is asked for when the port is idle, or after ENGINE_WAIT_LIMIT - 1 refused cycles,
  // so that lookups keep the tables while keys arrive back to back.
  assign engine_hold_next = engine_grant ||
      (((state_next == ENGINE_PROBE) || (state_next == ENGINE_MOVE)) &&
       (!lookup_valid || engine_wait == ENGINE_WAIT_W'(ENGINE_WAIT_LIMIT - 1)));

  // BUCKET HASH
  key_t    hash_key;
  bucket_t hash_bucket[TABLES];

  assign hash_key = lookup_ready ? lookup_key : motion_key;

  for (genvar table_index = 0; table_index < TABLES; table_index++) begin : g_hash
    hfh_sym_hash #(
        .WHICH  (table_index),
        .BUCKETS(BUCKETS)
    ) u_hash (
        .key   (hash_key),
        .bucket(hash_bucket[table_index])
    );

    always_ff @(posedge clk) begin
      if (engine_grant) begin
        engine_bucket[table_index] <= hash_bucket[table_index];
      end
    end
  end

  // TABLE PORTS
  // Each slot has a RAM of its own, so a write replaces one slot and needs no read of its row.
  // Initialization clears only the valid bits, because nothing reads the rest of an empty slot.
  logic  [SLOTS-1:0] slot_write  [TABLES];
  slot_t             ram_wdata;
  slot_t             ram_rdata   [TABLES] [SLOTS];
  logic              write_valid;

  assign ram_wdata = '{
          valid: write_valid && !init_busy,
          instrument: motion_instrument,
          key: motion_key
      };

  for (genvar table_index = 0; table_index < TABLES; table_index++) begin : g_table
    bucket_t held_addr;
    bucket_t ram_addr;

    // The hash arrives late, so it passes only the last select and the others go ahead of it
    assign held_addr = init_busy ? init_bucket : engine_bucket[table_index];
    assign ram_addr  = (init_busy || engine_writing) ? held_addr : hash_bucket[table_index];

    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
      hfh_ram_sp #(
          .DEPTH(1 << BUCKET_W),  // one row of deep macros, so no read mux between rows
          .WIDTH(ENTRY_W)
      ) u_slot (
          .clk   (clk),
          .enable(init_busy || lookup_read || engine_grant || slot_write[table_index][slot]),
          .write (init_busy || slot_write[table_index][slot]),
          .addr  (ram_addr),
          .wdata (ram_wdata),
          .rdata (ram_rdata[table_index][slot])
      );
    end
  end

  // COMPARE
  // The tables, the stash and the key in motion are all compared in the cycle after the read.
  // The engine changes them only at the end of a write cycle, which never takes a key, so a
  // key sees every place as it was when its buckets were read.
  key_t                    compare_key;
  logic [       STASH-1:0] stash_hit;
  logic                    motion_hit;
  logic [TABLES*SLOTS-1:0] table_match;

  always_ff @(posedge clk) begin
    compare_key <= hash_key;
  end

  always_comb begin
    motion_hit        = motion_valid && (motion_key == compare_key);
    result_instrument = motion_hit ? motion_instrument : '0;
    for (int unsigned entry = 0; entry < STASH; entry++) begin
      stash_hit[entry] = stash_valid[entry] && (stash_key[entry] == compare_key);
      if (stash_hit[entry]) begin
        result_instrument = result_instrument | stash_instrument[entry];
      end
    end
    for (int unsigned table_index = 0; table_index < TABLES; table_index++) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        table_match[table_index*SLOTS+slot] = ram_rdata[table_index][slot].valid &&
            (ram_rdata[table_index][slot].key == compare_key);
        if (table_match[table_index*SLOTS+slot]) begin
          result_instrument = result_instrument | ram_rdata[table_index][slot].instrument;
        end
      end
    end
    result_hit = motion_hit || (stash_hit != '0) || (table_match != '0);
  end

  // ENGINE DECISIONS
  // A probe reads both buckets of the operation's key, a move the bucket the key in motion goes
  // to. The decision is taken when the rows arrive, and the write follows in the same cycle.
  logic        [  SLOTS-1:0] match             [TABLES];
  logic        [  SLOTS-1:0] free              [TABLES];
  slot_index_t               match_slot        [TABLES];
  slot_index_t               free_slot         [TABLES];
  logic        [STASH_W-1:0] stash_match_index;
  logic        [STASH_W-1:0] stash_free_index;
  logic                      stash_full;
  slot_index_t               victim_slot;
  logic                      victim_table;
  slot_t                     victim;

  assign victim_slot  = lfsr[SLOT_W-1:0];
  assign victim_table = (engine_state == ENGINE_MOVE_WRITE) && motion_table;
  assign victim       = ram_rdata[victim_table][victim_slot];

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
      if (stash_hit[entry]) stash_match_index = STASH_W'(entry);
      if (!stash_valid[entry]) begin
        stash_free_index = STASH_W'(entry);
        stash_full       = 1'b0;
      end
    end
  end

  // ENGINE SEQUENCE
  // Every write puts the key in motion into one slot: the operation's key after a probe, the
  // evicted key after a move. An eviction loads the victim into the key in motion on the same
  // clock edge, so a present key is always in exactly one place.
  logic                      write_go;
  logic                      write_table;
  slot_index_t               write_slot;
  logic                      evict;
  logic                      stash_write;
  logic                      stash_write_valid;
  logic        [STASH_W-1:0] stash_write_index;

  always_comb begin
    state_next        = engine_state;
    done_status_next  = done_status;
    write_go          = 1'b0;
    write_table       = 1'b0;
    write_slot        = victim_slot;
    write_valid       = 1'b1;
    evict             = 1'b0;
    stash_write       = 1'b0;
    stash_write_valid = 1'b1;
    stash_write_index = stash_match_index;

    unique case (engine_state)
      ENGINE_IDLE: begin
        if (op_valid && op_ready) state_next = ENGINE_PROBE;
      end

      ENGINE_PROBE: begin
        if (engine_grant) state_next = ENGINE_PROBE_WRITE;
      end

      ENGINE_PROBE_WRITE: begin
        done_status_next = HOST_OK;
        state_next       = ENGINE_DONE;
        write_valid      = !op_delete_held;
        if (match[0] != '0) begin
          write_go   = 1'b1;
          write_slot = match_slot[0];
        end else if (match[1] != '0) begin
          write_go    = 1'b1;
          write_table = 1'b1;
          write_slot  = match_slot[1];
        end else if (stash_hit != '0) begin
          stash_write       = 1'b1;
          stash_write_valid = !op_delete_held;
        end else if (op_delete_held) begin
          done_status_next = HOST_NOT_FOUND;
        end else if (free[0] != '0) begin
          write_go   = 1'b1;
          write_slot = free_slot[0];
        end else if (free[1] != '0) begin
          write_go    = 1'b1;
          write_table = 1'b1;
          write_slot  = free_slot[1];
        end else if (stash_full) begin
          done_status_next = HOST_FULL;
        end else begin
          write_go   = 1'b1;
          evict      = 1'b1;
          state_next = ENGINE_MOVE;
        end
      end

      ENGINE_MOVE: begin
        if (engine_grant) state_next = ENGINE_MOVE_WRITE;
      end

      // Past MAX_KICKS the key in motion parks in the stash, which had a free entry at the start
      ENGINE_MOVE_WRITE: begin
        state_next  = ENGINE_DONE;
        write_table = motion_table;
        if (free[motion_table] != '0) begin
          write_go   = 1'b1;
          write_slot = free_slot[motion_table];
        end else if (kicks == KICK_W'(MAX_KICKS)) begin
          stash_write       = 1'b1;
          stash_write_index = stash_free_index;
        end else begin
          write_go   = 1'b1;
          evict      = 1'b1;
          state_next = ENGINE_MOVE;
        end
      end

      default: state_next = ENGINE_IDLE;
    endcase

    for (int unsigned table_index = 0; table_index < TABLES; table_index++) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        slot_write[table_index][slot] = write_go && (write_table == 1'(table_index)) &&
            (write_slot == SLOT_W'(slot));
      end
    end
  end

  // Control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_state <= ENGINE_IDLE;
      engine_wait  <= '0;
      engine_hold  <= 1'b0;
      motion_valid <= 1'b0;
      lfsr         <= 16'hACE1;
      done_valid   <= 1'b0;
      for (int unsigned entry = 0; entry < STASH; entry++) begin
        stash_valid[entry] <= 1'b0;
      end
    end else begin
      engine_state <= state_next;
      engine_hold  <= engine_hold_next;
      done_valid   <= (engine_state == ENGINE_DONE);
      lfsr         <= {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
      if (engine_reading) begin
        engine_wait <= engine_grant ? '0 : engine_wait + 1'b1;
      end
      if (evict) begin
        motion_valid <= 1'b1;
      end else if (engine_state == ENGINE_MOVE_WRITE) begin
        motion_valid <= 1'b0;
      end
      if (stash_write) begin
        stash_valid[stash_write_index] <= stash_write_valid;
      end
    end
  end

  // Operation state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_status    <= HOST_OK;
      op_delete_held <= 1'b0;
      motion_table   <= 1'b0;
      kicks          <= '0;
    end else begin
      done_status <= done_status_next;
      if (op_valid && op_ready) begin
        op_delete_held <= op_delete;
      end
      if (evict) begin
        motion_table <= !write_table;
      end
      if (engine_state == ENGINE_PROBE_WRITE) begin
        kicks <= '0;
      end else if (engine_state == ENGINE_MOVE_WRITE && write_go) begin
        kicks <= kicks + 1'b1;
      end
    end
  end

  // Datapath state
  always_ff @(posedge clk) begin
    if (op_valid && op_ready) begin
      motion_key        <= op_key;
      motion_instrument <= op_instrument;
    end else if (evict) begin
      motion_key        <= victim.key;
      motion_instrument <= victim.instrument;
    end
    if (stash_write) begin
      stash_key[stash_write_index]        <= motion_key;
      stash_instrument[stash_write_index] <= motion_instrument;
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

  assert property (@(posedge clk) disable iff (!rst_n) !(engine_grant && lookup_read))
  else $error("hfh_sym_ticker: lookup issued while the engine reads the tables");
  assert property (@(posedge clk) disable iff (!rst_n) engine_writing |-> engine_hold && !lookup_read)
  else $error("hfh_sym_ticker: engine write not held free of lookups");
  assert property (@(posedge clk) disable iff (!rst_n) !(init_busy && lookup_read))
  else $error("hfh_sym_ticker: lookup during initialization");
  assert property (@(posedge clk) disable iff (!rst_n) lookup_read_held |-> $onehot0(
      {motion_hit, stash_hit, table_match}
  ))
  else $error("hfh_sym_ticker: ticker key present in two places");
  assert property (@(posedge clk) disable iff (!rst_n)
                   engine_wait <= ENGINE_WAIT_W'(ENGINE_WAIT_LIMIT))
  else $error("hfh_sym_ticker: engine wait past its limit");
  assert property (@(posedge clk) disable iff (!rst_n)
                   (engine_state == ENGINE_IDLE) |-> !motion_valid)
  else $error("hfh_sym_ticker: key left in motion after an operation");
  assert property (@(posedge clk) disable iff (!rst_n) evict |-> victim.valid)
  else $error("hfh_sym_ticker: empty slot taken as a victim");
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |=> !done_valid)
  else $error("hfh_sym_ticker: done longer than one cycle");
`endif

endmodule
