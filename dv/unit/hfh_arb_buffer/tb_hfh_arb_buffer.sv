// Unit testbench of the ahead buffer against a small engine model and random store traffic.
module tb_hfh_arb_buffer;

  timeunit 1ns; timeprecision 1ps;

  import hfh_pkg::*;
  import hfh_arb_pkg::*;

  localparam hfh_cfg_t CFG = HFH_CFG;
  localparam int unsigned PORTS = CFG.ports;
  localparam int unsigned DEFER_FREE_W = $clog2(DEFER_DEPTH + 1);
  localparam int unsigned RUNS = 4;
  localparam int unsigned PAGE_BEATS = 2 * PAGE_ROWS;
  localparam longint WATCHDOG = 2_000_000;

  typedef enum int {
    PHASE_FLOW,    // reader mostly ready, a mix of stores
    PHASE_STALL,   // reader held off, runs kept, so pages run out
    PHASE_BEHIND,  // mostly behind stores, read while written
    PHASE_FOLLOW,  // sparse behind stores that the reader reaches before their writer
    PHASE_STARVE,  // reader held off with long behind stores, so the free list runs dry
    PHASE_FILL,    // short ahead stores kept in runs until the reserve is reached
    PHASE_RETAKE,  // one port's long behind stores followed while few pages are free
    PHASE_RATE,    // long ahead stores of one port kept in runs
    PHASE_DRAIN
  } phase_e;

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  longint reader_busy = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (u_dut.u_reader.state != 0) reader_busy <= reader_busy + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  // DUT
  logic        [       PORTS-1:0] store_valid;
  logic        [       PORTS-1:0] store_ready;
  store_beat_t                    store           [PORTS];
  logic        [       PORTS-1:0] store_end_valid;
  logic        [       PORTS-1:0] store_end_ready;
  end_req_t                       store_end;
  logic                           free_valid;
  page_t                          free_page;
  pages_t                         free_count;
  logic                           page_take;
  logic                           keep_write;
  logic                           keep_taken;
  page_t                          keep_page;
  keep_t                          keep;
  logic                           link_valid;
  link_t                          link;
  logic                           splice_valid;
  splice_t                        splice;
  logic        [             1:0] defer_push;
  defer_item_t                    defer_item      [    2];
  logic        [             1:0] defer_taken;
  logic        [DEFER_FREE_W-1:0] defer_free;
  logic                           deferred_valid;
  logic                           deferred_ready;
  src_beat_t                      deferred;

  hfh_arb_buffer #(
      .CFG(CFG)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .store_valid    (store_valid),
      .store_ready    (store_ready),
      .store          (store),
      .store_end_valid(store_end_valid),
      .store_end_ready(store_end_ready),
      .store_end      (store_end),
      .free_valid     (free_valid),
      .free_page      (free_page),
      .free_count     (free_count),
      .page_take      (page_take),
      .keep_write     (keep_write),
      .keep_taken     (keep_taken),
      .keep_page      (keep_page),
      .keep           (keep),
      .link_valid     (link_valid),
      .link           (link),
      .splice_valid   (splice_valid),
      .splice         (splice),
      .defer_push     (defer_push),
      .defer_item     (defer_item),
      .defer_taken    (defer_taken),
      .defer_free     (defer_free),
      .deferred_valid (deferred_valid),
      .deferred_ready (deferred_ready),
      .deferred       (deferred)
  );

  // PACKETS
  typedef struct {
    int         port;
    bit         behind;
    int         beats;
    logic [3:0] lead;
    logic [4:0] last_bytes;
    bit         aborted;
    time_t      stamp;
    head_t      head;
    page_t      first_page;
    keep_t      keep;
    bit         saw_empty;   // the free list was empty while it was written
    bit         saw_low;     // the free list was at the reserve while it was written
  } packet_t;

  typedef struct {
    int      id;
    bit      item_last;
    ticket_t ticket;
    chan_t   channel;
  } expect_t;

  packet_t packets[$];
  expect_t expected[$];
  int taken_ids[PORTS][$];  // first page taken, beats not all sent
  int end_wait[PORTS][$];  // ahead stores sent, store end not yet taken
  int want[PORTS];  // packet waiting for its first page
  int sent_beat[PORTS];
  int run_ids[RUNS][$];
  page_t hogged[$];  // pages taken only to keep the free list short
  page_t run_last[RUNS];
  int run_pages[RUNS];
  chan_t run_channel[RUNS];
  ticket_t next_ticket;
  int check_beat;

  phase_e phase;
  bit generate_on;
  int unsigned ready_percent;
  int unsigned behind_percent;
  int unsigned keep_runs_percent;
  int unsigned long_percent;
  int unsigned new_percent;
  int unsigned send_percent;
  int unsigned in_flight;
  int unsigned hog_percent;
  int unsigned release_percent = 70;  // a run is released, or else given back
  int unsigned active_ports;
  int unsigned long_min;
  int unsigned long_max;
  int unsigned splice_percent;
  int unsigned min_free;
  int unsigned take_port;
  int unsigned end_port;

  int unsigned errors;
  int unsigned stat_beats;
  int unsigned stat_items;
  int unsigned stat_followed;
  int unsigned stat_truncated;
  int unsigned stat_no_page;
  int unsigned stat_spliced;
  int unsigned stat_released;
  int unsigned stat_double_push;
  int unsigned stat_packets;
  int unsigned stat_resets;
  int unsigned stat_reused;  // and for the next packet of the same port
  int unsigned stat_retaken;  // first page taken again while its packet is still written

  function automatic int unsigned chance(input int unsigned percent);
    return ($urandom_range(99) < percent) ? 1 : 0;
  endfunction

  function automatic logic [MRG_DATA_W-1:0] beat_data(input int id, input int beat);
    logic [MRG_DATA_W-1:0] data;
    for (int word = 0; word < 4; word++) begin
      data[32*word+:32] = 32'(id) * 32'h9E37_79B9 ^ 32'(beat) * 32'h85EB_CA6B ^
          32'(word) * 32'hC2B2_AE35 ^ 32'h1234_5678;
    end
    return data;
  endfunction

  function automatic int page_count(input int beats);
    return (beats + int'(PAGE_BEATS) - 1) / int'(PAGE_BEATS);
  endfunction

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  function automatic packet_t new_packet(input int port);
    packet_t packet;
    packet.port = port;
    packet.behind = chance(behind_percent) != 0;
    packet.beats = chance(long_percent) != 0 ? int'($urandom_range(long_min, long_max)) :
        int'($urandom_range(1, 16));
    packet.lead = 4'($urandom_range(15));
    if (packet.beats == 1) begin
      packet.last_bytes = 5'($urandom_range(int'(packet.lead) + 1, 16));
    end else begin
      packet.last_bytes = 5'($urandom_range(1, 16));
    end
    packet.aborted           = chance(5) != 0;
    packet.stamp             = {$urandom, $urandom};
    packet.head              = '0;
    packet.head.channel      = chan_t'($urandom);
    packet.head.line         = 1'($urandom);
    packet.head.template_id  = tmpl_t'($urandom);
    packet.head.first        = {$urandom, $urandom};
    packet.head.count        = count_t'($urandom);
    packet.head.session      = {$urandom, $urandom};
    packet.first_page        = '0;
    packet.keep              = '0;
    packet.keep.channel      = packet.head.channel;
    packet.keep.origin       = origin_e'($urandom_range(1));
    packet.keep.template_id  = tmpl_t'($urandom);
    packet.keep.epoch        = 1'($urandom);
    packet.keep.first_seq    = {$urandom, $urandom};
    packet.keep.skip         = count_t'($urandom);
    packet.keep.count        = count_t'($urandom);
    packet.keep.venue        = venue_t'($urandom);
    packet.keep.key_kind     = key_kind_e'($urandom_range(1));
    packet.keep.every_change = 1'($urandom);
    packet.saw_empty         = 1'b0;
    packet.saw_low           = 1'b0;
    return packet;
  endfunction

  function automatic store_beat_t make_beat(input int id, input int beat);
    store_beat_t value;
    packet_t     packet;
    packet         = packets[id];
    value          = '0;
    value.first    = (beat == 0);
    value.page     = packet.first_page;
    value.behind   = packet.behind;
    value.end_kind = packet.behind ? END_NONE : END_PROVISIONAL;
    value.head     = packet.head;
    value.stamp    = packet.stamp;
    value.lead     = packet.lead;
    value.data     = beat_data(id, beat);
    value.last     = (beat == packet.beats - 1);
    value.bytes    = value.last ? packet.last_bytes : 5'd16;
    value.aborted  = value.last && packet.aborted;
    return value;
  endfunction

  function automatic bit first_of_sent(input page_t page);
    for (int port = 0; port < int'(PORTS); port++) begin
      if (taken_ids[port].size() != 0 && sent_beat[port] != 0 &&
          packets[taken_ids[port][0]].first_page == page) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void count_retake(input int taker);
    for (int port = 0; port < int'(PORTS); port++) begin
      if (taken_ids[port].size() != 0 && sent_beat[port] != 0 &&
          packets[taken_ids[port][0]].first_page == free_page) begin
        stat_retaken++;
        if (port == taker) stat_reused++;
      end
    end
  endfunction

  // ENGINE MODEL AND DRIVERS
  // Inputs are set on the falling edge from the outputs of the cycle, and handshakes are counted
  // on the rising edge.
  task automatic drive_cycle();
    bit          keep_busy;
    bit          splice_busy;
    int          pushes;
    int          id;
    int unsigned port;
    end_req_t    request;
    packet_t     packet;

    page_take       = 1'b0;
    keep_write      = 1'b0;
    keep_taken      = 1'b0;
    keep_page       = '0;
    keep            = '0;
    link_valid      = 1'b0;
    link            = '0;
    splice_valid    = 1'b0;
    splice          = '0;
    defer_push      = '0;
    defer_taken     = '0;
    defer_item[0]   = '0;
    defer_item[1]   = '0;
    store_end_ready = '0;
    keep_busy       = 1'b0;
    splice_busy     = 1'b0;
    pushes          = 0;

    // Store beats
    for (int p = 0; p < int'(PORTS); p++) begin
      if (taken_ids[p].size() != 0) begin
        id = taken_ids[p][0];
        if (!free_valid) packets[id].saw_empty = 1'b1;
        if (free_count <= pages_t'(RESERVE_PAGES)) packets[id].saw_low = 1'b1;
        if (!store_valid[p] && chance(send_percent) != 0) begin
          store_valid[p] = 1'b1;
          store[p]       = make_beat(id, sent_beat[p]);
        end
      end else begin
        store_valid[p] = 1'b0;
      end
    end

    // New packets
    for (int p = 0; p < int'(PORTS); p++) begin
      if (generate_on && p < int'(active_ports) && want[p] < 0 &&
          taken_ids[p].size() < int'(in_flight) && chance(
              new_percent
          ) != 0) begin
        packets.push_back(new_packet(p));
        want[p] = packets.size() - 1;
      end
    end

    // First pages, one take a cycle
    for (int step = 0; step < int'(PORTS); step++) begin
      port = (take_port + 1 + step) % PORTS;
      id   = want[port];
      if (!page_take && id >= 0 && free_valid) begin
        packet = packets[id];
        if (packet.behind ? (defer_free != '0) : (free_count > pages_t'(RESERVE_PAGES))) begin
          count_retake(int'(port));
          page_take              = 1'b1;
          take_port              = port;
          packets[id].first_page = free_page;
          taken_ids[port].push_back(id);
          want[port] = -1;
          stat_packets++;
          // The engine names the page it takes either by the taken flags, with any page in the
          // fields, or by the page itself
          if (packet.behind) begin
            bit by_flag;
            by_flag = chance(50) != 0;
            keep_write = 1'b1;
            keep_busy = 1'b1;
            keep_taken = by_flag;
            keep_page = by_flag ? page_t'($urandom()) : free_page;
            keep = packet.keep;
            defer_push[0] = 1'b1;
            defer_taken[0] = by_flag;
            defer_item[0] = '{
                kind: DEFER_PACKET,
                channel: packet.keep.channel,
                ticket: next_ticket,
                first_page: by_flag ? page_t'($urandom()) : free_page,
                packets: '0,
                port: port_t'(port)
            };
            expected.push_back('{id: id, item_last: 1'b1, ticket: next_ticket,
                               channel: packet.keep.channel});
            next_ticket++;
            pushes = 1;
          end
        end
      end
    end

    // Pages held back, and given back one at a time in the next phase
    if (phase == PHASE_RETAKE && !page_take && free_count >= pages_t'(2) && !first_of_sent(
            free_page
        ) && chance(
            hog_percent
        ) != 0) begin
      count_retake(-1);
      page_take = 1'b1;
      hogged.push_back(free_page);
    end

    // Store ends, one a cycle
    if (!keep_busy && chance(60) != 0) begin
      for (int step = 0; step < int'(PORTS); step++) begin
        port = (end_port + 1 + step) % PORTS;
        if (store_end_valid[port] && !store_end_ready[port] && store_end_ready == '0) begin
          store_end_ready[port] = 1'b1;
          end_port              = port;
          request               = store_end;
          if (end_wait[port].size() == 0) begin
            fail($sformatf("port %0d: store end without an ahead store", port));
          end else begin
            id = end_wait[port].pop_front();
            packet = packets[id];
            if (request.kind != END_PROVISIONAL || request.head != packet.head ||
                request.first_page != packet.first_page) begin
              fail($sformatf("packet %0d: store end kind, head or first page wrong", id));
            end
            if (request.aborted != packet.aborted) begin
              fail($sformatf(
                   "packet %0d: store end aborted %0b, expected %0b",
                   id,
                   request.aborted,
                   packet.aborted
                   ));
            end
            if (request.no_page) begin
              stat_no_page++;
              if (!packet.saw_low || int'(request.pages) >= page_count(packet.beats)) begin
                fail($sformatf(
                     "packet %0d: no page with %0d of %0d pages, reserve seen %0b",
                     id,
                     request.pages,
                     page_count(
                         packet.beats
                     ),
                     packet.saw_low
                     ));
              end
            end else if (int'(request.pages) != page_count(packet.beats)) begin
              fail(
                  $sformatf(
                  "packet %0d: %0d pages, expected %0d", id, request.pages, page_count(packet.beats)
                  ));
            end
            if (request.no_page || request.aborted || chance(splice_percent) != 0) begin
              splice_valid = 1'b1;
              splice_busy = 1'b1;
              splice = '{
                  first_page: request.first_page,
                  last_page: request.last_page,
                  pages: request.pages
              };
              stat_spliced++;
            end else begin
              int run;
              run        = int'($urandom_range(RUNS - 1));
              keep_write = 1'b1;
              keep_page  = request.first_page;
              keep       = packet.keep;
              if (run_ids[run].size() != 0) begin
                link_valid = 1'b1;
                link       = '{from_page: run_last[run], to_page: request.first_page};
              end else begin
                run_pages[run]   = 0;
                run_channel[run] = packet.keep.channel;
              end
              run_ids[run].push_back(id);
              run_last[run] = request.last_page;
              run_pages[run] += int'(request.pages);
            end
          end
        end
      end
    end

    // Runs released or given back
    if (chance(phase == PHASE_STALL ? 2 : 8) != 0) begin
      int run;
      run = int'($urandom_range(RUNS - 1));
      if (run_ids[run].size() != 0 && (phase == PHASE_DRAIN || chance(
              keep_runs_percent
          ) == 0)) begin
        if (chance(release_percent) != 0) begin
          if (int'(defer_free) > pushes) begin
            int slot;
            slot = (pushes == 0 && chance(50) != 0) ? 0 : 1;
            if (pushes == 1) stat_double_push++;
            defer_push[slot] = 1'b1;
            defer_item[slot] = '{
                kind: DEFER_RELEASE,
                channel: run_channel[run],
                ticket: next_ticket,
                first_page: packets[run_ids[run][0]].first_page,
                packets: (PAGE_W + 1)'(run_ids[run].size()),
                port: '0
            };
            for (int index = 0; index < run_ids[run].size(); index++) begin
              expected.push_back('{id: run_ids[run][index],
                                 item_last: index == run_ids[run].size() - 1, ticket: next_ticket,
                                 channel: run_channel[run]});
            end
            next_ticket++;
            run_ids[run].delete();
            stat_released++;
          end
        end else if (!splice_busy) begin
          splice_valid = 1'b1;
          splice = '{
              first_page: packets[run_ids[run][0]].first_page,
              last_page: run_last[run],
              pages: pages_t'(run_pages[run])
          };
          run_ids[run].delete();
          stat_spliced++;
        end
      end
    end

    if (phase != PHASE_RETAKE && hogged.size() != 0 && !splice_valid) begin
      splice_valid = 1'b1;
      splice       = '{first_page: hogged[0], last_page: hogged[0], pages: pages_t'(1)};
      void'(hogged.pop_front());
    end

    deferred_ready = chance(ready_percent) != 0;
    if (int'(free_count) < int'(min_free)) min_free = free_count;
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      drive_cycle();
    end
  end

  // Handshakes
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < int'(PORTS); p++) begin
        if (store_valid[p] && store_ready[p]) begin
          if (store[p].last) begin
            int id;
            id = taken_ids[p].pop_front();
            if (!packets[id].behind) begin
              end_wait[p].push_back(id);
            end
            sent_beat[p] = 0;
          end else begin
            sent_beat[p]++;
          end
          store_valid[p] <= 1'b0;
        end
      end
      if (deferred_valid && deferred_ready) begin
        check_beat_out();
      end
    end
  end

  // DEFERRED BEATS
  task automatic check_beat_out();
    expect_t   item;
    packet_t   packet;
    mrg_beat_t beat;
    bit        truncated;
    bit        at_end;
    stat_beats++;
    if (expected.size() == 0) begin
      fail("deferred beat with nothing expected");
      return;
    end
    item      = expected[0];
    packet    = packets[item.id];
    beat      = deferred.beat;
    at_end    = (check_beat == packet.beats - 1);
    truncated = beat.last && !at_end;
    if (truncated) begin
      stat_truncated++;
      if (!packet.behind || !packet.saw_empty || (check_beat + 1) % int'(PAGE_BEATS) != 0 ||
          !beat.aborted || beat.bytes != 5'd16) begin
        fail($sformatf(
             "packet %0d: cut at beat %0d of %0d without a refused page",
             item.id,
             check_beat,
             packet.beats
             ));
      end
    end else begin
      if (beat.last != at_end)
        fail($sformatf("packet %0d beat %0d: last wrong", item.id, check_beat));
      if (beat.bytes != (at_end ? packet.last_bytes : 5'd16)) begin
        fail($sformatf("packet %0d beat %0d: bytes %0d", item.id, check_beat, beat.bytes));
      end
      if (beat.aborted != (at_end && packet.aborted)) begin
        fail($sformatf("packet %0d beat %0d: abort mark wrong", item.id, check_beat));
      end
    end
    if (beat.first != (check_beat == 0))
      fail($sformatf("packet %0d beat %0d: first wrong", item.id, check_beat));
    if (beat.lead != (check_beat == 0 ? packet.lead : 4'd0)) begin
      fail($sformatf("packet %0d beat %0d: lead %0d", item.id, check_beat, beat.lead));
    end
    if (beat.data != beat_data(item.id, check_beat)) begin
      fail($sformatf("packet %0d beat %0d: data differs", item.id, check_beat));
    end
    if (beat.source != '0) fail("source field set");
    if (!deferred.ticketed || deferred.ticket != item.ticket || deferred.channel != item.channel)
    begin
      fail($sformatf("packet %0d: ticket or channel wrong", item.id));
    end
    if (deferred.item_last != (beat.last && item.item_last)) begin
      fail($sformatf("packet %0d beat %0d: item_last wrong", item.id, check_beat));
    end
    if (beat.first) begin
      desc_t desc;
      desc              = '0;
      desc.channel      = packet.keep.channel;
      desc.template_id  = packet.keep.template_id;
      desc.origin       = packet.keep.origin;
      desc.epoch        = packet.keep.epoch;
      desc.first_seq    = packet.keep.first_seq;
      desc.skip         = packet.keep.skip;
      desc.count        = packet.keep.count;
      desc.venue        = packet.keep.venue;
      desc.key_kind     = packet.keep.key_kind;
      desc.every_change = packet.keep.every_change;
      desc.stamp        = packet.stamp;
      if (beat.desc != desc) fail($sformatf("packet %0d: descriptor differs", item.id));
      if (packet.behind && !u_dut.u_reader.use_table) stat_followed++;
    end
    if (beat.last) begin
      void'(expected.pop_front());
      check_beat = 0;
      if (item.item_last) stat_items++;
    end else begin
      check_beat++;
    end
  endtask

  // PAGE ACCOUNTING
  // With every packet read or given back, the free list holds each page exactly once.
  task automatic check_pages();
    bit    [PAGES-1:0] seen;
    page_t             page;
    seen = '0;
    page = free_page;
    if (free_count != pages_t'(PAGES) || !free_valid) begin
      fail($sformatf("%0d pages free after the drain", free_count));
    end
    for (int step = 0; step < int'(PAGES); step++) begin
      if (seen[page]) begin
        fail($sformatf("page %0d twice in the free list", page));
        break;
      end
      seen[page] = 1'b1;
      if (step != int'(PAGES) - 1) page = u_dut.u_pages.links[page];
    end
    if (page != u_dut.u_pages.tail) fail("free list does not end at its tail");
  endtask

  function automatic bit drained();
    for (int p = 0; p < int'(PORTS); p++) begin
      if (want[p] >= 0 || taken_ids[p].size() != 0 || end_wait[p].size() != 0 ||
          store_end_valid[p]) begin
        return 1'b0;
      end
    end
    for (int run = 0; run < int'(RUNS); run++) begin
      if (run_ids[run].size() != 0) return 1'b0;
    end
    if (hogged.size() != 0) return 1'b0;
    return expected.size() == 0 && !deferred_valid &&
        defer_free == DEFER_FREE_W'(DEFER_DEPTH) && u_dut.u_reader.state == 0 &&
        !u_dut.u_reader.spent_valid;
  endfunction

  // RESET IN TRAFFIC
  // Everything in flight is lost with the reset, and the buffer comes back with every page free
  // and takes a first beat in its first cycle.
  task automatic reset_in_traffic();
    @(negedge clk);
    rst_n = 1'b0;
    stat_resets++;
    for (int p = 0; p < int'(PORTS); p++) begin
      taken_ids[p].delete();
      end_wait[p].delete();
      want[p]        = -1;
      sent_beat[p]   = 0;
      store_valid[p] = 1'b0;
    end
    for (int run = 0; run < int'(RUNS); run++) run_ids[run].delete();
    hogged.delete();
    expected.delete();
    check_beat      = 0;
    page_take       = 1'b0;
    keep_write      = 1'b0;
    keep_taken      = 1'b0;
    link_valid      = 1'b0;
    splice_valid    = 1'b0;
    defer_push      = '0;
    defer_taken     = '0;
    store_end_ready = '0;
    deferred_ready  = 1'b0;
    repeat (3) @(negedge clk);
    if (deferred_valid || store_ready != {PORTS{1'b0}} || store_end_valid != '0) begin
      fail("an output is active during reset");
    end
    rst_n = 1'b1;
    #0.1;
    if (!free_valid || free_count != pages_t'(PAGES) || free_page != '0 ||
        defer_free != DEFER_FREE_W'(DEFER_DEPTH) || deferred_valid) begin
      fail("buffer not empty after reset");
    end
  endtask

  task automatic drain(input int unsigned percent);
    int timeout;
    generate_on = 1'b0;
    phase = PHASE_DRAIN;
    ready_percent = percent;
    keep_runs_percent = 0;
    timeout = 0;
    while (!drained() && timeout < 200000) begin
      @(posedge clk);
      timeout++;
    end
    repeat (20) @(posedge clk);
    if (!drained()) fail($sformatf("not drained: %0d packets still expected", expected.size()));
  endtask

  task automatic run_phase(input phase_e which, input int cycles);
    // Packets still waiting for a first page are dropped, as the engine would drop them
    for (int p = 0; p < int'(PORTS); p++) want[p] = -1;
    phase = which;
    new_percent = 30;
    send_percent = 80;
    in_flight = 2;
    hog_percent = 0;
    active_ports = PORTS;
    long_min = 17;
    long_max = 92;
    splice_percent = 25;
    case (which)
      PHASE_FLOW: begin
        ready_percent = 85;
        behind_percent = 40;
        keep_runs_percent = 40;
        long_percent = 25;
      end
      PHASE_STALL: begin
        ready_percent = 0;
        behind_percent = 60;
        keep_runs_percent = 100;
        long_percent = 80;
      end
      PHASE_BEHIND: begin
        ready_percent = 60;
        behind_percent = 90;
        keep_runs_percent = 20;
        long_percent = 30;
      end
      PHASE_STARVE: begin
        ready_percent = 0;
        behind_percent = 100;
        keep_runs_percent = 100;
        long_percent = 100;
        long_min = 49;
      end
      PHASE_FILL: begin
        ready_percent = 100;
        behind_percent = 0;
        keep_runs_percent = 100;
        long_percent = 0;
      end
      PHASE_RETAKE: begin
        ready_percent = 100;
        behind_percent = 100;
        keep_runs_percent = 100;
        long_percent = 100;
        long_min = 17;
        long_max = 32;
        active_ports = 1;
        new_percent = 20;
        send_percent = 70;
        in_flight = 4;
        hog_percent = 60;
      end
      PHASE_RATE: begin
        ready_percent = 0;
        behind_percent = 0;
        keep_runs_percent = 100;
        long_percent = 100;
        long_min = 60;
        active_ports = 1;
        new_percent = 50;
        splice_percent = 0;
      end
      PHASE_FOLLOW: begin
        ready_percent = 95;
        behind_percent = 100;
        keep_runs_percent = 0;
        long_percent = 50;
        new_percent = 3;
        active_ports = 1;
      end
      default: begin
        ready_percent = 70;
        keep_runs_percent = 0;
      end
    endcase
    repeat (cycles) @(posedge clk);
  endtask

  initial begin
    int unsigned seed;
    int unsigned rate_beats;
    int          rate_cycles;
    longint      rate_start;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    min_free = PAGES;
    next_ticket = '0;
    check_beat = 0;
    take_port = 0;
    end_port = 0;
    generate_on = 1'b1;
    for (int p = 0; p < int'(PORTS); p++) begin
      want[p] = -1;
      sent_beat[p] = 0;
      store_valid[p] = 1'b0;
      store[p] = '0;
    end
    store_end_ready = '0;
    page_take = 1'b0;
    keep_write = 1'b0;
    keep_taken = 1'b0;
    keep_page = '0;
    keep = '0;
    link_valid = 1'b0;
    link = '0;
    splice_valid = 1'b0;
    splice = '0;
    defer_push = '0;
    defer_taken = '0;
    defer_item[0] = '0;
    defer_item[1] = '0;
    deferred_ready = 1'b0;

    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int round = 0; round < 4; round++) begin
      run_phase(PHASE_FLOW, 20000);
      run_phase(PHASE_FOLLOW, 10000);
      run_phase(PHASE_STALL, 6000);
      run_phase(PHASE_FILL, 3000);
      run_phase(PHASE_RETAKE, 6000);
      run_phase(PHASE_FOLLOW, 10000);
      run_phase(PHASE_STARVE, 3000);
      run_phase(PHASE_FLOW, 6000);
      run_phase(PHASE_BEHIND, 20000);
      run_phase(PHASE_FLOW, int'($urandom_range(100, 3000)));
      reset_in_traffic();
    end

    drain(70);
    check_pages();

    // Read rate of a long release with the merge always ready
    generate_on = 1'b1;
    run_phase(PHASE_RATE, 700);
    generate_on = 1'b0;
    repeat (200) @(posedge clk);
    rate_beats = stat_beats;
    rate_start = reader_busy;
    release_percent = 100;
    drain(100);
    rate_cycles = int'(reader_busy - rate_start);
    rate_beats  = stat_beats - rate_beats;
    $display("releases read at %0d beats in %0d busy cycles", rate_beats, rate_cycles);
    if (rate_beats < 150 || rate_beats * 10 < rate_cycles * 8) begin
      fail("the reader does not keep up with a beat a cycle on a long release");
    end
    check_pages();

    $display("packets %0d, deferred beats %0d, items %0d, releases %0d, splices %0d", stat_packets,
             stat_beats, stat_items, stat_released, stat_spliced);
    $display("followed %0d, cut behind %0d, no page %0d, two pushes %0d, fewest free %0d",
             stat_followed, stat_truncated, stat_no_page, stat_double_push, min_free);
    $display("first pages taken again while written %0d, by the same port %0d, resets %0d",
             stat_retaken, stat_reused, stat_resets);
    if (stat_followed == 0 || stat_truncated == 0 || stat_no_page == 0 || stat_released == 0 ||
        stat_double_push == 0 || stat_retaken == 0 || stat_reused == 0) begin
      fail("a case was never reached");
    end
    if (errors == 0) begin
      $display("PASS: hfh_arb_buffer");
    end else begin
      $display("FAIL: hfh_arb_buffer, %0d errors", errors);
    end
    $finish;
  end

endmodule
