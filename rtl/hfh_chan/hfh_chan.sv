// Channel match table from destination address and UDP port to channel and line.
module hfh_chan #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    parameter type lookup_req_t = hfh_pkg::chan_req_t,
    parameter type lookup_rsp_t = hfh_pkg::chan_rsp_t,
    parameter type table_req_t = hfh_pkg::host_req_t,
    parameter type table_rsp_t = hfh_pkg::host_rsp_t,
    localparam int unsigned PORTS = CFG.ports
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic               [PORTS-1:0] lookup_req_valid,
    output logic               [PORTS-1:0] lookup_req_ready,
    input  lookup_req_t        [PORTS-1:0] lookup_req,
    output logic               [PORTS-1:0] lookup_rsp_valid,
    output lookup_rsp_t        [PORTS-1:0] lookup_rsp,
    input  logic                           host_req_valid,
    output logic                           host_req_ready,
    input  table_req_t                     host_req,
    output logic                           host_rsp_valid,
    output table_rsp_t                     host_rsp,
    output logic                           init_done,
    output hfh_pkg::stat_inc_t             stat_inc
);

  import hfh_pkg::*;

  localparam int unsigned ROWS = CFG.match_entries;  // two slots a row, half the rows per bank
  localparam int unsigned BANK_ROWS = ROWS / 2;
  localparam int unsigned HASH_W = $clog2(BANK_ROWS);
  localparam int unsigned STASH = 8;
  localparam int unsigned STASH_W = $clog2(STASH);
  localparam int unsigned INDEX_W = 9;  // slot index in host requests and responses
  localparam int unsigned MATCH_KEY_W = 48;
  localparam int unsigned PORT_INDEX_W = (PORTS > 1) ? $clog2(PORTS) : 1;

  // Each hash bit is the parity of the key under one mask. The masks are random with full rank on
  // each 16-bit field of the key, so keys that differ in one field only still spread over the rows.
  localparam logic [MATCH_KEY_W-1:0] HASH_MASKS[2][6] = '{
      '{
          48'hb4f05bf05b25,
          48'heef589167314,
          48'he124dce825d7,
          48'h9c1e6f1eb3a5,
          48'h25eaefb5f6b8,
          48'hc17367ccb7cc
      },
      '{
          48'hb5c641026483,
          48'h783b0c7def51,
          48'h5350dd8a2a7b,
          48'h4ee789b77a30,
          48'h1b73d526005b,
          48'hd7ec3544fb14
      }
  };

  typedef logic [MATCH_KEY_W-1:0] match_key_t;

  typedef struct packed {
    logic       valid;
    logic       line;
    chan_t      channel;
    match_key_t key;
  } slot_t;

  typedef struct packed {
    logic       line;
    chan_t      channel;
    match_key_t key;
  } stored_t;

  localparam int unsigned SLOT_W = $bits(slot_t);

  typedef enum logic [3:0] {
    HOST_IDLE,
    HOST_READ_KEY,
    HOST_CATCH,
    HOST_DECIDE,
    HOST_WRITE,
    HOST_STASH_WRITE,
    HOST_READ_SLOT,
    HOST_SLOT_CATCH,
    HOST_STASH_READ,
    HOST_ANSWER
  } host_state_e;

  if (ROWS < 8 || (1 << HASH_W) * 2 != ROWS || HASH_W > 6 || (1 << PORT_INDEX_W) != PORTS)
  begin : g_bad_size
    $error("hfh_chan: match_entries must be a power of two from 8 to 128, ports a power of two");
  end

  function automatic logic [HASH_W-1:0] row_hash(input match_key_t key, input logic bank);
    logic [HASH_W-1:0] value;
    for (int bit_index = 0; bit_index < HASH_W; bit_index++) begin
      value[bit_index] = ^(key & HASH_MASKS[bank][bit_index]);
    end
    return value;
  endfunction

  // SLOT RAMS
  // Bank b holds the rows indexed by hash b, and each slot of a bank has a RAM of its own, so a
  // lookup reads all four candidate slots in one cycle and a host write replaces one slot without
  // reading its row first.
  localparam hfh_ram_pkg::plan_t SLOT_PLAN = hfh_ram_pkg::plan(BANK_ROWS, SLOT_W);
  localparam int unsigned SLOT_KIND = SLOT_PLAN.primary;

  logic  [       1:0] ram_enable[2];
  logic  [       1:0] ram_write [2];
  logic  [HASH_W-1:0] ram_addr  [2];
  slot_t              ram_wdata;
  slot_t              ram_rdata [2] [2];

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    for (genvar slot = 0; slot < 2; slot++) begin : g_slot
      // A full-size column is 3,584 bits, under the flop limit of the wrapper, so it is placed on
      // macros directly. Flops would cost most of the unit's cell budget.
      if (BANK_ROWS >= hfh_ram_pkg::MACROS[SLOT_KIND].depth && SLOT_PLAN.secondary_cols == 0)
      begin : g_macros
        hfh_ram_grid #(
            .KIND (SLOT_KIND),
            .DEPTH(BANK_ROWS),
            .WIDTH(SLOT_W)
        ) u_slots (
            .clk   (clk),
            .enable(ram_enable[bank][slot]),
            .write (ram_write[bank][slot]),
            .addr  (ram_addr[bank]),
            .wdata (ram_wdata),
            .rdata (ram_rdata[bank][slot])
        );
      end else begin : g_flops
        hfh_ram_sp #(
            .DEPTH(BANK_ROWS),
            .WIDTH(SLOT_W)
        ) u_slots (
            .clk   (clk),
            .enable(ram_enable[bank][slot]),
            .write (ram_write[bank][slot]),
            .addr  (ram_addr[bank]),
            .wdata (ram_wdata),
            .rdata (ram_rdata[bank][slot])
        );
      end
    end
  end

  // INITIALIZATION
  // Row contents have no reset, so every row is cleared once before the table serves anything.
  logic [HASH_W-1:0] init_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_row  <= '0;
      init_done <= 1'b0;
    end else if (!init_done) begin
      init_row  <= init_row + 1'b1;
      init_done <= (init_row == '1);
    end
  end

  // ARBITRATION
  // A port whose ready is high is finishing its lookup and is not taken again in that cycle.
  // A host access that has waited a cycle takes the RAMs ahead of the ports.
  host_state_e                    host_state;
  logic                           host_wants;
  logic                           host_waited;
  logic                           host_grant;
  logic        [PORT_INDEX_W-1:0] rr_next;
  logic        [       PORTS-1:0] candidate;
  logic        [       PORTS-1:0] grant;
  logic        [PORT_INDEX_W-1:0] grant_port;
  logic                           issue;

  assign candidate = lookup_req_valid & ~lookup_req_ready;
  assign host_wants = (host_state == HOST_READ_KEY) || (host_state == HOST_WRITE) ||
      (host_state == HOST_READ_SLOT);
  assign host_grant = host_wants && init_done && (candidate == '0 || host_waited);
  assign issue = init_done && !host_grant && (candidate != '0);

  always_comb begin
    grant      = '0;
    grant_port = '0;
    for (int offset = PORTS - 1; offset >= 0; offset--) begin
      logic [PORT_INDEX_W-1:0] port;
      port = rr_next + PORT_INDEX_W'(offset);
      if (candidate[port]) begin
        grant       = '0;
        grant[port] = 1'b1;
        grant_port  = port;
      end
    end
  end

  // KEY AND HASHES
  match_key_t               host_key;
  host_op_e                 host_op;
  chan_t                    host_channel;
  logic                     host_line;
  logic       [INDEX_W-1:0] host_index;
  match_key_t               issue_key;
  logic       [ HASH_W-1:0] issue_hash   [2];

  // A command stays on host_req until it is answered, so its fields are read from the port
  assign host_op = host_req.op;
  assign host_key = host_req.data[MATCH_KEY_W-1:0];
  assign host_channel = host_req.data[MATCH_KEY_W+:CHAN_W];
  assign host_line = host_req.data[MATCH_KEY_W+CHAN_W];
  assign host_index = host_req.addr[INDEX_W-1:0];

  assign issue_key = host_grant ? host_key :
      {lookup_req[grant_port].address, lookup_req[grant_port].udp_port};
  assign issue_hash[0] = row_hash(issue_key, 1'b0);
  assign issue_hash[1] = row_hash(issue_key, 1'b1);

  // RAM ACCESS
  logic              write_bank;
  logic              write_slot;
  logic [HASH_W-1:0] host_row   [2];  // candidate rows, or the row a slot read wants

  assign ram_wdata = '{
          valid: init_done && (host_op == HOST_MATCH_INSERT),
          line: host_line,
          channel: host_channel,
          key: host_key
      };

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      ram_enable[bank] = '0;
      ram_write[bank]  = '0;
      ram_addr[bank]   = issue_hash[bank];
      if (!init_done) begin
        ram_enable[bank] = '1;
        ram_write[bank]  = '1;
        ram_addr[bank]   = init_row;
      end else if (host_grant && host_state == HOST_WRITE) begin
        ram_enable[bank][write_slot] = (write_bank == 1'(bank));
        ram_write[bank][write_slot]  = 1'b1;
        ram_addr[bank]               = host_row[bank];
      end else if (host_grant && host_state == HOST_READ_SLOT) begin
        ram_enable[bank] = '1;
        ram_addr[bank]   = host_row[bank];
      end else if (issue || host_grant) begin
        ram_enable[bank] = '1;
      end
    end
  end

  // LOOKUP PIPELINE
  // Cycle 0 arbitrates and reads both banks, cycle 1 compares the four slots and the stash with
  // the registered key and raises the port's ready, and the answer leaves in cycle 2.
  logic                          compare_valid;
  logic       [PORT_INDEX_W-1:0] compare_port;
  match_key_t                    compare_key;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_next          <= '0;
      compare_valid    <= 1'b0;
      lookup_req_ready <= '0;
      host_waited      <= 1'b0;
    end else begin
      if (issue) begin
        rr_next <= grant_port + 1'b1;
      end
      compare_valid    <= issue;
      lookup_req_ready <= issue ? grant : '0;
      host_waited      <= host_wants && !host_grant;
    end
  end

  always_ff @(posedge clk) begin
    compare_port <= grant_port;
    compare_key  <= issue_key;
  end

  // STASH RING
  // The stash entries move one place along a ring every cycle, and only place 0 is ever loaded,
  // so no entry needs a hold multiplexer or a read select. Entry e sits in place 0 when turn is
  // e. A host read of entry e waits for that cycle and a write for the cycle before it, at most
  // seven. A lookup compares every place, so the motion does not matter to it.
  logic    [STASH_W-1:0] turn;
  logic    [  STASH-1:0] ring_valid;
  stored_t [  STASH-1:0] ring;
  logic                  ring_load;
  logic                  ring_load_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn       <= '0;
      ring_valid <= '0;
    end else begin
      turn       <= turn + 1'b1;
      ring_valid <= {ring_valid[STASH-2:0], ring_load ? ring_load_valid : ring_valid[STASH-1]};
    end
  end

  // Entry contents have no reset, because only the valid bits say whether an entry is used
  always_ff @(posedge clk) begin
    ring[STASH-1:1] <= ring[STASH-2:0];
    ring[0] <= ring_load ?
    '{line: host_line, channel: host_channel, key: host_key}
    : ring[STASH-1];
  end

  // COMPARE
  // The RAM outputs and the registered key belong to a lookup, or to a host command in the cycle
  // after its key read, so one set of comparators serves both.
  logic [      3:0] row_match;  // bank 0 slot 0, bank 0 slot 1, bank 1 slot 0, ...
  logic [      3:0] row_free;
  logic [STASH-1:0] stash_match;  // by ring place

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      for (int slot = 0; slot < 2; slot++) begin
        row_match[2*bank+slot] = ram_rdata[bank][slot].valid &&
            (ram_rdata[bank][slot].key == compare_key);
        row_free[2*bank+slot] = !ram_rdata[bank][slot].valid;
      end
    end
    for (int place = 0; place < STASH; place++) begin
      stash_match[place] = ring_valid[place] && (ring[place].key == compare_key);
    end
  end

  // ANSWER
  // A key is held in at most one place, so the answer is an and-or of the matching entries.
  lookup_rsp_t answer;
  lookup_rsp_t answer_reg;

  always_comb begin
    answer     = '0;
    answer.hit = (row_match != '0) || (stash_match != '0);
    for (int bank = 0; bank < 2; bank++) begin
      for (int slot = 0; slot < 2; slot++) begin
        if (row_match[2*bank+slot]) begin
          answer.line    = answer.line | ram_rdata[bank][slot].line;
          answer.channel = answer.channel | ram_rdata[bank][slot].channel;
        end
      end
    end
    for (int place = 0; place < STASH; place++) begin
      if (stash_match[place]) begin
        answer.line    = answer.line | ring[place].line;
        answer.channel = answer.channel | ring[place].channel;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_rsp_valid <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        lookup_rsp_valid[port] <= compare_valid && (compare_port == PORT_INDEX_W'(port));
      end
    end
  end

  // Every port sees the same answer register, and only its own valid
  always_ff @(posedge clk) begin
    answer_reg <= answer;
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_answer
    assign lookup_rsp[port] = answer_reg;
  end

  // PLACEMENT
  // The key's own slot if it is present, else the emptier row (bank 0 on a tie) and its lower
  // free slot, else the lowest free stash entry. Keys never move once placed. Ring places are
  // turned into entry numbers here: place p holds entry turn - p.
  logic         [        3:0] found_row;
  logic         [        3:0] free_row;
  logic                       found_stash;
  logic         [STASH_W-1:0] found_place;
  logic         [STASH_W-1:0] found_entry;
  logic         [  STASH-1:0] entry_valid;
  logic         [STASH_W-1:0] free_entry;
  logic                       plan_row;
  logic                       plan_bank;
  logic                       plan_slot;
  logic                       plan_stash;
  logic         [STASH_W-1:0] plan_entry;
  logic         [STASH_W-1:0] stash_entry;  // entry a host write or read waits for
  host_status_e               plan_status;
  host_status_e               decided_status;
  logic         [INDEX_W-1:0] decided_index;
  logic                       count_full;

  always_comb begin
    found_place = '0;
    for (int place = 0; place < STASH; place++) begin
      if (stash_match[place]) found_place = STASH_W'(place);
    end
  end

  always_comb begin
    free_entry = '0;
    for (int entry = STASH - 1; entry >= 0; entry--) begin
      entry_valid[entry] = ring_valid[STASH_W'(turn-STASH_W'(entry))];
      if (!entry_valid[entry]) free_entry = STASH_W'(entry);
    end
  end

  always_comb begin
    plan_row    = 1'b0;
    plan_bank   = 1'b0;
    plan_slot   = 1'b0;
    plan_stash  = 1'b0;
    plan_entry  = found_entry;
    plan_status = HOST_OK;
    if (found_row != '0) begin
      plan_row  = 1'b1;
      plan_bank = (found_row[1:0] == '0);
      plan_slot = found_row[1] || found_row[3];
    end else if (found_stash) begin
      plan_stash = 1'b1;
    end else if (host_op == HOST_MATCH_DELETE) begin
      plan_status = HOST_NOT_FOUND;
    end else if (free_row != '0) begin
      plan_row  = 1'b1;
      plan_bank = (free_row[1:0] == '0) || (free_row[3:2] == 2'b11 && free_row[1:0] != 2'b11);
      plan_slot = plan_bank ? !free_row[2] : !free_row[0];
    end else if (entry_valid != '1) begin
      plan_stash = 1'b1;
      plan_entry = free_entry;
    end else begin
      plan_status = HOST_FULL;
    end
  end

  // COMMAND SEQUENCE
  logic host_channel_legal;

  assign host_channel_legal = (32'(host_channel) < CFG.channels);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_state     <= HOST_IDLE;
      host_rsp_valid <= 1'b0;
      count_full     <= 1'b0;
    end else begin
      host_rsp_valid <= 1'b0;
      count_full     <= 1'b0;

      unique case (host_state)
        HOST_IDLE: begin
          if (host_req_valid && init_done) begin
            if (host_req.op == HOST_MATCH_INSERT && !host_channel_legal) begin
              host_state <= HOST_ANSWER;
            end else if (host_req.op == HOST_MATCH_INSERT || host_req.op == HOST_MATCH_DELETE) begin
              host_state <= HOST_READ_KEY;
            end else if (host_req.op == HOST_MATCH_READ &&
                         host_req.addr[INDEX_W-1:0] < INDEX_W'(2 * ROWS)) begin
              host_state <= HOST_READ_SLOT;
            end else if (host_req.op == HOST_MATCH_READ &&
                         host_req.addr[INDEX_W-1:0] < INDEX_W'(2 * ROWS + STASH)) begin
              host_state <= HOST_STASH_READ;
            end else begin
              host_state <= HOST_ANSWER;
            end
          end
        end

        HOST_READ_KEY: begin
          if (host_grant) host_state <= HOST_CATCH;
        end

        HOST_CATCH: host_state <= HOST_DECIDE;

        HOST_DECIDE: begin
          host_state <= plan_row ? HOST_WRITE : plan_stash ? HOST_STASH_WRITE : HOST_ANSWER;
          count_full <= (plan_status == HOST_FULL);
        end

        HOST_STASH_WRITE: begin
          if (ring_load) host_state <= HOST_ANSWER;
        end

        HOST_STASH_READ: begin
          if (turn == stash_entry) host_state <= HOST_ANSWER;
        end

        HOST_WRITE: begin
          if (host_grant) host_state <= HOST_ANSWER;
        end

        HOST_READ_SLOT: begin
          if (host_grant) host_state <= HOST_SLOT_CATCH;
        end

        HOST_SLOT_CATCH: host_state <= HOST_ANSWER;

        HOST_ANSWER: begin
          host_state     <= HOST_IDLE;
          host_rsp_valid <= 1'b1;
        end

        // Unreachable, because host_state is reset and takes named states only.
        // verilator coverage_off
        default: host_state <= HOST_IDLE;
        // verilator coverage_on
      endcase
    end
  end

  assign host_req_ready = (host_state == HOST_ANSWER);

  // Candidate rows, compare results and the planned write
  always_ff @(posedge clk) begin
    if (host_state == HOST_IDLE) begin
      host_row[0] <= host_index[HASH_W:1];
      host_row[1] <= host_index[HASH_W:1];
    end else if (host_grant && host_state == HOST_READ_KEY) begin
      host_row <= issue_hash;
    end
    if (host_state == HOST_CATCH) begin
      found_row   <= row_match;
      free_row    <= row_free;
      found_stash <= stash_match != '0;
      found_entry <= turn - found_place;
    end
    if (host_state == HOST_IDLE) begin
      stash_entry <= host_index[STASH_W-1:0];
    end else if (host_state == HOST_DECIDE) begin
      stash_entry <= plan_entry;
    end
    // An insert that skips the key read answers with this
    if (host_state == HOST_IDLE) begin
      decided_status <= HOST_ERROR;
      decided_index  <= '0;
    end
    if (host_state == HOST_DECIDE) begin
      write_bank <= plan_bank;
      write_slot <= plan_slot;
      decided_status <= plan_status;
      decided_index  <= plan_stash ? INDEX_W'(2 * ROWS) + INDEX_W'(plan_entry) :
          INDEX_W'({plan_bank, host_row[plan_bank], plan_slot});
    end
  end

  assign ring_load = (host_state == HOST_STASH_WRITE) && (turn + 1'b1 == stash_entry);
  assign ring_load_valid = (host_op == HOST_MATCH_INSERT);

  // RESPONSE
  // A slot read is answered from the RAM output in the cycle it arrives, and a stash read from
  // ring place 0 in the cycle its entry is there.
  logic slot_read;
  logic read_bank;
  logic read_slot;

  assign slot_read = (host_op == HOST_MATCH_READ) && (host_index < INDEX_W'(2 * ROWS + STASH));
  assign read_bank = host_index[HASH_W+1];
  assign read_slot = host_index[0];

  always_ff @(posedge clk) begin
    if (host_state == HOST_SLOT_CATCH) begin
      host_rsp <= '0;
      host_rsp.data[SLOT_W-1:0] <= ram_rdata[read_bank][read_slot];
    end else if (host_state == HOST_STASH_READ && turn == stash_entry) begin
      host_rsp <= '0;
      host_rsp.data[SLOT_W-1:0] <= {ring_valid[0], ring[0]};
    end else if (host_state == HOST_ANSWER && !slot_read) begin
      host_rsp <= '0;
      unique case (host_op)
        HOST_MATCH_INSERT, HOST_MATCH_DELETE: begin
          host_rsp.status <= decided_status;
          host_rsp.data[INDEX_W-1:0] <= decided_index;
        end
        default: host_rsp.status <= HOST_ERROR;
      endcase
    end
  end

  // STATISTICS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_inc <= '0;
    end else begin
      stat_inc.valid <= count_full;
      stat_inc.id    <= STAT_ID_W'(GLOBAL_STAT_BASE + STAT_MATCH_FULL);
    end
  end

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n) !(issue && host_grant))
  else $error("hfh_chan: lookup and host access in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lookup_req_ready))
  else $error("hfh_chan: more than one lookup accepted");

  assert property (@(posedge clk) disable iff (!rst_n) !(compare_valid && host_state == HOST_CATCH))
  else $error("hfh_chan: lookup and host command share the comparators");

  assert property (@(posedge clk) disable iff (!rst_n) compare_valid |-> $onehot0(
      {row_match, stash_match}
  ))
  else $error("hfh_chan: key held in two places");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(stash_match))
  else $error("hfh_chan: key held in two stash entries");

  assert property (@(posedge clk) disable iff (!rst_n) host_wants |-> ##[0:1] host_grant)
  else $error("hfh_chan: host access starved");

  assert property (@(posedge clk) disable iff (!rst_n) (lookup_req_ready & ~lookup_req_valid) == '0)
  else $error("hfh_chan: lookup finished for a port that withdrew its request");

  assert property (@(posedge clk) disable iff (!rst_n)
      host_state != HOST_IDLE |-> host_req_valid && $stable(
      host_req
  ))
  else $error("hfh_chan: host command withdrawn or changed before its answer");

  for (genvar port = 0; port < PORTS; port++) begin : g_port_checks
    assert property (@(posedge clk) disable iff (!rst_n)
        lookup_req_valid[port] && !lookup_req_ready[port] |=> lookup_req_valid[port] &&
        $stable(
        lookup_req[port]
    ))
    else $error("hfh_chan: port %0d dropped or changed a waiting request", port);
  end
`endif

endmodule
