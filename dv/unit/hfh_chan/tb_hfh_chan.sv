// Unit testbench of the channel match table.

module tb_hfh_chan;

  import hfh_pkg::*;

  localparam int unsigned HALF = 833;
  localparam int unsigned WATCHDOG = 400_000;
  localparam int unsigned ROWS = HFH_CFG.match_entries;
  localparam int unsigned CHANNELS = HFH_CFG.channels;
  localparam int unsigned HASH_W = $clog2(ROWS / 2);
  localparam int unsigned STASH = 8;
  localparam int unsigned SLOTS = 2 * ROWS + STASH;
  localparam int unsigned MAX_WAIT = 24;  // cycles a held lookup may wait for acceptance

  // Hash masks of the specification, bit 0 first
  localparam logic [47:0] MASKS[2][6] = '{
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

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned seed = 1;
  longint cycle = 0;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
  end

  always #(HALF) clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string text);
    $fatal(1, "FAIL: %s (cycle %0d)", text, cycle);
  endtask

  // DUT
  logic [PORTS-1:0] req_valid = '0;
  logic [PORTS-1:0] req_ready;
  chan_req_t [PORTS-1:0] req = '0;
  logic [PORTS-1:0] rsp_valid;
  chan_rsp_t [PORTS-1:0] rsp;
  logic host_req_valid = 1'b0;
  logic host_req_ready;
  host_req_t host_req = '0;
  logic host_rsp_valid;
  host_rsp_t host_rsp;
  logic init_done;
  stat_inc_t stat_inc;

  hfh_chan dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .lookup_req_valid(req_valid),
      .lookup_req_ready(req_ready),
      .lookup_req      (req),
      .lookup_rsp_valid(rsp_valid),
      .lookup_rsp      (rsp),
      .host_req_valid  (host_req_valid),
      .host_req_ready  (host_req_ready),
      .host_req        (host_req),
      .host_rsp_valid  (host_rsp_valid),
      .host_rsp        (host_rsp),
      .init_done       (init_done),
      .stat_inc        (stat_inc)
  );

  // TABLE MODEL
  // Slots 0 to 2 * ROWS - 1 are row slots (row = index / 2), then the stash entries.
  typedef struct packed {
    logic        valid;
    logic        line;
    chan_t       channel;
    logic [47:0] key;
  } slot_t;

  slot_t model[SLOTS];
  int unsigned full_refusals = 0;

  function automatic int unsigned hash(logic [47:0] key, int unsigned side);
    int unsigned value = 0;
    for (int i = 0; i < HASH_W; i++) value |= (^(key & MASKS[side][i])) << i;
    return value;
  endfunction

  function automatic void model_clear();
    for (int i = 0; i < SLOTS; i++) model[i] = '0;
  endfunction

  function automatic int model_find(logic [47:0] key);
    int unsigned rows[2] = '{hash(key, 0), ROWS / 2 + hash(key, 1)};
    for (int side = 0; side < 2; side++) begin
      for (int slot = 0; slot < 2; slot++) begin
        if (model[2*rows[side]+slot].valid && model[2*rows[side]+slot].key == key) begin
          return 2 * rows[side] + slot;
        end
      end
    end
    for (int entry = 0; entry < STASH; entry++) begin
      if (model[2*ROWS+entry].valid && model[2*ROWS+entry].key == key) return 2 * ROWS + entry;
    end
    return -1;
  endfunction

  // Returns the slot used, or -1 when the table refuses the key
  function automatic int model_insert(logic [47:0] key, chan_t channel, logic line);
    int unsigned rows[2] = '{hash(key, 0), ROWS / 2 + hash(key, 1)};
    int unsigned used[2];
    int place = model_find(key);
    if (place < 0) begin
      for (int side = 0; side < 2; side++) begin
        used[side] = model[2*rows[side]].valid + model[2*rows[side]+1].valid;
      end
      if (used[0] < 2 || used[1] < 2) begin
        int side = (used[0] <= used[1]) ? 0 : 1;
        place = model[2*rows[side]].valid ? 2 * rows[side] + 1 : 2 * rows[side];
      end else begin
        for (int entry = STASH - 1; entry >= 0; entry--) begin
          if (!model[2*ROWS+entry].valid) place = 2 * ROWS + entry;
        end
      end
    end
    if (place >= 0) model[place] = '{valid: 1'b1, line: line, channel: channel, key: key};
    return place;
  endfunction

  // HOST DRIVER
  task automatic host_command(host_op_e op, logic [HOST_ADDR_W-1:0] addr,
                              logic [HOST_DATA_W-1:0] data, output host_rsp_t answer);
    int unsigned waited = 0;
    @(negedge clk);
    host_req_valid = 1'b1;
    host_req = '{op: op, addr: addr, data: data};
    do begin
      @(posedge clk);
    end while (!host_req_ready);
    @(negedge clk);
    host_req_valid = 1'b0;
    while (!host_rsp_valid) begin
      @(posedge clk);
      if (++waited > 200) fail("host command not answered");
    end
    answer = host_rsp;
  endtask

  task automatic insert_key(logic [47:0] key, chan_t channel, logic line);
    host_rsp_t answer;
    int place;
    if (32'(channel) >= CHANNELS) begin
      host_command(HOST_MATCH_INSERT, '0, {40'd0, 1'b0, line, channel, key}, answer);
      if (answer.status != HOST_ERROR || answer.data[8:0] != '0) begin
        fail($sformatf("insert %h with channel %0d outside the build: status %s slot %0d", key,
                       channel, answer.status.name(), answer.data[8:0]));
      end
      return;
    end
    place = model_insert(key, channel, line);
    host_command(HOST_MATCH_INSERT, '0, {40'd0, 1'b0, line, channel, key}, answer);
    if (place < 0) begin
      if (answer.status != HOST_FULL) fail($sformatf("insert %h should be refused", key));
      full_refusals++;
    end else if (answer.status != HOST_OK || answer.data[8:0] != 9'(place)) begin
      fail($sformatf(
           "insert %h: status %s slot %0d, expected slot %0d",
           key,
           answer.status.name(),
           answer.data[8:0],
           place
           ));
    end
  endtask

  task automatic delete_key(logic [47:0] key);
    host_rsp_t answer;
    int place = model_find(key);
    host_command(HOST_MATCH_DELETE, '0, {48'd0, key}, answer);
    if (place < 0) begin
      if (answer.status != HOST_NOT_FOUND) fail($sformatf("delete %h should find nothing", key));
    end else begin
      if (answer.status != HOST_OK || answer.data[8:0] != 9'(place)) begin
        fail($sformatf("delete %h: status %s slot %0d", key, answer.status.name(), answer.data[8:0]
             ));
      end
      model[place].valid = 1'b0;
    end
  endtask

  task automatic read_all_slots();
    host_rsp_t answer;
    for (int index = 0; index < SLOTS; index++) begin
      host_command(HOST_MATCH_READ, HOST_ADDR_W'(index), '0, answer);
      if (answer.status != HOST_OK || answer.data[55] != model[index].valid ||
          (model[index].valid && answer.data[55:0] != model[index])) begin
        fail($sformatf("slot %0d reads %h, expected %h", index, answer.data[55:0], model[index]));
      end
    end
    host_command(HOST_MATCH_READ, HOST_ADDR_W'(SLOTS), '0, answer);
    if (answer.status != HOST_ERROR) fail("read past the stash accepted");
    host_command(HOST_TYPE_WRITE, '0, '0, answer);
    if (answer.status != HOST_ERROR) fail("foreign command accepted");
  endtask

  // LOOKUP PORTS
  logic [47:0] port_keys[PORTS][$];
  chan_rsp_t port_expected[PORTS][$];
  int unsigned port_sent[PORTS];
  int unsigned port_answered[PORTS];
  int unsigned port_hits[PORTS];
  int unsigned port_max_wait[PORTS];
  int unsigned knob_idle_pct = 30;

  function automatic chan_rsp_t expected_answer(logic [47:0] key);
    chan_rsp_t value = '0;
    int place = model_find(key);
    if (place >= 0) begin
      value.hit = 1'b1;
      value.channel = model[place].channel;
      value.line = model[place].line;
    end
    return value;
  endfunction

  // Acceptance seen at the last rising edge, used by the falling-edge drivers
  logic [PORTS-1:0] req_ready_seen = '0;

  always @(posedge clk) req_ready_seen <= req_valid & req_ready;

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    int unsigned waiting = 0;

    always @(posedge clk) begin
      if (!rst_n) begin
        port_expected[port].delete();
        waiting = 0;
      end else begin
        if (req_valid[port] && req_ready[port]) begin
          port_expected[port].push_back(expected_answer({req[port].address, req[port].udp_port}));
          if ($test$plusargs("trace")) begin
            $display("%0d port %0d lookup %h expect %p", cycle, port, {req[port].address,
                                                                       req[port].udp_port},
                     expected_answer({req[port].address, req[port].udp_port}));
          end
          port_sent[port]++;
          if (waiting > port_max_wait[port]) port_max_wait[port] = waiting;
          waiting = 0;
        end else if (req_valid[port] && init_done) begin
          waiting++;
          if (waiting > MAX_WAIT) fail($sformatf("port %0d starved", port));
        end
        if (rsp_valid[port]) begin
          chan_rsp_t want;
          if (port_expected[port].size() == 0)
            fail($sformatf("port %0d answer without a lookup", port));
          want = port_expected[port].pop_front();
          if (rsp[port] != want) begin
            fail($sformatf("port %0d answer %p, expected %p", port, rsp[port], want));
          end
          port_answered[port]++;
          port_hits[port] += want.hit;
        end
      end
    end

    always @(negedge clk) begin
      if (!rst_n) begin
        req_valid[port] = 1'b0;
      end else if (!req_valid[port] || req_ready_seen[port]) begin
        req_valid[port] = 1'b0;
        if (port_keys[port].size() != 0 && $urandom_range(99) >= knob_idle_pct) begin
          automatic logic [47:0] key = port_keys[port].pop_front();
          req_valid[port] = 1'b1;
          req[port] = '{address: key[47:16], udp_port: key[15:0]};
        end
      end
    end
  end

  task automatic lookups_done();
    int unsigned quiet = 0;
    while (quiet < 10) begin
      @(posedge clk);
      quiet++;
      for (int port = 0; port < PORTS; port++) begin
        if (port_keys[port].size() != 0 || req_valid[port] || port_expected[port].size() != 0)
          quiet = 0;
      end
    end
  endtask

  task automatic look_up(logic [47:0] keys[$]);
    foreach (keys[i]) port_keys[$urandom_range(PORTS-1)].push_back(keys[i]);
    lookups_done();
  endtask

  // STATISTICS
  int unsigned full_counted = 0;

  always @(posedge clk) begin
    if (rst_n && stat_inc.valid) begin
      if (stat_inc.id != STAT_ID_W'(GLOBAL_STAT_BASE + STAT_MATCH_FULL)) fail("wrong counter id");
      full_counted++;
    end
  end

  // KEYS
  function automatic logic [47:0] random_key();
    return {8'd239, 24'($urandom), 16'($urandom)};
  endfunction

  logic [47:0] keys[$];
  logic [47:0] absent[$];
  logic [47:0] colliding[$];

  task automatic wait_init();
    int unsigned waited = 0;
    while (!init_done) begin
      @(negedge clk);
      if (!init_done && (req_ready != '0 || host_req_ready)) begin
        fail("request accepted before initialization");
      end
      if (++waited > ROWS + 10) fail("initialization too long");
    end
  endtask

  task automatic clear_table();
    host_rsp_t answer;
    for (int index = 0; index < SLOTS; index++) begin
      if (model[index].valid) delete_key(model[index].key);
    end
  endtask

  initial begin
    host_rsp_t answer;
    for (int port = 0; port < PORTS; port++) begin
      port_sent[port] = 0;
      port_answered[port] = 0;
      port_hits[port] = 0;
      port_max_wait[port] = 0;
    end
    model_clear();
    fork
      begin
        repeat (WATCHDOG) @(posedge clk);
        $fatal(1, "FAIL: watchdog expired");
      end
    join_none

    // Reset, with lookups waiting on every port from the first cycle after release
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    for (int i = 0; i < 8; i++) absent.push_back(random_key());
    foreach (absent[i]) port_keys[i%PORTS].push_back(absent[i]);
    #(HALF - 100) rst_n = 1'b1;
    wait_init();
    lookups_done();
    $display("first lookups after reset answered as misses");

    // Insert 128 random keys and look each one up from all ports
    for (int i = 0; i < ROWS; i++) begin
      logic [47:0] key;
      do key = random_key(); while (model_find(key) >= 0);
      keys.push_back(key);
      insert_key(key, chan_t'($urandom_range(CHANNELS - 1)), 1'($urandom));
    end
    if (full_refusals != 0) fail($sformatf("%0d of %0d random keys refused", full_refusals, ROWS));
    knob_idle_pct = 0;
    look_up(keys);
    look_up(absent);
    read_all_slots();
    begin
      int unsigned stashed = 0;
      for (int entry = 0; entry < STASH; entry++) stashed += model[2*ROWS+entry].valid;
      $display("%0d random keys inserted, looked up and read back, %0d in the stash", ROWS,
               stashed);
    end

    // Update in place
    for (int i = 0; i < 16; i++) insert_key(keys[i], chan_t'($urandom_range(CHANNELS - 1)), 1'($urandom));
    look_up(keys);

    // Channels outside the build, on new keys and on keys already held
    if (CHANNELS < 2 ** CHAN_W) begin
      for (int i = 0; i < 8; i++) begin
        logic [47:0] key;
        do key = random_key(); while (model_find(key) >= 0);
        absent.push_back(key);
        insert_key(key, chan_t'(CHANNELS + $urandom_range(2 ** CHAN_W - CHANNELS - 1)), 1'b0);
        insert_key(keys[i], chan_t'(2 ** CHAN_W - 1 - i), 1'b1);
      end
      insert_key(absent[$], chan_t'(CHANNELS), 1'b1);
      look_up(keys);
      look_up(absent);
      read_all_slots();
      $display("inserts naming channels %0d to %0d refused", CHANNELS, 2 ** CHAN_W - 1);
    end

    // Delete half, delete again, look everything up
    for (int i = 0; i < ROWS; i += 2) delete_key(keys[i]);
    for (int i = 0; i < ROWS; i += 8) delete_key(keys[i]);
    look_up(keys);
    read_all_slots();

    // Lookups on all four ports while the host inserts and deletes other keys
    knob_idle_pct = 0;
    for (int round = 0; round < 6; round++) begin
      logic [47:0] stable[$];
      for (int i = 1; i < ROWS; i += 2) stable.push_back(keys[i]);
      for (int repeat_count = 0; repeat_count < 4; repeat_count++) begin
        foreach (stable[i]) port_keys[$urandom_range(PORTS-1)].push_back(stable[i]);
      end
      for (int i = 0; i < ROWS; i += 2) begin
        if ((i / 2 + round) % 2 == 0) insert_key(keys[i], chan_t'($urandom_range(CHANNELS - 1)), 1'($urandom));
        else delete_key(keys[i]);
      end
      lookups_done();
    end
    look_up(keys);
    $display("host commands completed under full lookup load");

    // Structured keys: 64 channels, A and B lines on neighbouring groups and ports
    clear_table();
    keys.delete();
    for (int channel = 0; channel < ROWS / 2; channel++) begin
      for (int line = 0; line < 2; line++) begin
        automatic
        logic [47:0]
        key = {
          8'd239, 8'd100 + 8'(line), 8'd0, 8'(channel), 16'd30000 + 16'(channel)
        };
        keys.push_back(key);
        insert_key(key, chan_t'(channel), 1'(line));
      end
    end
    if (full_refusals != 0) fail("structured keys refused");
    knob_idle_pct = 30;
    look_up(keys);
    read_all_slots();
    $display("%0d structured keys inserted and looked up", ROWS);

    // Four coincident lookups: the answers follow one another one a cycle
    knob_idle_pct = 0;
    begin
      int unsigned answered_before;
      int unsigned total;
      int unsigned first_seen;
      int unsigned spread;
      int unsigned worst = 0;
      for (int round = 0; round < 16; round++) begin
        @(posedge clk);
        #1;
        answered_before = 0;
        for (int port = 0; port < PORTS; port++) answered_before += port_answered[port];
        for (int port = 0; port < PORTS; port++) begin
          port_keys[port].push_back(keys[$urandom_range(keys.size()-1)]);
        end
        first_seen = 0;
        spread = 0;
        do begin
          @(posedge clk);
          #1;
          total = 0;
          for (int port = 0; port < PORTS; port++) total += port_answered[port];
          if (total > answered_before && first_seen == 0) first_seen = 1;
          else if (first_seen != 0) spread++;
          if (spread > 2 * PORTS) fail("coincident lookups not answered");
        end while (total < answered_before + PORTS);
        if (spread > PORTS - 1)
          fail($sformatf("%0d coincident lookups took %0d cycles", PORTS, spread + 1));
        if (spread > worst) worst = spread;
      end
      $display("%0d coincident lookups answered in %0d consecutive cycles", PORTS, worst + 1);
    end

    // Full refusal: keys that share both rows fill four slots and the stash
    clear_table();
    while (colliding.size() < 4 + STASH + 2) begin
      automatic logic [47:0] key = random_key();
      if (colliding.size() == 0 || (hash(
              key, 0
          ) == hash(
              colliding[0], 0
          ) && hash(
              key, 1
          ) == hash(
              colliding[0], 1
          ))) begin
        colliding.push_back(key);
      end
    end
    for (int i = 0; i < 4 + STASH; i++) insert_key(colliding[i], chan_t'(i), 1'b0);
    insert_key(colliding[4+STASH], chan_t'(63 % CHANNELS), 1'b1);
    insert_key(colliding[4+STASH+1], chan_t'(62 % CHANNELS), 1'b1);
    if (full_refusals != 2) fail("full table not refused");
    insert_key(colliding[3], chan_t'(40 % CHANNELS), 1'b1);
    insert_key(random_key(), chan_t'(41 % CHANNELS), 1'b0);
    delete_key(colliding[4]);
    insert_key(colliding[4+STASH], chan_t'(63 % CHANNELS), 1'b1);
    look_up(colliding);
    read_all_slots();

    // Lookups of stash keys on all ports while other stash entries are deleted and written again
    knob_idle_pct = 0;
    for (int repeat_count = 0; repeat_count < 120; repeat_count++) begin
      for (int i = 5; i < 8; i++) port_keys[$urandom_range(PORTS-1)].push_back(colliding[i]);
    end
    for (int round = 0; round < 3; round++) begin
      for (int i = 8; i < 4 + STASH; i++) delete_key(colliding[i]);
      for (int i = 8; i < 4 + STASH; i++) insert_key(colliding[i], chan_t'(round), 1'b1);
    end
    lookups_done();
    look_up(colliding);
    read_all_slots();
    repeat (4) @(posedge clk);
    if (full_counted != full_refusals) fail("refusals not counted");
    $display("full table refused %0d inserts", full_refusals);

    // Reset in mid-traffic, with a host command in flight
    for (int round = 0; round < 4; round++) begin
      knob_idle_pct = 20;
      foreach (keys[i]) port_keys[$urandom_range(PORTS-1)].push_back(keys[i]);
      @(negedge clk);
      host_req_valid = 1'b1;
      host_req = '{op: HOST_MATCH_INSERT, addr: '0, data: {49'd0, 1'b1, 6'd5, random_key()}};
      repeat ($urandom_range(
          40, 2
      )) begin
        @(posedge clk);
        if (host_req_ready) begin
          @(negedge clk);
          host_req_valid = 1'b0;
        end
      end
      #($urandom_range(HALF - 2, 1));
      rst_n = 1'b0;
      host_req_valid = 1'b0;
      repeat (2) @(posedge clk);
      for (int port = 0; port < PORTS; port++) port_keys[port].delete();
      model_clear();
      foreach (keys[i]) port_keys[$urandom_range(PORTS-1)].push_back(keys[i]);
      #(HALF - 100) rst_n = 1'b1;
      wait_init();
      lookups_done();
      insert_key(keys[round], 6'd7, 1'b0);
      look_up(keys);
    end
    $display("table cleared by each reset and served from the first cycle after initialization");

    for (int port = 0; port < PORTS; port++) begin
      $display("port %0d: %0d lookups, %0d hits, longest wait %0d cycles", port,
               port_answered[port], port_hits[port], port_max_wait[port]);
    end
    $display("PASS tb_hfh_chan seed %0d", seed);
    $finish;
  end

endmodule
