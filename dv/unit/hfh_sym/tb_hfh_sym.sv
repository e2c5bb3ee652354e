// Unit testbench for the instrument map.
module tb_hfh_sym;

  import hfh_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam hfh_cfg_t CFG = HFH_CFG;
  localparam int unsigned VENUES = CFG.venues;
  localparam int unsigned INSTRUMENTS = CFG.instruments;
  localparam int unsigned MAP_ENTRIES = VENUES * INSTRUMENTS;
  localparam int unsigned INIT_CYCLES = (MAP_ENTRIES / 16 < 2048) ? MAP_ENTRIES / 16 : 2048;  // map rows
  localparam int unsigned LATENCY = 3;  // key taken to update, prices already waiting
  localparam int unsigned JOIN_LATENCY = 1;  // prices taken to update
  localparam int unsigned MAP_TIMEOUT = 64;
  localparam int unsigned TICKER_TIMEOUT = 2000;
  localparam longint unsigned WATCHDOG = 2_000_000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = ~clk;

  // DUT
  logic      lookup_valid;
  logic      lookup_ready;
  lookup_t   lookup;
  logic      dec_valid;
  logic      dec_ready;
  dec_t      dec;
  logic      upd_valid;
  logic      upd_ready;
  book_upd_t upd;
  logic      host_req_valid;
  logic      host_req_ready;
  host_req_t host_req;
  logic      host_rsp_valid;
  host_rsp_t host_rsp;
  stat_inc_t stat_inc;

  hfh_sym #(
      .CFG(CFG)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .lookup_valid  (lookup_valid),
      .lookup_ready  (lookup_ready),
      .lookup        (lookup),
      .dec_valid     (dec_valid),
      .dec_ready     (dec_ready),
      .dec           (dec),
      .upd_valid     (upd_valid),
      .upd_ready     (upd_ready),
      .upd           (upd),
      .host_req_valid(host_req_valid),
      .host_req_ready(host_req_ready),
      .host_req      (host_req),
      .host_rsp_valid(host_rsp_valid),
      .host_rsp      (host_rsp),
      .stat_inc      (stat_inc)
  );

  // TEST CONTROLS
  int unsigned     seed;
  int unsigned     offer_percent;  // chance of a new key each cycle
  int unsigned     price_percent;  // chance of offering the next prices each cycle
  int unsigned     ready_percent;
  logic            book_pace;  // ready at most every other cycle, like the book
  logic            decoder_pace;  // prices follow their key as hfh_fld sends them
  int unsigned     host_percent;
  int unsigned     insert_percent;  // share of host requests that insert tickers
  int unsigned     delete_percent;  // share of host requests that delete tickers
  int unsigned     messages_left;
  int unsigned     errors;
  longint unsigned cycle;

  // A message as hfh_fld sends it: the key first, the prices later
  typedef struct packed {
    lookup_t key;
    dec_t    dec;
  } message_t;

  // REFERENCE MODEL STATE
  typedef struct packed {
    logic  valid;
    inst_t instrument;
  } entry_t;

  entry_t map_model[VENUES][INSTRUMENTS];
  inst_t ticker_model[key_t];
  key_t ticker_keys[$];  // every ticker ever offered to the host
  key_t churn_keys[$];  // when set, the only tickers looked up apart from the key in motion
  int unsigned focus_locates[$];  // {venue, locate} indexes the host writes
  logic narrow;  // messages and map writes only on the first NARROW focus entries
  logic tickers_only;  // every message carries a ticker key
  logic random_keys;  // tickers are random 64-bit values, not letters
  localparam int unsigned NARROW = 3;

  // Host request in flight and the entry or key it can change
  logic        pending_valid;
  logic        pending_ticker;
  int unsigned pending_venue;
  int unsigned pending_locate;
  entry_t      pending_entry;
  key_t        pending_key;
  logic        pending_delete;
  inst_t       pending_instrument;

  typedef struct {
    book_upd_t       primary;
    book_upd_t       alternate;
    logic            ambiguous;
    logic            skip_primary;
    logic            skip_alternate;
    longint unsigned accepted;
    logic            present;         // key mapped and no command on it in progress
  } expect_t;

  expect_t expected[$];

  int unsigned seen_map_hit;
  int unsigned seen_map_miss;
  int unsigned seen_range_miss;
  int unsigned seen_ticker_hit;
  int unsigned seen_ticker_miss;
  int unsigned seen_ambiguous;
  int unsigned seen_token;
  int unsigned seen_ignore;
  int unsigned ticker_full;
  int unsigned ticker_inserted;
  int unsigned ticker_deleted;
  int unsigned ticker_not_found;
  int unsigned map_writes;
  int unsigned map_reads;
  int unsigned host_refused;
  int unsigned min_latency;
  int unsigned max_latency;
  int unsigned min_join_latency;
  int unsigned present_lookups;  // ticker lookups of a key present throughout
  int unsigned present_misses;
  int unsigned max_ticker_wait;
  int unsigned max_map_wait;

  function automatic int unsigned rand_range(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic longint unsigned rand64();
    return {$urandom, $urandom};
  endfunction

  // Eight-byte ticker, letters then spaces, first character in the top byte
  function automatic key_t random_ticker();
    key_t key = '0;
    int unsigned letters = rand_range(1, 7);
    for (int unsigned index = 0; index < 8; index++) begin
      key = key << 8;
      key[7:0] = (index < letters) ? 8'(rand_range(65, 90)) : 8'h20;
    end
    if (random_keys || rand_range(0, 3) == 0) key = rand64();
    return key;
  endfunction

  // MODEL: MAP ONE MESSAGE FROM THE RULES

  function automatic book_upd_t model_map(message_t m, logic ticker_hit, inst_t ticker_instrument,
                                          entry_t map_entry, output logic skip);
    book_upd_t u = '0;
    dec_t d = m.dec;
    logic needs_instrument = !d.token && d.action != ACT_IGNORE;
    logic hit = 1'b0;
    inst_t instrument = '0;
    if (needs_instrument) begin
      if (m.key.key_kind == KEY_TICKER) begin
        hit = ticker_hit;
        instrument = ticker_instrument;
      end else if (m.key.key < INSTRUMENTS && m.key.venue < VENUES) begin
        hit = map_entry.valid;
        instrument = map_entry.instrument;
      end
    end
    skip = needs_instrument && !hit;
    u.token = d.token;
    u.token_kind = d.token_kind;
    u.action = skip ? ACT_IGNORE : d.action;
    u.side = d.side;
    u.halted = d.halted;
    u.instrument = (needs_instrument && hit) ? instrument : '0;
    u.venue = d.venue;
    u.bid_price = d.bid_price;
    u.bid_size = d.bid_size;
    u.ask_price = d.ask_price;
    u.ask_size = d.ask_size;
    u.channel = d.channel;
    u.origin = d.origin;
    u.epoch = d.epoch;
    u.seq = d.seq;
    u.stamp = d.stamp;
    return u;
  endfunction

  function automatic entry_t map_entry_of(lookup_t k);
    if (k.key < INSTRUMENTS && k.venue < VENUES) return map_model[k.venue][k.key];
    return '0;
  endfunction

  // STIMULUS

  function automatic message_t random_message();
    message_t m;
    dec_t d = '0;
    lookup_t k = '0;
    int unsigned kind = rand_range(0, 99);
    d.channel = chan_t'($urandom);
    d.origin = origin_e'(rand_range(0, 2));
    d.epoch = 1'($urandom);
    d.seq = rand64();
    d.stamp = rand64();
    d.side = side_e'($urandom);
    d.halted = 1'($urandom);
    d.bid_price = price_t'(rand64());
    d.ask_price = price_t'(rand64());
    d.bid_size = size_t'($urandom);
    d.ask_size = size_t'($urandom);
    d.venue = venue_t'(rand_range(0, VENUES - 1));
    d.action = action_e'(rand_range(1, 4));
    if (kind < 4) begin
      d.token = 1'b1;
      d.token_kind = token_e'(rand_range(0, 2));
      d.action = ACT_IGNORE;
      d.venue = '0;
      m.key = k;
      m.dec = d;
      return m;
    end
    if (kind < 10) d.action = ACT_IGNORE;
    if (narrow) begin
      int unsigned index = focus_locates[rand_range(0, NARROW-1)];
      k.key_kind = KEY_LOCATE;
      d.venue = venue_t'(index / INSTRUMENTS);
      k.key = key_t'(index % INSTRUMENTS);
    end else if (kind < 50 || tickers_only) begin
      k.key_kind = KEY_TICKER;
      // Keys being moved by the engine are picked from inside the design to aim at the hazard
      if (u_dut.u_ticker.motion_valid && rand_range(0, 3) != 0) begin
        k.key = u_dut.u_ticker.motion_key;
      end else if (churn_keys.size() != 0) begin
        k.key = churn_keys[rand_range(0, churn_keys.size()-1)];
      end else if (ticker_keys.size() != 0 && rand_range(0, 9) != 0) begin
        k.key = ticker_keys[rand_range(0, ticker_keys.size()-1)];
      end else begin
        k.key = random_ticker();
      end
    end else begin
      k.key_kind = KEY_LOCATE;
      case (rand_range(
          0, 9
      ))
        0: k.key = rand64();
        1: k.key = key_t'(INSTRUMENTS + rand_range(0, 2));
        2, 3: k.key = key_t'(rand_range(0, INSTRUMENTS - 1));
        default: begin
          if (focus_locates.size() != 0) begin
            int unsigned index = focus_locates[rand_range(0, focus_locates.size()-1)];
            d.venue = venue_t'(index / INSTRUMENTS);
            k.key   = key_t'(index % INSTRUMENTS);
          end
        end
      endcase
    end
    k.venue  = d.venue;
    k.lookup = (d.action != ACT_IGNORE);
    // A price overflow in the decoder turns a looked-up message into an ignored one
    if (rand_range(0, 19) == 0) d.action = ACT_IGNORE;
    m.key = k;
    m.dec = d;
    return m;
  endfunction

  // SCOREBOARD AND DRIVERS
  // One clocked block handles every event of a cycle in a fixed order: host response, host request,
  // message accept, output check, statistics, then the next drive values.

  logic            host_busy;
  longint unsigned host_issued;
  host_req_t       host_sent;
  logic            host_expect_error;
  entry_t          host_expect_read;
  logic            stat_expected;
  chan_t           stat_channel;
  logic            book_took;
  longint unsigned host_limit;
  logic            stat_next;
  longint unsigned prices_taken      [$];

  function automatic logic [STAT_ID_W-1:0] skipped_id(chan_t channel);
    return STAT_ID_W'(CHAN_STAT_BASE + 16 * channel + STAT_CHAN_SKIPPED);
  endfunction

  task automatic fail(string text);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, text);
    if (errors > 10) $fatal(1, "FAIL: too many errors");
  endtask

  function automatic string show(book_upd_t u);
    return $sformatf(
        {
          "token %0d/%0d action %0d side %0d halted %0d inst %0d venue %0d ",
          "bid %h x %h ask %h x %h chan %0d origin %0d epoch %0d seq %h stamp %h"
        },
        u.token,
        u.token_kind,
        u.action,
        u.side,
        u.halted,
        u.instrument,
        u.venue,
        u.bid_price,
        u.bid_size,
        u.ask_price,
        u.ask_size,
        u.channel,
        u.origin,
        u.epoch,
        u.seq,
        u.stamp
    );
  endfunction

  function automatic host_req_t random_host_request();
    host_req_t r = '0;
    int unsigned kind = rand_range(0, 99);
    int unsigned venue = rand_range(0, VENUES - 1);
    int unsigned locate = (focus_locates.size() != 0 && rand_range(
        0, 3
    ) != 0) ? focus_locates[rand_range(
        0, focus_locates.size()-1
    )] % INSTRUMENTS : rand_range(
        0, INSTRUMENTS - 1
    );
    host_expect_error = 1'b0;
    if (narrow) begin
      int unsigned index = focus_locates[rand_range(0, NARROW-1)];
      venue  = index / INSTRUMENTS;
      locate = index % INSTRUMENTS;
      kind   = rand_range(insert_percent + delete_percent, 93);
    end
    r.addr = HOST_ADDR_W'((venue << INST_W) | locate);
    if (kind < insert_percent) begin
      key_t key;
      if (ticker_keys.size() != 0 && rand_range(0, 4) == 0) begin
        key = ticker_keys[rand_range(0, ticker_keys.size()-1)];
      end else begin
        key = random_ticker();
        ticker_keys.push_back(key);
      end
      r.op = HOST_TICKER_INSERT;
      r.data[KEY_W-1:0] = key;
      r.data[KEY_W+:INST_W] = inst_t'(rand_range(0, INSTRUMENTS - 1));
    end else if (kind < insert_percent + delete_percent) begin
      r.op = HOST_TICKER_DELETE;
      r.data[KEY_W-1:0] = (ticker_keys.size() != 0) ?
          ticker_keys[rand_range(0, ticker_keys.size()-1)] : random_ticker();
    end else if (kind < 80) begin
      r.op = HOST_MAP_WRITE;
      r.data[INST_W] = (rand_range(0, 5) != 0);
      r.data[INST_W-1:0] = inst_t'(rand_range(0, INSTRUMENTS - 1));
      if (rand_range(0, 3) == 0) focus_locates.push_back(venue * INSTRUMENTS + locate);
    end else if (kind < 94) begin
      r.op = HOST_MAP_READ;
    end else begin
      host_expect_error = 1'b1;
      case (rand_range(
          0, 3
      ))
        0: r.op = HOST_TYPE_WRITE;
        1: begin
          r.op = HOST_MAP_WRITE;
          r.addr[HOST_ADDR_W-1] = 1'b1;
        end
        2: begin
          r.op = HOST_MAP_READ;
          r.addr[INST_W+VENUE_W] = 1'b1;
        end
        default: r.op = HOST_BOOK_READ;
      endcase
      if (INSTRUMENTS < (1 << INST_W) && rand_range(0, 1) == 0) begin
        r.op = HOST_MAP_WRITE;
        r.data[INST_W-1:0] = inst_t'(INSTRUMENTS);
      end
    end
    host_expect_read = map_model[venue][locate];
    return r;
  endfunction

  task automatic reset_model();
    for (int unsigned v = 0; v < VENUES; v++) begin
      for (int unsigned l = 0; l < INSTRUMENTS; l++) map_model[v][l] = '0;
    end
    ticker_model.delete();
    expected.delete();
    prices_queue.delete();
    paced_queue.delete();
    prices_taken.delete();
    accepted_msg.delete();
    pending_valid = 1'b0;
    host_busy = 1'b0;
    stat_expected = 1'b0;
  endtask

  message_t accepted_msg[$];
  dec_t prices_queue[$];  // prices of keys already offered, not yet offered themselves

  // With decoder pacing, the prices of a message bound for the book follow its key by the two
  // normalizer cycles of hfh_fld, and those of any other message by one
  typedef struct {
    dec_t            dec;
    longint unsigned due;
    logic            book;
  } paced_t;

  paced_t          paced_queue      [$];
  logic            paced_book;  // prices on the port belong to a book-bound message
  int unsigned     paced_waits;  // cycles book-bound prices waited for their lookup
  int unsigned     paced_updates;
  int unsigned     paced_latency_max;
  int unsigned     stalled_joins;  // prices taken while the update ahead was stalled
  message_t key_msg;  // message whose key is on the port

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "FAIL: watchdog at cycle %0d", cycle);

    if (!rst_n) begin
      reset_model();
      dec_valid <= 1'b0;
      lookup_valid <= 1'b0;
      host_req_valid <= 1'b0;
      if (dec_ready || lookup_ready || host_req_ready || upd_valid || host_rsp_valid ||
          stat_inc.valid) begin
        fail("handshake signal active in reset");
      end
    end else begin
      // Host response
      if (host_rsp_valid) begin
        int unsigned wait_cycles;
        wait_cycles = int'(cycle - host_issued);
        if (!host_busy) fail("host response without a request");
        else if (host_expect_error) begin
          if (host_rsp.status != HOST_ERROR)
            fail($sformatf("illegal host request op %0d not refused", host_sent.op));
          host_refused++;
        end else begin
          unique case (host_sent.op)
            HOST_MAP_WRITE: begin
              if (wait_cycles > max_map_wait) max_map_wait = wait_cycles;
              if (host_rsp.status != HOST_OK) fail("map write refused");
              map_model[pending_venue][pending_locate] = pending_entry;
              map_writes++;
            end
            HOST_MAP_READ: begin
              if (host_rsp.status != HOST_OK) fail("map read refused");
              if (host_rsp.data[INST_W:0] !== host_expect_read) begin
                fail($sformatf(
                     "map read %h returned %h, expected %h",
                     host_sent.addr,
                     host_rsp.data[INST_W:0],
                     host_expect_read
                     ));
              end
              map_reads++;
            end
            HOST_TICKER_INSERT: begin
              if (wait_cycles > max_ticker_wait) max_ticker_wait = wait_cycles;
              if (host_rsp.status == HOST_OK) begin
                ticker_model[pending_key] = pending_instrument;
                ticker_inserted++;
              end else if (host_rsp.status == HOST_FULL) begin
                ticker_full++;
                if (ticker_model.exists(pending_key)) fail("insert of a present key reported full");
              end else fail($sformatf("ticker insert status %0d", host_rsp.status));
            end
            HOST_TICKER_DELETE: begin
              if (ticker_model.exists(pending_key)) begin
                if (host_rsp.status != HOST_OK) fail("delete of a present key failed");
                ticker_model.delete(pending_key);
                ticker_deleted++;
              end else begin
                if (host_rsp.status != HOST_NOT_FOUND) fail("delete of an absent key not reported");
                ticker_not_found++;
              end
            end
            default: fail("unexpected host operation");
          endcase
        end
        pending_valid = 1'b0;
        host_busy = 1'b0;
      end
      host_limit = (host_sent.op inside {HOST_TICKER_INSERT, HOST_TICKER_DELETE}) ? TICKER_TIMEOUT :
          MAP_TIMEOUT;
      if (host_busy && cycle - host_issued > host_limit) begin
        fail("host request starved");
        host_busy = 1'b0;
      end

      // Host request accepted
      if (host_req_valid && host_req_ready) begin
        host_req_valid <= 1'b0;
        host_busy   = 1'b1;
        host_issued = cycle;
        if (!host_expect_error) begin
          pending_valid = (host_sent.op != HOST_MAP_READ);
          pending_ticker = host_sent.op inside {HOST_TICKER_INSERT, HOST_TICKER_DELETE};
          pending_venue = host_sent.addr[INST_W+:VENUE_W];
          pending_locate = host_sent.addr[INST_W-1:0];
          pending_entry = entry_t'(host_sent.data[INST_W:0]);
          pending_key = host_sent.data[KEY_W-1:0];
          pending_delete = (host_sent.op == HOST_TICKER_DELETE);
          pending_instrument = host_sent.data[KEY_W+:INST_W];
        end
      end

      // Key accepted: the tables are read now, so the model is consulted now
      if (lookup_valid && lookup_ready) begin
        expect_t  e;
        logic     ticker_hit;
        inst_t    ticker_instrument;
        entry_t   alternate_entry;
        logic     alternate_hit;
        inst_t    alternate_instrument;
        message_t m;
        m = key_msg;
        ticker_hit = ticker_model.exists(m.key.key);
        ticker_instrument = ticker_hit ? ticker_model[m.key.key] : '0;
        e.primary =
            model_map(m, ticker_hit, ticker_instrument, map_entry_of(m.key), e.skip_primary);
        e.ambiguous = 1'b0;
        alternate_entry = map_entry_of(m.key);
        alternate_hit = ticker_hit;
        alternate_instrument = ticker_instrument;
        if (pending_valid && !pending_ticker && m.key.key_kind == KEY_LOCATE &&
            m.key.venue == pending_venue && m.key.key == pending_locate) begin
          e.ambiguous = 1'b1;
          alternate_entry = pending_entry;
        end
        if (pending_valid && pending_ticker && m.key.key_kind == KEY_TICKER &&
            m.key.key == pending_key) begin
          e.ambiguous = 1'b1;
          alternate_hit = !pending_delete;
          alternate_instrument = pending_instrument;
        end
        e.present = m.key.lookup && m.key.key_kind == KEY_TICKER && ticker_hit && !e.ambiguous &&
            m.dec.action != ACT_IGNORE;
        e.alternate =
            model_map(m, alternate_hit, alternate_instrument, alternate_entry, e.skip_alternate);
        e.accepted = cycle;
        expected.push_back(e);
        accepted_msg.push_back(m);
        if (decoder_pace) begin
          paced_queue.push_back('{dec: m.dec, due: cycle + longint'(m.key.lookup), book: m.key.lookup});
        end
        lookup_valid <= 1'b0;
        if (messages_left != 0) messages_left--;
      end

      // Prices accepted
      if (decoder_pace && dec_valid && !dec_ready && paced_book) paced_waits++;
      if (dec_valid && dec_ready && upd_valid && !upd_ready) stalled_joins++;
      if (dec_valid && dec_ready) begin
        dec_valid <= 1'b0;
        prices_taken.push_back(cycle);
      end

      // Output check
      book_took = upd_valid && upd_ready;
      stat_next = 1'b0;
      if (book_took) begin
        if (expected.size() == 0) fail("output with nothing expected");
        else begin
          expect_t e;
          message_t m;
          dec_t d;
          int unsigned latency;
          logic skipped;
          e = expected.pop_front();
          m = accepted_msg.pop_front();
          d = m.dec;
          latency = int'(cycle - e.accepted);
          if (upd === e.primary) skipped = e.skip_primary;
          else if (e.ambiguous && upd === e.alternate) skipped = e.skip_alternate;
          else begin
            fail($sformatf(
                 "update mismatch for key %h\n  got      %s\n  expected %s",
                 m.key.key,
                 show(
                     upd
                 ),
                 show(
                     e.primary
                 )
                 ));
            skipped = e.skip_primary;
          end
          if (e.ambiguous) seen_ambiguous++;
          if (latency < min_latency) min_latency = latency;
          if (latency > max_latency) max_latency = latency;
          if (decoder_pace && m.key.lookup) begin
            paced_updates++;
            if (latency > paced_latency_max) paced_latency_max = latency;
          end
          if (prices_taken.size() == 0) fail("update before its prices");
          else if (int'(cycle - prices_taken[0]) < min_join_latency) begin
            min_join_latency = int'(cycle - prices_taken[0]);
          end
          if (prices_taken.size() != 0) void'(prices_taken.pop_front());
          if (e.present) begin
            present_lookups++;
            if (skipped) present_misses++;
          end
          if (d.token) seen_token++;
          else if (d.action == ACT_IGNORE) seen_ignore++;
          else if (m.key.key_kind == KEY_TICKER) begin
            if (skipped) seen_ticker_miss++;
            else seen_ticker_hit++;
          end else if (m.key.key >= INSTRUMENTS) seen_range_miss++;
          else if (skipped) seen_map_miss++;
          else seen_map_hit++;
          stat_next = skipped;
        end
      end

      // Only the output and the skid register hold prices
      if (prices_taken.size() > 2) fail($sformatf("%0d sets of prices held", prices_taken.size()));

      // Skipped counter, one cycle after the output handshake
      if (stat_inc.valid !== stat_expected) fail("skipped counter pulse mismatch");
      else if (stat_expected && stat_inc.id != skipped_id(stat_channel))
        fail("skipped counter id mismatch");
      stat_expected = stat_next;
      stat_channel  = upd.channel;

      // Next drive values
      if (book_pace) upd_ready <= !(upd_valid && upd_ready) && (($urandom % 100) < ready_percent);
      else upd_ready <= ($urandom % 100) < ready_percent;
      if (!(lookup_valid && !lookup_ready) && messages_left > 0 &&
          ($urandom % 100) < offer_percent) begin
        key_msg = random_message();
        lookup <= key_msg.key;
        lookup_valid <= 1'b1;
        if (!decoder_pace) prices_queue.push_back(key_msg.dec);
      end
      if (decoder_pace) begin
        if (!(dec_valid && !dec_ready) && paced_queue.size() != 0 && paced_queue[0].due <= cycle)
        begin
          paced_t next;
          next = paced_queue.pop_front();
          dec <= next.dec;
          dec_valid <= 1'b1;
          paced_book = next.book;
        end
      end else if (!(dec_valid && !dec_ready) && prices_queue.size() != 0 &&
                   ($urandom % 100) < price_percent) begin
        dec <= prices_queue.pop_front();
        dec_valid <= 1'b1;
      end
      if (!host_busy && !host_req_valid && ($urandom % 100) < host_percent) begin
        host_sent = random_host_request();
        host_req <= host_sent;
        host_req_valid <= 1'b1;
      end
    end
  end

  // REGISTERED OUTPUTS
  // Every output must come from registers. In the middle of each cycle every input is changed
  // for a moment and put back, and no output may move meanwhile. The window starts after the
  // falling edge, where the resets change. The noise has its own generator, so the traffic of a
  // seed does not depend on it.
  typedef struct packed {
    logic      lookup_ready;
    logic      dec_ready;
    logic      upd_valid;
    book_upd_t upd;
    logic      host_req_ready;
    logic      host_rsp_valid;
    host_rsp_t host_rsp;
    stat_inc_t stat_inc;
  } outputs_t;

  typedef struct packed {
    logic      lookup_valid;
    lookup_t   lookup;
    logic      dec_valid;
    dec_t      dec;
    logic      upd_ready;
    logic      host_req_valid;
    host_req_t host_req;
  } inputs_t;

  localparam int unsigned INPUTS_W = $bits(inputs_t);

  logic [63:0] noise_state = 64'h9E37_79B9_7F4A_7C15;
  int unsigned output_moves;

  function automatic outputs_t sample_outputs();
    outputs_t sampled;
    sampled = '{
        lookup_ready,
        dec_ready,
        upd_valid,
        upd,
        host_req_ready,
        host_rsp_valid,
        host_rsp,
        stat_inc
    };
    return sampled;
  endfunction

  function automatic logic [INPUTS_W-1:0] next_noise();
    logic [INPUTS_W-1:0] noise;
    for (int unsigned word = 0; word < (INPUTS_W + 63) / 64; word++) begin
      noise_state = noise_state ^ (noise_state << 13);
      noise_state = noise_state ^ (noise_state >> 7);
      noise_state = noise_state ^ (noise_state << 17);
      noise = (noise << 64) | INPUTS_W'(noise_state);
    end
    return noise;
  endfunction

  always @(negedge clk) begin
    inputs_t  held;
    inputs_t  changed;
    outputs_t settled;
    #0.1;
    held = '{lookup_valid, lookup, dec_valid, dec, upd_ready, host_req_valid, host_req};
    settled = sample_outputs();
    changed = held ^ inputs_t'(next_noise());
    {lookup_valid, lookup, dec_valid, dec, upd_ready, host_req_valid, host_req} = changed;
    #0.2;
    if (sample_outputs() !== settled) output_moves++;
    {lookup_valid, lookup, dec_valid, dec, upd_ready, host_req_valid, host_req} = held;
  end

  // Engine activity seen from outside, for coverage only
  int unsigned evictions;
  int unsigned stash_peak;
  logic        motion_seen;
  int unsigned motion_reads;  // table reads that found their key in motion

  always @(posedge clk) begin
    int unsigned stash_used;
    stash_used = 0;
    for (int unsigned entry = 0; entry < CFG.stash_entries; entry++) begin
      stash_used += int'(u_dut.u_ticker.stash_valid[entry]);
    end
    if (stash_used > stash_peak) stash_peak = stash_used;
    if (u_dut.u_ticker.motion_valid && !motion_seen) evictions++;
    if (u_dut.ticker_read && u_dut.u_ticker.motion_valid &&
        u_dut.u_ticker.motion_key == u_dut.lookup.key) begin
      motion_reads++;
    end
    motion_seen <= u_dut.u_ticker.motion_valid;
  end

  // SEQUENCES

  task automatic wait_drained();
    int unsigned guard = 0;
    while (messages_left != 0 || lookup_valid || dec_valid || prices_queue.size() != 0 ||
           paced_queue.size() != 0 || expected.size() != 0 || host_busy || host_req_valid)
    begin
      @(posedge clk);
      guard++;
      if (guard > 400_000) begin
        $fatal(1,
               "FAIL: pipeline did not drain: left %0d valid %0d expected %0d host %0d/%0d %0d %0d",
               messages_left, dec_valid, expected.size(), host_busy, host_req_valid, host_issued,
               cycle);
      end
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
    host_percent  = 100;
    while (!(lookup_valid && lookup_ready)) begin
      @(posedge clk);
      waited++;
      if (dec_valid && dec_ready) fail("prices taken during initialization");
      if (waited > INIT_CYCLES + 8) $fatal(1, "FAIL: map never left initialization");
    end
    host_percent = 0;
    if (waited < INIT_CYCLES) fail($sformatf("message taken %0d cycles after reset", waited));
    wait_drained();
  endtask

  task automatic run_traffic(int unsigned count, int unsigned offer, int unsigned ready,
                             int unsigned host, int unsigned inserts);
    offer_percent  = offer;
    ready_percent  = ready;
    host_percent   = host;
    insert_percent = inserts;
    messages_left  = count;
    while (messages_left != 0 || lookup_valid) @(posedge clk);
    host_percent = 0;
    wait_drained();
  endtask

  // Fill the ticker tables with lookups running, until the load target or the first full answer
  task automatic fill_tickers(int unsigned target);
    offer_percent  = 100;
    ready_percent  = 100;
    host_percent   = 100;
    insert_percent = 100;
    while (ticker_model.size() < target && ticker_full == 0) begin
      messages_left = 100;
      repeat (50) @(posedge clk);
    end
    host_percent  = 0;
    messages_left = 0;
    wait_drained();
  endtask

  // Lookups of present tickers in every cycle while the host inserts and deletes beside them. The
  // engine only gets the tables when it forces them, so keys stay in motion for long stretches.
  task automatic churn_tickers(int unsigned count);
    int unsigned inserts_before = ticker_inserted;
    int unsigned deletes_before = ticker_deleted;
    int unsigned motion_before = motion_reads;
    int unsigned present_before = present_lookups;
    key_t keys[$];
    foreach (ticker_model[key]) keys.push_back(key);
    keys.shuffle();
    for (int unsigned index = 0; index < 32 && index < keys.size(); index++) begin
      churn_keys.push_back(keys[index]);
    end
    tickers_only   = 1'b1;
    book_pace      = 1'b0;
    delete_percent = 40;
    run_traffic(count, 100, 100, 100, 50);
    delete_percent = 8;
    tickers_only   = 1'b0;
    book_pace      = 1'b1;
    churn_keys.delete();
    $display("churn: %0d inserts, %0d deletes, %0d lookups of present keys, %0d of a key in motion",
             ticker_inserted - inserts_before, ticker_deleted - deletes_before,
             present_lookups - present_before, motion_reads - motion_before);
    if (ticker_inserted == inserts_before || ticker_deleted == deletes_before ||
        motion_reads == motion_before || present_lookups == present_before) begin
      fail("churn phase did not insert, delete and look up keys in motion together");
    end
  endtask

  // The same churn with the prices paced as hfh_fld sends them, so each lookup runs while its
  // prices are normalized. Book-bound prices must never wait for their lookup, and every
  // book-bound update leaves LATENCY cycles after its key was taken.
  task automatic paced_churn(int unsigned count);
    int unsigned inserts_before = ticker_inserted;
    int unsigned deletes_before = ticker_deleted;
    int unsigned motion_before = motion_reads;
    int unsigned present_before = present_lookups;
    int unsigned misses_before = present_misses;
    key_t keys[$];
    foreach (ticker_model[key]) keys.push_back(key);
    keys.shuffle();
    for (int unsigned index = 0; index < 32 && index < keys.size(); index++) begin
      churn_keys.push_back(keys[index]);
    end
    paced_waits       = 0;
    paced_updates     = 0;
    paced_latency_max = 0;
    decoder_pace      = 1'b1;
    tickers_only      = 1'b1;
    book_pace         = 1'b0;
    delete_percent    = 40;
    run_traffic(count, 100, 100, 100, 50);
    delete_percent = 8;
    tickers_only   = 1'b0;
    book_pace      = 1'b1;
    decoder_pace   = 1'b0;
    churn_keys.delete();
    $display("paced churn: %0d inserts, %0d deletes, %0d lookups of present keys, %0d in motion",
             ticker_inserted - inserts_before, ticker_deleted - deletes_before,
             present_lookups - present_before, motion_reads - motion_before);
    $display("paced churn: %0d book-bound updates, latest %0d cycles after the key, %0d waits",
             paced_updates, paced_latency_max, paced_waits);
    if (ticker_inserted == inserts_before || ticker_deleted == deletes_before ||
        motion_reads == motion_before || present_lookups == present_before ||
        paced_updates == 0) begin
      fail("paced churn did not insert, delete and look up keys in motion together");
    end
    if (present_misses != misses_before) fail("paced churn missed a present key");
    if (paced_waits != 0) fail($sformatf("book-bound prices waited %0d cycles for lookups",
                                         paced_waits));
    if (paced_latency_max != LATENCY) begin
      fail($sformatf("book-bound update %0d cycles after its key, expected %0d", paced_latency_max,
                     LATENCY));
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    min_latency = '1;
    max_latency = 0;
    max_map_wait = 0;
    max_ticker_wait = 0;
    dec_valid = 1'b0;
    dec = '0;
    lookup_valid = 1'b0;
    lookup = '0;
    price_percent = 100;
    min_join_latency = '1;
    present_lookups = 0;
    present_misses = 0;
    upd_ready = 1'b0;
    book_pace = 1'b1;
    decoder_pace = 1'b0;
    paced_book = 1'b0;
    narrow = 1'b0;
    tickers_only = 1'b0;
    random_keys = 1'b0;
    motion_reads = 0;
    stalled_joins = 0;
    output_moves = 0;
    evictions = 0;
    stash_peak = 0;
    host_req_valid = 1'b0;
    host_req = '0;
    offer_percent = 0;
    ready_percent = 100;
    host_percent = 0;
    insert_percent = 30;
    delete_percent = 8;
    messages_left = 0;
    reset_model();
    #0.2 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Reset state: nothing is mapped, and the host request held through initialization is taken
    check_init_window();
    run_traffic(500, 100, 100, 0, 0);

    // Locates 0 and the last one of every venue are mapped, so range errors would show as hits
    for (int unsigned v = 0; v < VENUES; v++) begin
      focus_locates.push_front(v * INSTRUMENTS + INSTRUMENTS - 1);
      focus_locates.push_front(v * INSTRUMENTS);
    end
    narrow = 1'b1;
    run_traffic(300, 100, 100, 100, 0);
    narrow = 1'b0;

    // Host writes against lookups of the same few entries, with the output held off for long
    // stretches
    narrow = 1'b1;
    run_traffic(3000, 100, 15, 100, 0);
    book_pace = 1'b0;
    run_traffic(3000, 100, 5, 100, 0);
    book_pace = 1'b1;
    narrow = 1'b0;

    // Load, then traffic at the book's pace and under heavier backpressure with host traffic
    run_traffic(4000, 100, 100, 60, 30);
    run_traffic(4000, 80, 50, 40, 30);
    book_pace = 1'b0;
    run_traffic(4000, 100, 100, 30, 30);
    book_pace = 1'b1;

    // Fill to the instrument count with lookups of present keys throughout
    $display("cycle %0d: filling the ticker map", cycle);
    fill_tickers(INSTRUMENTS);
    $display("tickers held %0d, full answers %0d", ticker_model.size(), ticker_full);
    if (ticker_full != 0) fail($sformatf("ticker map full at %0d keys", ticker_model.size()));
    run_traffic(4000, 100, 100, 50, 10);
    churn_tickers(20000);
    paced_churn(20000);

    // Keep inserting to the first full answer, which needs long eviction chains and the stash. A
    // lookup every cycle starves the engine, so keys stay in motion long enough to be looked up.
    tickers_only = 1'b1;
    book_pace = 1'b0;
    fill_tickers(CFG.ticker_slots);
    tickers_only = 1'b0;
    book_pace = 1'b1;
    $display("first full answer at %0d keys of %0d slots, %0d evictions, stash peak %0d",
             ticker_model.size(), CFG.ticker_slots, evictions, stash_peak);
    if (ticker_full == 0 || evictions == 0 || stash_peak != CFG.stash_entries) begin
      fail("fill to capacity did not reach the stash");
    end
    run_traffic(4000, 100, 100, 50, 5);

    // Reset in mid-traffic, reload and carry on
    for (int unsigned round = 0; round < 2; round++) begin
      offer_percent = 90;
      ready_percent = 70;
      host_percent  = 30;
      messages_left = 3000;
      repeat (rand_range(100, 1500)) @(posedge clk);
      apply_reset(rand_range(1, 4));
      messages_left = 0;
      check_init_window();
      run_traffic(2000, 90, 60, 60, 40);
    end

    // Capacity from empty with random keys: the specification's 90% of the slots must insert
    apply_reset(2);
    check_init_window();
    ticker_keys.delete();
    ticker_full = 0;
    random_keys = 1'b1;
    tickers_only = 1'b1;
    book_pace = 1'b0;
    fill_tickers(CFG.ticker_slots * 9 / 10);
    $display("random keys held %0d, full answers %0d", ticker_model.size(), ticker_full);
    if (ticker_full != 0)
      fail($sformatf("ticker map full at %0d random keys", ticker_model.size()));
    fill_tickers(CFG.ticker_slots);
    $display("first full answer at %0d random keys", ticker_model.size());
    tickers_only = 1'b0;
    book_pace = 1'b1;
    random_keys = 1'b0;
    run_traffic(2000, 100, 100, 20, 20);

    $display("map hits %0d misses %0d out of range %0d, ticker hits %0d misses %0d", seen_map_hit,
             seen_map_miss, seen_range_miss, seen_ticker_hit, seen_ticker_miss);
    $display("tokens %0d ignored %0d ambiguous %0d, reads of a key in motion %0d", seen_token,
             seen_ignore, seen_ambiguous, motion_reads);
    $display(
        "host: map writes %0d reads %0d, tickers inserted %0d deleted %0d absent %0d, refused %0d",
        map_writes, map_reads, ticker_inserted, ticker_deleted, ticker_not_found, host_refused);
    $display("latency min %0d max %0d cycles, longest map write %0d, longest ticker operation %0d",
             min_latency, max_latency, max_map_wait, max_ticker_wait);
    $display("prices taken behind a stalled update %0d, outputs moved with an input %0d times",
             stalled_joins, output_moves);
    if (output_moves != 0) fail($sformatf("outputs moved with an input %0d times", output_moves));
    if (seen_map_hit == 0 || seen_map_miss == 0 || seen_range_miss == 0 || seen_ticker_hit == 0 ||
        seen_ticker_miss == 0 || seen_token == 0 || seen_ignore == 0 || seen_ambiguous == 0 ||
        ticker_deleted == 0 || ticker_not_found == 0 || host_refused == 0 || map_reads == 0 ||
        motion_reads == 0 || stalled_joins == 0) begin
      fail("coverage hole");
    end
    if (min_latency != LATENCY)
      fail($sformatf("minimum latency %0d, expected %0d", min_latency, LATENCY));
    if (min_join_latency != JOIN_LATENCY)
      fail($sformatf("minimum latency from prices %0d, expected %0d", min_join_latency, JOIN_LATENCY
           ));
    if (present_misses != 0) fail($sformatf("%0d lookups missed a present key", present_misses));
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS tb_hfh_sym seed %0d", seed);
    $finish;
  end

endmodule
