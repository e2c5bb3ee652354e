// Unit testbench for the message decoder.
module tb_hfh_fld;

  import hfh_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam hfh_cfg_t CFG = HFH_CFG;
  localparam int unsigned TEMPLATES = CFG.templates;
  localparam int unsigned CHANNELS = CFG.channels;
  localparam int unsigned CODES = 256;
  localparam int unsigned INIT_CYCLES = TEMPLATES * CODES / 8;
  localparam int unsigned LATENCY = 3;  // token or ignored message
  localparam int unsigned BOOK_LATENCY = 4;  // message bound for the book
  localparam int unsigned HOST_TIMEOUT = 64;
  localparam longint unsigned WATCHDOG = 400_000;
  localparam logic [127:0] PRICE_LIMIT = 128'(1) << PRICE_W;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = ~clk;

  // DUT
  logic      msg_valid;
  logic      msg_ready;
  msg_t      msg;
  logic      lookup_valid;
  logic      lookup_ready;
  lookup_t   lookup;
  logic      dec_valid;
  logic      dec_ready;
  dec_t      dec;
  template_t templates      [MAX_TEMPLATES];
  chan_cfg_t chan_cfg       [ MAX_CHANNELS];
  logic      host_req_valid;
  logic      host_req_ready;
  host_req_t host_req;
  logic      host_rsp_valid;
  host_rsp_t host_rsp;
  stat_inc_t stat_inc;

  hfh_fld #(
      .CFG(CFG)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .msg_valid     (msg_valid),
      .msg_ready     (msg_ready),
      .msg           (msg),
      .lookup_valid  (lookup_valid),
      .lookup_ready  (lookup_ready),
      .lookup        (lookup),
      .dec_valid     (dec_valid),
      .dec_ready     (dec_ready),
      .dec           (dec),
      .templates     (templates),
      .host_req_valid(host_req_valid),
      .host_req_ready(host_req_ready),
      .host_req      (host_req),
      .host_rsp_valid(host_rsp_valid),
      .host_rsp      (host_rsp),
      .stat_inc      (stat_inc)
  );

  // TEST CONTROLS
  int unsigned     seed;
  int unsigned     offer_percent;  // chance of a new message each cycle
  int unsigned     ready_percent;  // chance of dec_ready each cycle
  int unsigned     lookup_percent;  // chance of lookup_ready each cycle
  int unsigned     host_percent;  // chance of a host request each idle cycle
  int unsigned     messages_left;
  int unsigned     errors;
  longint unsigned cycle;

  // REFERENCE MODEL STATE
  action_e         table_model                                               [TEMPLATES][CODES];
  logic            pending_valid;
  int unsigned     pending_template;
  int unsigned     pending_code;
  action_e         pending_action;

  typedef struct {
    action_e         table_action;
    dec_t            primary;
    dec_t            alternate;      // same message under a type-table write still in progress
    lookup_t         key_primary;
    lookup_t         key_alternate;
    logic            ambiguous;
    longint unsigned accepted;
  } expect_t;

  expect_t expected[$];
  expect_t expected_keys[$];

  // Coverage of the rules that matter, checked at the end
  int unsigned seen_scale_plain[8];
  int unsigned seen_scale_overflow[8];
  int unsigned seen_action[5];
  int unsigned seen_endian[2];
  int unsigned seen_saturated;
  int unsigned seen_token;
  int unsigned seen_ambiguous;
  int unsigned seen_short_window;
  int unsigned min_latency;
  int unsigned max_latency;
  int unsigned min_book_latency;
  int unsigned refused_cycles;  // message offered and not taken
  int unsigned max_host_wait;

  function automatic int unsigned rand_range(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic longint unsigned rand64();
    return {$urandom, $urandom};
  endfunction

  function automatic logic [127:0] power_of_ten(int unsigned exponent);
    logic [127:0] value = 128'd1;
    repeat (exponent) value = value * 10;
    return value;
  endfunction

  // MODEL: DECODE ONE MESSAGE FROM THE RULES

  function automatic logic [7:0] wire_byte(msg_t m, int unsigned index);
    if (index >= WINDOW_BYTES || index >= m.window_bytes) return 8'h00;
    return m.window[8*index+:8];
  endfunction

  function automatic logic [63:0] field_value(msg_t m, field_t f, logic little_endian);
    int unsigned count = (f.bytes > 8) ? 8 : f.bytes;
    logic [63:0] value = '0;
    for (int unsigned j = 0; j < count; j++) begin
      if (little_endian) value = value | (64'(wire_byte(m, f.offset + j)) << (8 * j));
      else value = (value << 8) | 64'(wire_byte(m, f.offset + j));
    end
    return value;
  endfunction

  function automatic logic [7:0] type_code(msg_t m, template_t t);
    return (t.msg_type.bytes == 0) ? 8'h00 : wire_byte(m, t.msg_type.offset);
  endfunction

  function automatic dec_t model_decode(msg_t m, action_e act);
    template_t         t = templates[m.template_id];
    chan_cfg_t         c = chan_cfg[m.channel];
    dec_t              d = '0;
    logic      [127:0] scale = power_of_ten(t.price_scale);
    logic      [127:0] bid_wire;
    logic      [127:0] ask_wire;
    logic      [127:0] bid_scaled;
    logic      [127:0] ask_scaled;
    logic      [ 63:0] bid_size_wire;
    logic      [ 63:0] ask_size_wire;
    logic              side_bid;
    logic              overflow;

    d.token = m.token;
    d.token_kind = m.token_kind;
    d.channel = m.channel;
    d.origin = m.origin;
    d.epoch = m.epoch;
    d.every_change = m.every_change;
    d.seq = m.seq;
    d.stamp = m.stamp;
    d.action = ACT_IGNORE;
    if (m.token) return d;

    d.venue  = c.venue;
    side_bid = ((t.side.bytes == 0) ? 8'h00 : wire_byte(m, t.side.offset)) == t.side_bid_code;
    if (act inside {ACT_QUOTE1, ACT_CLEAR}) d.side = side_bid ? SIDE_BID : SIDE_ASK;
    if (act == ACT_HALT) d.halted = (field_value(m, t.halt, 1'b0) != 0);
    d.action = act;

    bid_wire = 128'(field_value(m, t.bid_price, t.little_endian));
    ask_wire = 128'(field_value(m, t.ask_price, t.little_endian));
    bid_size_wire = field_value(m, t.bid_size, t.little_endian);
    ask_size_wire = field_value(m, t.ask_size, t.little_endian);
    bid_scaled = bid_wire * scale;
    ask_scaled = ask_wire * scale;
    overflow = 1'b0;

    case (act)
      ACT_QUOTE2: begin
        overflow = (bid_scaled >= PRICE_LIMIT) || (ask_scaled >= PRICE_LIMIT);
        d.bid_price = price_t'(bid_scaled);
        d.ask_price = price_t'(ask_scaled);
        d.bid_size = (bid_size_wire >= (64'd1 << SIZE_W)) ? '1 : size_t'(bid_size_wire);
        d.ask_size = (ask_size_wire >= (64'd1 << SIZE_W)) ? '1 : size_t'(ask_size_wire);
      end
      ACT_QUOTE1: begin
        overflow = (bid_scaled >= PRICE_LIMIT);
        if (side_bid) begin
          d.bid_price = price_t'(bid_scaled);
          d.bid_size  = (bid_size_wire >= (64'd1 << SIZE_W)) ? '1 : size_t'(bid_size_wire);
        end else begin
          d.ask_price = price_t'(bid_scaled);
          d.ask_size  = (bid_size_wire >= (64'd1 << SIZE_W)) ? '1 : size_t'(bid_size_wire);
        end
      end
      default: ;
    endcase

    if (overflow) begin
      d.action = ACT_IGNORE;
      d.bid_price = '0;
      d.ask_price = '0;
      d.bid_size = '0;
      d.ask_size = '0;
    end
    return d;
  endfunction

  // Key sent ahead of the prices, one for every message and token
  function automatic lookup_t model_key(msg_t m, action_e act);
    template_t t = templates[m.template_id];
    chan_cfg_t c = chan_cfg[m.channel];
    lookup_t   k = '0;
    if (m.token) return k;
    k.lookup = (act != ACT_IGNORE);
    k.key_kind = c.key_kind;
    k.key = field_value(m, t.key, (c.key_kind == KEY_LOCATE) ? t.little_endian : 1'b0);
    k.venue = c.venue;
    return k;
  endfunction

  // STIMULUS: TEMPLATES, CHANNELS AND MESSAGES

  function automatic field_t random_field(inout int unsigned offset, input int unsigned max_bytes);
    field_t f;
    offset += rand_range(0, 2);
    f.offset = 8'(offset);
    case (rand_range(
        0, 15
    ))
      0: f.bytes = 4'd0;
      1: f.bytes = 4'(rand_range(9, 15));
      2, 3, 4, 5, 6, 7: f.bytes = 4'(max_bytes);
      default: f.bytes = 4'(rand_range(1, max_bytes));
    endcase
    offset += (f.bytes > 8) ? 8 : f.bytes;
    return f;
  endfunction

  task automatic randomize_config();
    int unsigned scale_rotation = rand_range(0, 7);
    for (int unsigned t = 0; t < TEMPLATES; t++) begin
      int unsigned offset = rand_range(0, 4);
      template_t   tmpl = '0;
      tmpl.little_endian   = 1'($urandom);
      tmpl.msg_type.offset = 8'(offset);
      tmpl.msg_type.bytes  = (rand_range(0, 15) == 0) ? 4'd0 : 4'd1;
      offset++;
      tmpl.side = random_field(offset, 1);
      tmpl.side_bid_code = 8'($urandom);
      tmpl.key = random_field(offset, 8);
      // Bid prices are wide enough to reach overflow at every scale
      tmpl.bid_price = random_field(offset, 8);
      if (tmpl.bid_price.bytes < 5 || tmpl.bid_price.bytes > 8)
        tmpl.bid_price.bytes = 4'(rand_range(5, 8));
      tmpl.bid_size = random_field(offset, 8);
      tmpl.ask_price = random_field(offset, 8);
      tmpl.ask_size = random_field(offset, 8);
      tmpl.halt = random_field(offset, 8);
      tmpl.price_scale = 3'(t + scale_rotation);
      // One layout in eight scatters its fields, including offsets past the window
      if (rand_range(0, 7) == 0) begin
        tmpl.ask_price.offset = 8'(rand_range(0, 80));
        tmpl.ask_size.offset = 8'(rand_range(56, 255));
        tmpl.halt.offset = 8'(rand_range(0, 70));
      end
      tmpl.header_bytes = 8'($urandom);
      tmpl.seq.offset = 8'($urandom);
      templates[t] = tmpl;
    end
    for (int unsigned c = 0; c < MAX_CHANNELS; c++) begin
      logic [$bits(chan_cfg_t)-1:0] bits = {$urandom, $urandom, $urandom};
      chan_cfg[c] = chan_cfg_t'(bits);
      chan_cfg[c].venue = venue_t'(rand_range(0, CFG.venues - 1));
    end
  endtask

  function automatic void put_field(inout msg_t m, input field_t f, input logic little_endian,
                                    input logic [63:0] value);
    int unsigned count = (f.bytes > 8) ? 8 : f.bytes;
    for (int unsigned j = 0; j < count; j++) begin
      int unsigned index = f.offset + j;
      int unsigned shift = little_endian ? 8 * j : 8 * (count - 1 - j);
      if (index < WINDOW_BYTES) m.window[8*index+:8] = 8'(value >> shift);
    end
  endfunction

  // Prices near the largest wire value that still fits 36 bits after scaling
  function automatic logic [63:0] pick_price(int unsigned scale);
    logic [63:0] limit = 64'((PRICE_LIMIT - 1) / power_of_ten(scale));
    case (rand_range(
        0, 5
    ))
      0: return limit;
      1: return limit + 1;
      2: return limit - 64'(rand_range(1, 3));
      3: return 64'(rand_range(0, 100_000));
      4: return rand64();
      default: return limit >> rand_range(0, 30);
    endcase
  endfunction

  function automatic logic [63:0] pick_size();
    case (rand_range(
        0, 4
    ))
      0: return (64'd1 << SIZE_W) - 1;
      1: return (64'd1 << SIZE_W) + 64'(rand_range(0, 1));
      2: return rand64();
      default: return 64'(rand_range(0, 5000));
    endcase
  endfunction

  function automatic msg_t random_message();
    msg_t m;
    template_t t;
    m = '0;
    for (int unsigned word = 0; word < WINDOW_W / 32; word++) m.window[32*word+:32] = $urandom;
    m.channel = chan_t'(rand_range(0, CHANNELS - 1));
    m.venue = chan_cfg[m.channel].venue;
    m.key_kind = chan_cfg[m.channel].key_kind;
    m.every_change = 1'($urandom);
    m.template_id = tmpl_t'(rand_range(0, TEMPLATES - 1));
    m.origin = origin_e'(rand_range(0, 2));
    m.epoch = 1'($urandom);
    m.seq = rand64();
    m.stamp = rand64();
    m.window_bytes = (rand_range(0, 4) == 0) ? 7'(rand_range(1, 64)) : 7'd64;
    if (rand_range(0, 19) == 0) begin
      m.token = 1'b1;
      m.token_kind = token_e'(rand_range(0, 2));
      return m;
    end
    t = templates[m.template_id];
    if (t.msg_type.offset < WINDOW_BYTES) begin
      m.window[8*t.msg_type.offset+:8] = (rand_range(0, 7) == 0) ? 8'($urandom) :
          8'(rand_range(0, 15));
    end
    if (t.side.offset < WINDOW_BYTES && $urandom % 2 == 0) begin
      m.window[8*t.side.offset+:8] = t.side_bid_code;
    end
    if ($urandom % 4 != 0) put_field(m, t.bid_price, t.little_endian, pick_price(t.price_scale));
    if ($urandom % 4 != 0) put_field(m, t.ask_price, t.little_endian, pick_price(t.price_scale));
    if ($urandom % 2 == 0) put_field(m, t.bid_size, t.little_endian, pick_size());
    if ($urandom % 2 == 0) put_field(m, t.ask_size, t.little_endian, pick_size());
    if ($urandom % 2 == 0) put_field(m, t.halt, t.little_endian, 64'd0);
    return m;
  endfunction

  // SCOREBOARD AND DRIVERS
  // One clocked block handles every event of a cycle in a fixed order: host response, host request,
  // message accept, output check, statistics, then the next drive values.

  logic            host_busy;
  longint unsigned host_issued;
  host_req_t       host_sent;
  action_e         host_expect_read;
  logic            host_expect_error;
  logic            stat_expected;
  chan_t           stat_channel;
  int unsigned     host_writes_done;
  int unsigned     host_reads_done;
  int unsigned     host_errors_done;
  logic            force_code_focus;

  function automatic string show(dec_t d);
    return $sformatf(
        {
          "token %0d/%0d action %0d side %0d halted %0d venue %0d ",
          "bid %h x %h ask %h x %h chan %0d origin %0d epoch %0d seq %h stamp %h"
        },
        d.token,
        d.token_kind,
        d.action,
        d.side,
        d.halted,
        d.venue,
        d.bid_price,
        d.bid_size,
        d.ask_price,
        d.ask_size,
        d.channel,
        d.origin,
        d.epoch,
        d.seq,
        d.stamp
    );
  endfunction

  function automatic logic dec_equal(dec_t a, dec_t b);
    return a === b;
  endfunction

  function automatic logic [STAT_ID_W-1:0] skipped_id(chan_t channel);
    return STAT_ID_W'(CHAN_STAT_BASE + 16 * channel + STAT_CHAN_SKIPPED);
  endfunction

  task automatic fail(string text);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, text);
    if (errors > 10) $fatal(1, "FAIL: too many errors");
  endtask

  task automatic note_coverage(dec_t d, msg_t m);
    template_t t = templates[m.template_id];
    if (m.token) begin
      seen_token++;
      return;
    end
    if (m.window_bytes < 64) seen_short_window++;
    seen_endian[t.little_endian]++;
    if (d.action <= ACT_HALT) seen_action[d.action]++;
    if (d.bid_size == '1 || d.ask_size == '1) seen_saturated++;
  endtask

  function automatic host_req_t random_host_request(output action_e read_expect,
                                                    output logic is_error);
    host_req_t   r = '0;
    int unsigned t = rand_range(0, TEMPLATES - 1);
    int unsigned code = force_code_focus ? rand_range(0, 15) : rand_range(0, CODES - 1);
    int unsigned kind = rand_range(0, 19);
    r.addr   = HOST_ADDR_W'({t[2:0], code[7:0]});
    r.data   = '0;
    is_error = 1'b0;
    if (kind < 12) begin
      r.op = HOST_TYPE_WRITE;
      r.data[2:0] = 3'(rand_range(0, 4));
    end else if (kind < 17) begin
      r.op = HOST_TYPE_READ;
    end else if (kind == 17) begin
      r.op = HOST_TYPE_WRITE;
      r.data[2:0] = 3'(rand_range(5, 7));
      is_error = 1'b1;
    end else if (kind == 18) begin
      r.op = HOST_MAP_WRITE;
      is_error = 1'b1;
    end else begin
      r.op = HOST_TYPE_READ;
      r.addr[HOST_ADDR_W-1] = 1'b1;
      is_error = 1'b1;
    end
    read_expect = table_model[t][code];
    return r;
  endfunction

  task automatic reset_model();
    for (int unsigned t = 0; t < TEMPLATES; t++) begin
      for (int unsigned c = 0; c < CODES; c++) table_model[t][c] = ACT_IGNORE;
    end
    expected.delete();
    expected_keys.delete();
    pending_valid = 1'b0;
    host_busy = 1'b0;
    stat_expected = 1'b0;
  endtask

  msg_t accepted_msg[$];

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "FAIL: watchdog at cycle %0d", cycle);

    if (!rst_n) begin
      reset_model();
      msg_valid <= 1'b0;
      host_req_valid <= 1'b0;
      if (msg_ready || host_req_ready || dec_valid || lookup_valid || host_rsp_valid ||
          stat_inc.valid) begin
        fail("handshake signal active in reset");
      end
    end else begin
      // Host response
      if (host_rsp_valid) begin
        if (!host_busy) fail("host response without a request");
        else if (host_expect_error) begin
          if (host_rsp.status != HOST_ERROR) fail("illegal host request not refused");
          host_errors_done++;
        end else if (host_rsp.status != HOST_OK) begin
          fail($sformatf("host request refused: %0d", host_rsp.status));
        end else if (host_sent.op == HOST_TYPE_READ) begin
          if (host_rsp.data[2:0] !== host_expect_read) begin
            fail($sformatf(
                 "type read %0h returned %0d, expected %0d",
                 host_sent.addr,
                 host_rsp.data[2:0],
                 host_expect_read
                 ));
          end
          host_reads_done++;
        end else begin
          if (cycle - host_issued > max_host_wait) max_host_wait = int'(cycle - host_issued);
          table_model[pending_template][pending_code] = pending_action;
          host_writes_done++;
        end
        pending_valid = 1'b0;
        host_busy = 1'b0;
      end
      if (host_busy && cycle - host_issued > HOST_TIMEOUT) fail("host request starved");

      // Host request accepted
      if (host_req_valid && host_req_ready) begin
        host_req_valid <= 1'b0;
        host_busy   = 1'b1;
        host_issued = cycle;
        if (host_sent.op == HOST_TYPE_WRITE && !host_expect_error) begin
          pending_valid = 1'b1;
          pending_template = host_sent.addr[10:8];
          pending_code = host_sent.addr[7:0];
          pending_action = action_e'(host_sent.data[2:0]);
        end
      end

      // Message accepted
      if (msg_valid && msg_ready) begin
        expect_t e;
        int unsigned code;
        code = type_code(msg, templates[msg.template_id]);
        e.table_action = msg.token ? ACT_IGNORE : table_model[msg.template_id][code];
        e.primary = model_decode(msg, e.table_action);
        e.ambiguous = !msg.token && pending_valid && pending_template == msg.template_id &&
            pending_code == code;
        e.alternate = model_decode(msg, pending_action);
        e.key_primary = model_key(msg, e.table_action);
        e.key_alternate = model_key(msg, pending_action);
        e.accepted = cycle;
        expected.push_back(e);
        expected_keys.push_back(e);
        accepted_msg.push_back(msg);
        msg_valid <= 1'b0;
        if (messages_left != 0) messages_left--;
      end

      if (msg_valid && !msg_ready) refused_cycles++;

      // Key check
      if (lookup_valid && lookup_ready) begin
        if (expected_keys.size() == 0) fail("key with nothing expected");
        else begin
          expect_t e;
          e = expected_keys.pop_front();
          if (lookup !== e.key_primary && !(e.ambiguous && lookup === e.key_alternate)) begin
            fail($sformatf(
                 "key mismatch: got %0d %0d:%h venue %0d, expected %0d %0d:%h venue %0d",
                 lookup.lookup,
                 lookup.key_kind,
                 lookup.key,
                 lookup.venue,
                 e.key_primary.lookup,
                 e.key_primary.key_kind,
                 e.key_primary.key,
                 e.key_primary.venue
                 ));
          end
        end
      end

      // Output check
      if (dec_valid && dec_ready) begin
        if (expected.size() == 0) fail("output with nothing expected");
        else begin
          expect_t e;
          msg_t m;
          int unsigned latency;
          e = expected.pop_front();
          m = accepted_msg.pop_front();
          latency = int'(cycle - e.accepted);
          if (!dec_equal(dec, e.primary) && !(e.ambiguous && dec_equal(dec, e.alternate))) begin
            fail($sformatf(
                 "decode mismatch\n  got      %s\n  expected %s", show(dec), show(e.primary)));
          end
          if (e.ambiguous) seen_ambiguous++;
          if (latency < min_latency) min_latency = latency;
          if (latency > max_latency) max_latency = latency;
          if (!m.token && e.table_action != ACT_IGNORE && !e.ambiguous &&
              latency < min_book_latency) begin
            min_book_latency = latency;
          end
          note_coverage(dec, m);
          if (e.table_action inside {ACT_QUOTE1, ACT_QUOTE2} && !e.ambiguous) begin
            template_t t;
            logic [127:0] wire_price;
            t = templates[m.template_id];
            wire_price = 128'(field_value(m, t.bid_price, t.little_endian));
            if (wire_price * power_of_ten(t.price_scale) >= PRICE_LIMIT) begin
              seen_scale_overflow[t.price_scale]++;
            end else begin
              seen_scale_plain[t.price_scale]++;
            end
          end
        end
      end

      // Skipped counter, one cycle after the output handshake
      if (stat_inc.valid !== stat_expected) fail("skipped counter pulse mismatch");
      else if (stat_expected && stat_inc.id != skipped_id(stat_channel))
        fail("skipped counter id mismatch");
      stat_expected = dec_valid && dec_ready && !dec.token && dec.action == ACT_IGNORE;
      stat_channel  = dec.channel;

      // Next drive values
      dec_ready <= ($urandom % 100) < ready_percent;
      lookup_ready <= ($urandom % 100) < lookup_percent;
      if (!(msg_valid && !msg_ready) && messages_left > 0 && ($urandom % 100) < offer_percent) begin
        msg <= random_message();
        msg_valid <= 1'b1;
      end
      if (!host_busy && !host_req_valid && ($urandom % 100) < host_percent) begin
        host_sent = random_host_request(host_expect_read, host_expect_error);
        host_req <= host_sent;
        host_req_valid <= 1'b1;
      end
    end
  end

  // SEQUENCES

  task automatic wait_drained();
    int unsigned guard = 0;
    while (messages_left != 0 || msg_valid || expected.size() != 0 || expected_keys.size() != 0 ||
           host_busy || host_req_valid)
    begin
      @(posedge clk);
      guard++;
      if (guard > 50_000) $fatal(1, "FAIL: pipeline did not drain");
    end
  endtask

  task automatic apply_reset(int unsigned low_cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (low_cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Ready must stay low for the whole clearing walk, and a message offered throughout is taken next
  task automatic check_init_window();
    int unsigned waited = 0;
    messages_left = 1;
    offer_percent = 100;
    while (!(msg_valid && msg_ready)) begin
      @(posedge clk);
      waited++;
      if (waited > INIT_CYCLES + 8) $fatal(1, "FAIL: decoder never left initialization");
    end
    if (waited < INIT_CYCLES) fail($sformatf("message taken %0d cycles after reset", waited));
  endtask

  task automatic load_table(int unsigned writes);
    int unsigned done = host_writes_done + writes;
    host_percent = 100;
    while (host_writes_done < done) @(posedge clk);
    host_percent = 0;
    wait_drained();
  endtask

  task automatic run_traffic(int unsigned count, int unsigned offer, int unsigned ready,
                             int unsigned host);
    offer_percent = offer;
    ready_percent = ready;
    host_percent  = host;
    messages_left = count;
    wait_drained();
    host_percent = 0;
  endtask

  task automatic run_with_reset(int unsigned count);
    offer_percent = 90;
    ready_percent = 70;
    host_percent  = 20;
    messages_left = count;
    repeat (rand_range(50, 400)) @(posedge clk);
    apply_reset(rand_range(1, 4));
    messages_left = 0;
    host_percent  = 0;
    check_init_window();
    wait_drained();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    min_latency = '1;
    min_book_latency = '1;
    max_latency = 0;
    refused_cycles = 0;
    lookup_percent = 100;
    max_host_wait = 0;
    msg_valid = 1'b0;
    msg = '0;
    dec_ready = 1'b0;
    lookup_ready = 1'b0;
    host_req_valid = 1'b0;
    host_req = '0;
    offer_percent = 0;
    ready_percent = 100;
    host_percent = 0;
    messages_left = 0;
    force_code_focus = 1'b1;
    randomize_config();
    reset_model();
    #0.2 rst_n = 1'b0;

    // Reset state: every type code is unknown, so every message is skipped
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    check_init_window();
    refused_cycles = 0;
    run_traffic(300, 100, 100, 0);
    if (refused_cycles != 0) begin
      fail($sformatf("type filtering refused %0d of 300 ignored messages", refused_cycles));
    end
    if (seen_action[ACT_QUOTE1] + seen_action[ACT_QUOTE2] + seen_action[ACT_CLEAR] +
        seen_action[ACT_HALT] != 0) begin
      fail("a type code decoded before the table was loaded");
    end

    // Table load, then traffic at full rate, under backpressure and with host traffic mixed in
    load_table(200);
    run_traffic(3000, 100, 100, 0);
    lookup_percent = 60;
    run_traffic(6000, 80, 55, 5);
    lookup_percent = 100;
    run_traffic(6000, 100, 100, 30);
    run_traffic(4000, 100, 30, 50);

    // Reset in mid-traffic, reload and carry on
    for (int unsigned round = 0; round < 3; round++) begin
      run_with_reset(5000);
      if (round == 1) randomize_config();
      load_table(150);
      lookup_percent = 40 + 20 * round;
      run_traffic(3000, 90, 60, 10);
      lookup_percent = 100;
    end
    force_code_focus = 1'b0;
    run_traffic(3000, 95, 70, 40);

    $display("messages checked %0d, host writes %0d, reads %0d, refused %0d, ambiguous %0d",
             seen_token + seen_endian[0] + seen_endian[1], host_writes_done, host_reads_done,
             host_errors_done, seen_ambiguous);
    $display("latency min %0d (book-bound %0d) max %0d cycles, longest table write %0d cycles",
             min_latency, min_book_latency, max_latency, max_host_wait);
    for (int unsigned s = 0; s < 8; s++) begin
      $display("scale %0d: %0d in range, %0d overflowed", s, seen_scale_plain[s],
               seen_scale_overflow[s]);
      if (seen_scale_plain[s] == 0 || seen_scale_overflow[s] == 0)
        fail($sformatf("scale %0d not covered", s));
    end
    for (int unsigned a = 0; a <= ACT_HALT; a++) begin
      if (seen_action[a] == 0) fail($sformatf("action %0d not covered", a));
    end
    if (seen_endian[0] == 0 || seen_endian[1] == 0 || seen_saturated == 0 || seen_token == 0 ||
        seen_short_window == 0 || host_errors_done == 0 || host_reads_done == 0) begin
      fail("coverage hole in endianness, saturation, tokens, short windows or host requests");
    end
    if (min_latency != LATENCY)
      fail($sformatf("minimum latency %0d, expected %0d", min_latency, LATENCY));
    if (min_book_latency != BOOK_LATENCY)
      fail($sformatf("minimum book-bound latency %0d, expected %0d", min_book_latency, BOOK_LATENCY
           ));
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS tb_hfh_fld seed %0d", seed);
    $finish;
  end

endmodule
