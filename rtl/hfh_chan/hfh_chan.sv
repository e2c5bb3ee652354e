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

  localparam int unsigned ROWS = CFG.match_entries;  // two slots a row, half the rows per hash
  localparam int unsigned HASH_W = $clog2(ROWS / 2);
  localparam int unsigned ROW_W = HASH_W + 1;
  localparam int unsigned STASH = 8;
  localparam int unsigned RAM_ROWS = ROWS + STASH / 2;  // rows, then a copy of the stash
  localparam int unsigned ADDR_W = $clog2(RAM_ROWS);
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

  typedef enum logic [3:0] {
    HOST_IDLE,
    HOST_READ_FIRST,
    HOST_READ_SECOND,
    HOST_CATCH,
    HOST_DECIDE,
    HOST_WRITE,
    HOST_READ_SLOT,
    HOST_SLOT_CATCH,
    HOST_ANSWER
  } host_state_e;

  if (ROWS < 8 || (1 << HASH_W) * 2 != ROWS || HASH_W > 6 || (1 << PORT_INDEX_W) != PORTS)
  begin : g_bad_size
    $error("hfh_chan: match_entries must be a power of two from 8 to 128, ports a power of two");
  end

  function automatic logic [HASH_W-1:0] row_hash(input match_key_t key, input logic side);
    logic [HASH_W-1:0] value;
    for (int bit_index = 0; bit_index < HASH_W; bit_index++) begin
      value[bit_index] = ^(key & HASH_MASKS[side][bit_index]);
    end
    return value;
  endfunction

  // SLOT RAMS
  // Each slot of a row has a RAM of its own, so a host write replaces one slot without reading
  // the row back first. Rows past the table keep a copy of the stash, two entries a row, which
  // only host reads use.
  logic               ram_enable;
  logic  [       1:0] ram_write;
  logic  [ADDR_W-1:0] ram_addr;
  slot_t              ram_wdata;
  slot_t              ram_rdata  [2];

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot
    hfh_ram_sp #(
        .DEPTH(RAM_ROWS),
        .WIDTH($bits(slot_t))
    ) u_slots (
        .clk   (clk),
        .enable(ram_enable && (ram_write == '0 || ram_write[slot])),
        .write (ram_write[slot]),
        .addr  (ram_addr),
        .wdata (ram_wdata),
        .rdata (ram_rdata[slot])
    );
  end

  // INITIALIZATION
  // Row contents have no reset, so every row is cleared once before the table serves anything.
  logic [ROW_W-1:0] init_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_row  <= '0;
      init_done <= 1'b0;
    end else if (!init_done) begin
      init_row  <= init_row + 1'b1;
      init_done <= (init_row == ROW_W'(ROWS - 1));
    end
  end

  // LOOKUP PIPELINE
  // A lookup holds the RAM for two cycles: the first half's row, then the second half's row. The
  // request is left waiting at its port until the lookup's last compare, so the key is read from
  // the port instead of a copy, and lookup_req_ready is a register.
  logic                     host_wants;
  logic                     host_waited;
  logic                     host_grant;
  logic                     start_ok;
  logic  [PORT_INDEX_W-1:0] rr_next;
  logic  [       PORTS-1:0] busy;
  logic  [       PORTS-1:0] candidate;
  logic  [       PORTS-1:0] grant;
  logic  [PORT_INDEX_W-1:0] grant_port;
  logic                     accepted;

  logic                     first_valid;
  logic  [PORT_INDEX_W-1:0] first_port;
  logic                     second_valid;
  logic                     third_valid;
  logic  [PORT_INDEX_W-1:0] third_port;
  logic                     third_hit;
  logic                     third_line;
  chan_t                    third_channel;

  assign start_ok = init_done && !first_valid && !(host_wants && host_waited);

  always_comb begin
    busy = '0;
    if (first_valid || second_valid) busy[first_port] = 1'b1;
    if (third_valid) busy[third_port] = 1'b1;
  end

  assign candidate = lookup_req_valid & ~busy;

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

  assign accepted = start_ok && (grant != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_next          <= '0;
      first_valid      <= 1'b0;
      second_valid     <= 1'b0;
      third_valid      <= 1'b0;
      lookup_req_ready <= '0;
    end else begin
      if (accepted) begin
        rr_next <= grant_port + 1'b1;
      end
      first_valid      <= accepted;
      second_valid     <= first_valid;
      third_valid      <= second_valid;
      lookup_req_ready <= '0;
      if (second_valid) begin
        lookup_req_ready[first_port] <= 1'b1;
      end
    end
  end

  // first_port is replaced at the earliest at the end of the second stage
  always_ff @(posedge clk) begin
    if (accepted) begin
      first_port <= grant_port;
    end
    third_port <= first_port;
  end

  // COMPARE
  // The row on the RAM output belongs to exactly one reader, a lookup in its second or third
  // stage or a host catch, so one set of comparators serves all of them. The stash is compared
  // half a key at a time: the high half in a lookup's second stage or at the host's first catch,
  // the low half in the third stage or at the second catch.
  localparam int unsigned HALF_W = MATCH_KEY_W / 2;

  host_state_e                    host_state;
  logic                           host_catch_first;
  logic                           host_catch_second;
  match_key_t                     host_key;
  host_op_e                       host_op;
  chan_t                          host_channel;
  logic                           host_line;
  logic        [     INDEX_W-1:0] host_index;
  logic        [PORT_INDEX_W-1:0] compare_port;
  match_key_t                     compare_key;
  logic        [             1:0] row_match;
  logic        [       STASH-1:0] stash_valid;
  stored_t     [       STASH-1:0] stash_entry;
  logic        [       STASH-1:0] high_match;
  logic        [       STASH-1:0] low_match;
  logic        [       STASH-1:0] lookup_high;  // high halves matched in the second stage
  logic        [       STASH-1:0] host_high;  // high halves matched at the first catch
  logic        [       STASH-1:0] stash_match;

  // A command stays on host_req until it is answered, so its fields are read from the port
  assign host_op      = host_req.op;
  assign host_key     = host_req.data[MATCH_KEY_W-1:0];
  assign host_channel = host_req.data[MATCH_KEY_W+:CHAN_W];
  assign host_line    = host_req.data[MATCH_KEY_W+CHAN_W];
  assign host_index   = host_req.addr[INDEX_W-1:0];

  assign compare_port = third_valid ? third_port : first_port;

  always_comb begin
    compare_key = {lookup_req[compare_port].address, lookup_req[compare_port].udp_port};
    if (host_catch_first || host_catch_second) begin
      compare_key = host_key;
    end
    for (int slot = 0; slot < 2; slot++) begin
      row_match[slot] = ram_rdata[slot].valid && (ram_rdata[slot].key == compare_key);
    end
    for (int entry = 0; entry < STASH; entry++) begin
      high_match[entry] = stash_valid[entry] &&
          (stash_entry[entry].key[MATCH_KEY_W-1:HALF_W] == compare_key[MATCH_KEY_W-1:HALF_W]);
      low_match[entry] = stash_entry[entry].key[HALF_W-1:0] == compare_key[HALF_W-1:0];
    end
    stash_match = (host_catch_second ? host_high : lookup_high) & low_match & stash_valid;
  end

  always_ff @(posedge clk) begin
    lookup_high <= high_match;
    if (host_catch_first) begin
      host_high <= high_match;
    end
  end

  // ANSWER
  lookup_rsp_t answer;
  lookup_rsp_t answer_reg;

  always_ff @(posedge clk) begin
    third_hit     <= row_match != '0;
    third_line    <= row_match[0] ? ram_rdata[0].line : ram_rdata[1].line;
    third_channel <= row_match[0] ? ram_rdata[0].channel : ram_rdata[1].channel;
  end

  always_comb begin
    answer         = '0;
    answer.hit     = third_hit || (row_match != '0) || (stash_match != '0);
    answer.line    = third_line;
    answer.channel = third_channel;
    if (!third_hit) begin
      if (row_match[0]) begin
        answer.line    = ram_rdata[0].line;
        answer.channel = ram_rdata[0].channel;
      end else if (row_match[1]) begin
        answer.line    = ram_rdata[1].line;
        answer.channel = ram_rdata[1].channel;
      end else begin
        answer.line    = 1'b0;
        answer.channel = '0;
        for (int entry = 0; entry < STASH; entry++) begin
          if (stash_match[entry]) begin
            answer.line    = stash_entry[entry].line;
            answer.channel = stash_entry[entry].channel;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_rsp_valid <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        lookup_rsp_valid[port] <= third_valid && (third_port == PORT_INDEX_W'(port));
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

  // HOST COMMANDS
  slot_t                      host_slot;
  logic         [        1:0] found_first;
  logic         [        1:0] found_second;
  logic         [        1:0] free_first;
  logic         [        1:0] free_second;
  logic         [  STASH-1:0] found_stash;
  logic         [  ROW_W-1:0] first_addr;
  logic         [  ROW_W-1:0] second_addr;
  logic         [ ADDR_W-1:0] write_row_addr;
  logic         [        1:0] write_slot;
  host_status_e               decided_status;
  logic         [INDEX_W-1:0] decided_index;
  logic                       count_full;

  assign host_slot = '{
          valid: (host_op == HOST_MATCH_INSERT),
          line: host_line,
          channel: host_channel,
          key: host_key
      };

  assign host_req_ready = (host_state == HOST_ANSWER);
  assign host_wants = (host_state == HOST_READ_FIRST) || (host_state == HOST_READ_SECOND) ||
      (host_state == HOST_WRITE) || (host_state == HOST_READ_SLOT);
  assign host_grant = host_wants && init_done && !first_valid && !second_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_waited <= 1'b0;
    end else begin
      host_waited <= host_wants && !host_grant;
    end
  end

  // RAM ACCESS SELECT
  // Lookups and the host share one pair of hash trees.
  match_key_t              hash_key;
  logic       [HASH_W-1:0] hash_first;
  logic       [HASH_W-1:0] hash_second;

  assign hash_key = (first_valid || second_valid) ?
      {lookup_req[first_port].address, lookup_req[first_port].udp_port} : host_key;
  assign hash_first = row_hash(hash_key, 1'b0);
  assign hash_second = row_hash(hash_key, 1'b1);

  always_comb begin
    ram_enable = 1'b0;
    ram_write  = '0;
    ram_addr   = '0;
    ram_wdata  = host_slot;
    if (!init_done) begin
      ram_enable = 1'b1;
      ram_write  = '1;
      ram_addr   = ADDR_W'(init_row);
      ram_wdata  = '0;
    end else if (first_valid) begin
      ram_enable = 1'b1;
      ram_addr   = ADDR_W'({1'b0, hash_first});
    end else if (second_valid) begin
      ram_enable = 1'b1;
      ram_addr   = ADDR_W'({1'b1, hash_second});
    end else if (host_grant) begin
      ram_enable = 1'b1;
      unique case (host_state)
        HOST_READ_FIRST:  ram_addr = ADDR_W'({1'b0, hash_first});
        HOST_READ_SECOND: ram_addr = ADDR_W'({1'b1, hash_second});
        HOST_READ_SLOT:   ram_addr = host_index[ADDR_W:1];
        default: begin
          ram_write = write_slot;
          ram_addr  = write_row_addr;
        end
      endcase
    end
  end

  // PLACEMENT
  // The key's own slot if it is present, else the emptier row (the first half on a tie) and its
  // lower free slot, else the lowest free stash entry. Keys never move once placed.
  logic         [  STASH-1:0] free_stash;
  logic         [STASH_W-1:0] found_entry;
  logic         [STASH_W-1:0] free_entry;
  logic                       found_row;
  logic                       plan_row;
  logic                       plan_second;
  logic                       plan_high;
  logic                       plan_stash;
  logic         [STASH_W-1:0] plan_entry;
  host_status_e               plan_status;

  assign found_row = (found_first != '0) || (found_second != '0);

  always_comb begin
    found_entry = '0;
    free_entry  = '0;
    for (int entry = STASH - 1; entry >= 0; entry--) begin
      free_stash[entry] = !stash_valid[entry];
      if (found_stash[entry]) found_entry = STASH_W'(entry);
      if (free_stash[entry]) free_entry = STASH_W'(entry);
    end
  end

  always_comb begin
    plan_row    = 1'b0;
    plan_second = 1'b0;
    plan_high   = 1'b0;
    plan_stash  = 1'b0;
    plan_entry  = found_entry;
    plan_status = HOST_OK;
    if (found_row) begin
      plan_row    = 1'b1;
      plan_second = (found_first == '0);
      plan_high   = plan_second ? found_second[1] : found_first[1];
    end else if (found_stash != '0) begin
      plan_stash = 1'b1;
    end else if (host_op == HOST_MATCH_DELETE) begin
      plan_status = HOST_NOT_FOUND;
    end else if ((free_first != '0) || (free_second != '0)) begin
      plan_row    = 1'b1;
      plan_second = (free_first == '0) || ($countones(free_second) > $countones(free_first));
      plan_high   = plan_second ? !free_second[0] : !free_first[0];
    end else if (free_stash != '0) begin
      plan_stash = 1'b1;
      plan_entry = free_entry;
    end else begin
      plan_status = HOST_FULL;
    end
  end

  // COMMAND SEQUENCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_state        <= HOST_IDLE;
      host_catch_first  <= 1'b0;
      host_catch_second <= 1'b0;
      host_rsp_valid    <= 1'b0;
      count_full        <= 1'b0;
      stash_valid       <= '0;
    end else begin
      host_catch_first  <= host_grant && (host_state == HOST_READ_FIRST);
      host_catch_second <= host_grant && (host_state == HOST_READ_SECOND);
      host_rsp_valid    <= 1'b0;
      count_full        <= 1'b0;

      unique case (host_state)
        HOST_IDLE: begin
          if (host_req_valid && init_done) begin
            if (host_req.op == HOST_MATCH_INSERT || host_req.op == HOST_MATCH_DELETE) begin
              host_state <= HOST_READ_FIRST;
            end else if (host_req.op == HOST_MATCH_READ &&
                         host_req.addr[INDEX_W-1:0] < INDEX_W'(2 * ROWS + STASH)) begin
              host_state <= HOST_READ_SLOT;
            end else begin
              host_state <= HOST_ANSWER;
            end
          end
        end

        HOST_READ_FIRST: begin
          if (host_grant) host_state <= HOST_READ_SECOND;
        end

        HOST_READ_SECOND: begin
          if (host_grant) host_state <= HOST_CATCH;
        end

        HOST_CATCH: host_state <= HOST_DECIDE;

        // A stash write waits while a lookup has compared only the high halves
        HOST_DECIDE: begin
          if (!second_valid) begin
            host_state <= (plan_row || plan_stash) ? HOST_WRITE : HOST_ANSWER;
            count_full <= (plan_status == HOST_FULL);
            if (plan_stash) begin
              stash_valid[plan_entry] <= host_slot.valid;
            end
          end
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

        default: host_state <= HOST_IDLE;
      endcase
    end
  end

  // Command fields, compare results and the planned write
  always_ff @(posedge clk) begin
    if (host_catch_first) begin
      found_first <= row_match;
      free_first  <= {!ram_rdata[1].valid, !ram_rdata[0].valid};
    end
    if (host_catch_second) begin
      found_second <= row_match;
      free_second  <= {!ram_rdata[1].valid, !ram_rdata[0].valid};
      found_stash  <= stash_match;
    end
    if (host_grant && (host_state == HOST_READ_FIRST)) begin
      first_addr <= ram_addr[ROW_W-1:0];
    end
    if (host_grant && (host_state == HOST_READ_SECOND)) begin
      second_addr <= ram_addr[ROW_W-1:0];
    end
    if (host_state == HOST_DECIDE) begin
      write_row_addr <= ADDR_W'(plan_second ? second_addr : first_addr);
      write_slot     <= {plan_high, !plan_high};
      if (plan_stash) begin
        write_row_addr <= ADDR_W'(ROWS) + ADDR_W'(plan_entry[STASH_W-1:1]);
        write_slot     <= {plan_entry[0], !plan_entry[0]};
      end
      decided_status <= plan_status;
      decided_index  <= plan_stash ? INDEX_W'(2 * ROWS) + INDEX_W'(plan_entry) :
          INDEX_W'({plan_second ? second_addr : first_addr, plan_high});
    end
  end

  // Stash contents have no reset, because only the valid bits say whether an entry is used
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < STASH; entry++) begin
      if (host_state == HOST_DECIDE && !second_valid && plan_stash &&
          plan_entry == STASH_W'(entry)) begin
        stash_entry[entry] <= '{line: host_line, channel: host_channel, key: host_key};
      end
    end
  end

  // RESPONSE
  // A slot read is answered from the RAM output in the cycle it arrives. The stash copy has no
  // reset, so the valid bit of a stash entry comes from the flops.
  logic slot_read;

  assign slot_read = (host_op == HOST_MATCH_READ) && (host_index < INDEX_W'(2 * ROWS + STASH));

  always_ff @(posedge clk) begin
    if (host_state == HOST_SLOT_CATCH) begin
      host_rsp <= '0;
      host_rsp.data[$bits(slot_t)-1:0] <= ram_rdata[host_index[0]];
      if (host_index >= INDEX_W'(2 * ROWS)) begin
        host_rsp.data[$bits(slot_t)-1] <= stash_valid[host_index[STASH_W-1:0]];
      end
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
  assert property (@(posedge clk) disable iff (!rst_n) !(first_valid && second_valid))
  else $error("hfh_chan: two lookups want the RAM in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lookup_req_ready))
  else $error("hfh_chan: more than one lookup accepted");

  assert property (@(posedge clk) disable iff (!rst_n) !(host_grant && (first_valid || second_valid)))
  else $error("hfh_chan: host access collides with a lookup");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {second_valid, third_valid, host_catch_first || host_catch_second}
  ))
  else $error("hfh_chan: two readers share the comparators");

  assert property (@(posedge clk) disable iff (!rst_n) host_wants |-> ##[0:4] host_grant)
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
