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
    slot_t high;  // slot 1
    slot_t low;   // slot 0
  } row_t;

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

  function automatic logic [1:0] slot_match(input row_t row, input match_key_t key);
    return {row.high.valid && (row.high.key == key), row.low.valid && (row.low.key == key)};
  endfunction

  // RAM PORT
  logic             ram_enable;
  logic             ram_write;
  logic [ROW_W-1:0] ram_addr;
  row_t             ram_wdata;
  row_t             ram_rdata;

  hfh_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH($bits(row_t))
  ) u_rows (
      .clk   (clk),
      .enable(ram_enable),
      .write (ram_write),
      .addr  (ram_addr),
      .wdata (ram_wdata),
      .rdata (ram_rdata)
  );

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

  // STASH
  slot_t                         stash         [STASH];

  // LOOKUP PIPELINE
  // A lookup holds the RAM for two cycles: the first half's row, then the second half's row.
  logic                          host_wants;
  logic                          host_waited;
  logic                          host_grant;
  logic                          start_ok;
  logic       [PORT_INDEX_W-1:0] rr_next;
  logic       [       PORTS-1:0] grant;
  logic       [PORT_INDEX_W-1:0] grant_port;
  logic                          accepted;
  match_key_t                    grant_key;

  logic                          first_valid;
  match_key_t                    first_key;
  logic       [PORT_INDEX_W-1:0] first_port;
  logic                          second_valid;
  match_key_t                    second_key;
  logic       [PORT_INDEX_W-1:0] second_port;
  logic                          third_valid;
  match_key_t                    third_key;
  logic       [PORT_INDEX_W-1:0] third_port;
  logic                          third_hit;
  logic                          third_line;
  chan_t                         third_channel;

  assign start_ok = init_done && !first_valid && !(host_wants && host_waited);

  always_comb begin
    grant      = '0;
    grant_port = '0;
    for (int offset = PORTS - 1; offset >= 0; offset--) begin
      logic [PORT_INDEX_W-1:0] port;
      port = rr_next + PORT_INDEX_W'(offset);
      if (lookup_req_valid[port]) begin
        grant       = '0;
        grant[port] = 1'b1;
        grant_port  = port;
      end
    end
  end

  assign lookup_req_ready = start_ok ? grant : '0;
  assign accepted = start_ok && (grant != '0);
  assign grant_key = {lookup_req[grant_port].address, lookup_req[grant_port].udp_port};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_next      <= '0;
      first_valid  <= 1'b0;
      second_valid <= 1'b0;
      third_valid  <= 1'b0;
    end else begin
      if (accepted) begin
        rr_next <= grant_port + 1'b1;
      end
      first_valid  <= accepted;
      second_valid <= first_valid;
      third_valid  <= second_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (accepted) begin
      first_key  <= grant_key;
      first_port <= grant_port;
    end
    second_key  <= first_key;
    second_port <= first_port;
    third_key   <= second_key;
    third_port  <= second_port;
  end

  // First half's row arrives while the lookup is in its second stage
  logic [1:0] early_match;

  assign early_match = slot_match(ram_rdata, second_key);

  always_ff @(posedge clk) begin
    third_hit     <= early_match != '0;
    third_line    <= early_match[0] ? ram_rdata.low.line : ram_rdata.high.line;
    third_channel <= early_match[0] ? ram_rdata.low.channel : ram_rdata.high.channel;
  end

  // Second half's row and the stash, then the answer
  logic        [      1:0] final_match;
  logic        [STASH-1:0] stash_match;
  lookup_rsp_t             answer;

  always_comb begin
    final_match = slot_match(ram_rdata, third_key);
    for (int entry = 0; entry < STASH; entry++) begin
      stash_match[entry] = stash[entry].valid && (stash[entry].key == third_key);
    end
    answer         = '0;
    answer.hit     = third_hit || (final_match != '0) || (stash_match != '0);
    answer.line    = third_line;
    answer.channel = third_channel;
    if (final_match[0]) begin
      answer.line    = ram_rdata.low.line;
      answer.channel = ram_rdata.low.channel;
    end else if (final_match[1]) begin
      answer.line    = ram_rdata.high.line;
      answer.channel = ram_rdata.high.channel;
    end
    for (int entry = 0; entry < STASH; entry++) begin
      if (stash_match[entry] && !third_hit && (final_match == '0)) begin
        answer.line    = stash[entry].line;
        answer.channel = stash[entry].channel;
      end
    end
    if (!answer.hit) begin
      answer.line    = 1'b0;
      answer.channel = '0;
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

  always_ff @(posedge clk) begin
    if (third_valid) begin
      for (int port = 0; port < PORTS; port++) begin
        lookup_rsp[port] <= answer;
      end
    end
  end

  // HOST COMMANDS
  host_state_e                host_state;
  host_op_e                   host_op;
  match_key_t                 host_key;
  chan_t                      host_channel;
  logic                       host_line;
  logic         [INDEX_W-1:0] host_index;
  slot_t                      host_slot;
  row_t                       host_first_row;
  row_t                       host_second_row;
  logic                       host_catch_first;
  logic                       host_catch_second;
  logic         [  ROW_W-1:0] first_addr;
  logic         [  ROW_W-1:0] second_addr;
  logic         [  ROW_W-1:0] write_row_addr;
  row_t                       write_row;
  host_status_e               decided_status;
  logic         [INDEX_W-1:0] decided_index;
  logic                       count_full;

  assign host_slot = '{valid: 1'b1, line: host_line, channel: host_channel, key: host_key};
  assign first_addr = {1'b0, row_hash(host_key, 1'b0)};
  assign second_addr = {1'b1, row_hash(host_key, 1'b1)};

  assign host_req_ready = init_done && (host_state == HOST_IDLE);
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
  always_comb begin
    ram_enable = 1'b0;
    ram_write  = 1'b0;
    ram_addr   = '0;
    ram_wdata  = '0;
    if (!init_done) begin
      ram_enable = 1'b1;
      ram_write  = 1'b1;
      ram_addr   = init_row;
    end else if (first_valid) begin
      ram_enable = 1'b1;
      ram_addr   = {1'b0, row_hash(first_key, 1'b0)};
    end else if (second_valid) begin
      ram_enable = 1'b1;
      ram_addr   = {1'b1, row_hash(second_key, 1'b1)};
    end else if (host_grant) begin
      ram_enable = 1'b1;
      unique case (host_state)
        HOST_READ_FIRST:  ram_addr = first_addr;
        HOST_READ_SECOND: ram_addr = second_addr;
        HOST_READ_SLOT:   ram_addr = host_index[ROW_W:1];
        default: begin
          ram_write = 1'b1;
          ram_addr  = write_row_addr;
          ram_wdata = write_row;
        end
      endcase
    end
  end

  // PLACEMENT
  // The key's own slot if it is present, else the emptier row (the first half on a tie) and its
  // lower free slot, else the lowest free stash entry. Keys never move once placed.
  logic         [        1:0] found_first;
  logic         [        1:0] found_second;
  logic         [        1:0] free_first;
  logic         [        1:0] free_second;
  logic         [  STASH-1:0] found_stash;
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
  row_t                       plan_data;

  assign found_first  = slot_match(host_first_row, host_key);
  assign found_second = slot_match(host_second_row, host_key);
  assign free_first   = {!host_first_row.high.valid, !host_first_row.low.valid};
  assign free_second  = {!host_second_row.high.valid, !host_second_row.low.valid};
  assign found_row    = (found_first != '0) || (found_second != '0);

  always_comb begin
    found_entry = '0;
    free_entry  = '0;
    for (int entry = STASH - 1; entry >= 0; entry--) begin
      found_stash[entry] = stash[entry].valid && (stash[entry].key == host_key);
      free_stash[entry]  = !stash[entry].valid;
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
      plan_second = (free_first == '0) ||
          ($countones(free_second) > $countones(free_first));
      plan_high   = plan_second ? !free_second[0] : !free_first[0];
    end else if (free_stash != '0) begin
      plan_stash = 1'b1;
      plan_entry = free_entry;
    end else begin
      plan_status = HOST_FULL;
    end

    plan_data = plan_second ? host_second_row : host_first_row;
    if (host_op == HOST_MATCH_INSERT) begin
      if (plan_high) plan_data.high = host_slot;
      else plan_data.low = host_slot;
    end else begin
      if (plan_high) plan_data.high.valid = 1'b0;
      else plan_data.low.valid = 1'b0;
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
      for (int entry = 0; entry < STASH; entry++) begin
        stash[entry] <= '0;
      end
    end else begin
      host_catch_first  <= host_grant &&
          ((host_state == HOST_READ_FIRST) || (host_state == HOST_READ_SLOT));
      host_catch_second <= host_grant && (host_state == HOST_READ_SECOND);
      host_rsp_valid <= 1'b0;
      count_full <= 1'b0;

      unique case (host_state)
        HOST_IDLE: begin
          if (host_req_valid && host_req_ready) begin
            if (host_req.op == HOST_MATCH_INSERT || host_req.op == HOST_MATCH_DELETE) begin
              host_state <= HOST_READ_FIRST;
            end else if (host_req.op == HOST_MATCH_READ &&
                         host_req.addr[INDEX_W-1:0] < INDEX_W'(2 * ROWS)) begin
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

        HOST_DECIDE: begin
          host_state <= plan_row ? HOST_WRITE : HOST_ANSWER;
          count_full <= (plan_status == HOST_FULL);
          if (plan_stash) begin
            if (host_op == HOST_MATCH_INSERT) begin
              stash[plan_entry] <= host_slot;
            end else begin
              stash[plan_entry].valid <= 1'b0;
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

  // Command fields, captured rows and the planned write
  always_ff @(posedge clk) begin
    if (host_req_valid && host_req_ready) begin
      host_op      <= host_req.op;
      host_key     <= host_req.data[MATCH_KEY_W-1:0];
      host_channel <= host_req.data[MATCH_KEY_W+:CHAN_W];
      host_line    <= host_req.data[MATCH_KEY_W+CHAN_W];
      host_index   <= host_req.addr[INDEX_W-1:0];
    end
    if (host_catch_first) host_first_row <= ram_rdata;
    if (host_catch_second) host_second_row <= ram_rdata;
    if (host_state == HOST_DECIDE) begin
      write_row <= plan_data;
      write_row_addr <= plan_second ? second_addr : first_addr;
      decided_status <= plan_status;
      decided_index  <= plan_stash ? INDEX_W'(2 * ROWS) + INDEX_W'(plan_entry) :
          INDEX_W'({plan_second ? second_addr : first_addr, plan_high});
    end
  end

  // ANSWER
  always_ff @(posedge clk) begin
    if (host_state == HOST_ANSWER) begin
      host_rsp <= '0;
      unique case (host_op)
        HOST_MATCH_INSERT, HOST_MATCH_DELETE: begin
          host_rsp.status <= decided_status;
          host_rsp.data[INDEX_W-1:0] <= decided_index;
        end
        HOST_MATCH_READ: begin
          if (host_index < INDEX_W'(2 * ROWS)) begin
            host_rsp.data[$bits(slot_t)-1:0] <= host_index[0] ? host_first_row.high :
                host_first_row.low;
          end else if (host_index < INDEX_W'(2 * ROWS + STASH)) begin
            host_rsp.data[$bits(slot_t)-1:0] <= stash[host_index[STASH_W-1:0]];
          end else begin
            host_rsp.status <= HOST_ERROR;
          end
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

  assert property (@(posedge clk) disable iff (!rst_n) host_wants |-> ##[0:4] host_grant)
  else $error("hfh_chan: host access starved");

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
