// Unit testbench of one payload port against a byte-level model of its heads, beats and ends.
module tb_hfh_arb_port;

  timeunit 1ns; timeprecision 100ps;

  import hfh_pkg::*;
  import hfh_arb_pkg::*;

  localparam int unsigned CHANNELS = 64;
  localparam int unsigned PORT = 2;
  localparam int unsigned RANDOM_FRAMES = 3000;
  localparam int unsigned RATE_FRAMES = 40;
  localparam int unsigned RATE_BYTES = 400;
  localparam int unsigned STALL_LIMIT = 20000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  logic        beat_valid;
  logic        beat_ready;
  pay_beat_t   beat;
  pkt_info_t   info;
  logic        map_write;
  chan_t       map_channel;
  tmpl_t       map_template;
  template_t   templates      [MAX_TEMPLATES];
  logic        head_valid;
  logic        head_ready;
  head_t       head;
  logic        decision_valid;
  decision_t   decision;
  page_t       decision_page;
  logic        end_valid;
  logic        end_ready;
  end_req_t    end_req;
  logic        live_valid;
  logic        live_ready;
  src_beat_t   live;
  logic        live_due;
  ticket_t     shown_ticket;  // the last ticket loaded
  logic        store_valid;
  logic        store_ready;
  store_beat_t store;

  hfh_arb_port #(
      .CHANNELS(CHANNELS),
      .PORT    (PORT)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .beat_valid    (beat_valid),
      .beat_ready    (beat_ready),
      .beat          (beat),
      .info          (info),
      .map_write     (map_write),
      .map_channel   (map_channel),
      .map_template  (map_template),
      .templates     (templates),
      .head_valid    (head_valid),
      .head_ready    (head_ready),
      .head          (head),
      .decision_valid(decision_valid),
      .decision      (decision),
      .decision_page (decision_page),
      .end_valid     (end_valid),
      .end_ready     (end_ready),
      .end_req       (end_req),
      .live_valid    (live_valid),
      .live_ready    (live_ready),
      .live          (live),
      .live_due      (live_due),
      .store_valid   (store_valid),
      .store_ready   (store_ready),
      .store         (store)
  );

  // FRAMES
  class frame_c;
    int unsigned channel;
    bit line;
    longint unsigned stamp;
    int unsigned tmpl;
    byte unsigned payload[$];
    bit aborted;
    bit empty_tail;  // the abort mark comes on an extra word with no bytes
    decide_e script[$];  // retries, then the final action
    decision_t final_decision;
    page_t final_page;  // first page of a store, shown with the decision
  endclass

  // Expected beat, with the range of bytes that carry payload
  typedef struct {
    logic       first;
    logic       last;
    logic       aborted;
    logic [3:0] lead;
    logic [4:0] bytes;
    int         data_from;
    int         data_to;
    byte        data[16];
    int         frame;
  } beat_exp_t;

  // Frames in order, and what the port owes for them
  frame_c      frames                                                 [       $];
  beat_exp_t   live_expected                                          [       $];
  beat_exp_t   store_expected                                         [       $];
  int          end_expected                                           [       $];  // frame index

  int          decide_index;  // frame whose head the port raises next
  int          sent_frames;
  int          errors;
  bit          in_reset;
  int          resets;
  int unsigned map_table                                              [CHANNELS];

  // Test knobs
  int unsigned gap_percent;
  int unsigned head_percent;
  int unsigned live_percent;
  int unsigned store_percent;
  int unsigned end_percent;
  int unsigned decide_max;
  int unsigned rewrite_percent;
  bit          rate_mode;

  task automatic fail(input string message);
    errors++;
    $display("ERROR t=%0t: %s", $time, message);
    if (errors > 20) begin
      $display("FAIL: too many errors");
      $finish;
    end
  endtask

  // TEMPLATES
  function automatic field_t make_field(input int offset, input int bytes);
    field_t field;
    field.offset = 8'(offset);
    field.bytes  = 4'(bytes);
    return field;
  endfunction

  task automatic set_template(input int id, input int header, input bit little, input int seq_at,
                              input int seq_bytes, input int count_at, input int count_bytes,
                              input int session_at, input int session_bytes);
    templates[id]               = '0;
    templates[id].little_endian = little;
    templates[id].header_bytes  = 8'(header);
    templates[id].seq           = make_field(seq_at, seq_bytes);
    templates[id].count         = make_field(count_at, count_bytes);
    templates[id].session       = make_field(session_at, session_bytes);
  endtask

  task automatic random_template(input int id);
    int header;
    int seq_bytes;
    int count_bytes;
    int session_bytes;
    header        = $urandom_range(10, 120);
    seq_bytes     = $urandom_range(1, 8);
    count_bytes   = $urandom_range(1, 2);
    session_bytes = $urandom_range(0, 8);
    set_template(id, header, 1'($urandom_range(1)), $urandom_range(header - seq_bytes), seq_bytes,
                 $urandom_range(header - count_bytes), count_bytes, $urandom_range(
                 header - session_bytes), session_bytes);
  endtask

  function automatic int clamp(input int value, input int limit);
    return (value > limit) ? limit : value;
  endfunction

  function automatic int fields_end(input template_t tmpl);
    int last;
    last = int'(tmpl.seq.offset) + clamp(int'(tmpl.seq.bytes), 8);
    if (tmpl.count.bytes != 0 && int'(tmpl.count.offset) + clamp(
            int'(tmpl.count.bytes), 2
        ) > last) begin
      last = int'(tmpl.count.offset) + clamp(int'(tmpl.count.bytes), 2);
    end
    if (tmpl.session.bytes != 0 && int'(tmpl.session.offset) + clamp(
            int'(tmpl.session.bytes), 8
        ) > last) begin
      last = int'(tmpl.session.offset) + clamp(int'(tmpl.session.bytes), 8);
    end
    return last;
  endfunction

  function automatic longint unsigned field_value(input frame_c frame, input field_t field,
                                                  input int limit, input bit little);
    longint unsigned value;
    int              bytes;
    value = 0;
    bytes = clamp(int'(field.bytes), limit);
    for (int i = 0; i < bytes; i++) begin
      longint unsigned part;
      int              at;
      at   = int'(field.offset) + i;
      part = 64'(frame.payload[at]);
      if (little) begin
        value = value | (part << (8 * i));
      end else begin
        value = (value << 8) | part;
      end
    end
    return value;
  endfunction

  // MODEL
  function automatic head_t expected_head(input frame_c frame);
    head_t     expected;
    template_t tmpl;
    tmpl                  = templates[frame.tmpl];
    expected              = '0;
    expected.channel      = chan_t'(frame.channel);
    expected.line         = frame.line;
    expected.template_id  = tmpl_t'(frame.tmpl);
    expected.short_packet = !frame.aborted && frame.payload.size() < fields_end(tmpl);
    if (!expected.short_packet) begin
      expected.first   = field_value(frame, tmpl.seq, 8, tmpl.little_endian);
      expected.count   = count_t'(field_value(frame, tmpl.count, 2, tmpl.little_endian));
      expected.session = field_value(frame, tmpl.session, 8, tmpl.little_endian);
    end
    return expected;
  endfunction

  // A frame whose abort mark comes before its header fields raises no head
  function automatic bit cut_frame(input frame_c frame);
    return frame.aborted && frame.payload.size() < fields_end(templates[frame.tmpl]);
  endfunction

  function automatic bit head_matches(input head_t actual, input head_t expected);
    if (actual.channel != expected.channel || actual.line != expected.line ||
        actual.template_id != expected.template_id ||
        actual.short_packet != expected.short_packet) begin
      return 1'b0;
    end
    return expected.short_packet || (actual.first == expected.first &&
        actual.count == expected.count &&
        actual.session == expected.session);
  endfunction

  function automatic string show_head(input head_t value);
    return $sformatf(
        "ch %0d line %0d tmpl %0d short %0b s %h count %h session %h",
        value.channel,
        value.line,
        value.template_id,
        value.short_packet,
        value.first,
        value.count,
        value.session
    );
  endfunction

  function automatic int word_count(input frame_c frame);
    int bytes;
    bytes = frame.payload.size();
    if (bytes == 0) begin
      return 1;
    end
    return (bytes + 7) / 8 + (frame.empty_tail ? 1 : 0);
  endfunction

  // Payload byte j goes to byte j mod 16 of its beat, from the beat that holds the header's end
  task automatic expect_beats(input int index, input bit to_store);
    frame_c    frame;
    beat_exp_t item;
    int        header;
    int        kept_beat;
    int        lead;
    int        length;
    int        last_beat;
    int        beat_end;
    frame     = frames[index];
    header    = int'(templates[frame.tmpl].header_bytes);
    kept_beat = header / 16;
    lead      = header % 16;
    length    = frame.payload.size();
    last_beat = (word_count(frame) - 1) / 2;
    if (last_beat < kept_beat) begin
      item           = '{default: 0};
      item.first     = 1'b1;
      item.last      = 1'b1;
      item.aborted   = frame.aborted;
      item.lead      = 4'(lead);
      item.bytes     = 5'(lead + int'(frame.aborted));
      item.data_from = 0;
      item.data_to   = 0;
      item.frame     = index;
      if (to_store) store_expected.push_back(item);
      else live_expected.push_back(item);
      return;
    end
    for (int b = kept_beat; b <= last_beat; b++) begin
      item = '{default: 0};
      item.first = (b == kept_beat);
      item.last = (b == last_beat);
      item.aborted = item.last && frame.aborted;
      item.lead = item.first ? 4'(lead) : 4'd0;
      beat_end = item.last ? length - 16 * b : 16;
      item.bytes     = (beat_end > int'(item.lead)) ? 5'(beat_end) :
          5'(int'(item.lead) + int'(item.aborted));
      item.data_from = int'(item.lead);
      item.data_to = (beat_end > int'(item.lead)) ? beat_end : int'(item.lead);
      item.frame = index;
      for (int i = item.data_from; i < item.data_to; i++) begin
        item.data[i] = frame.payload[16*b+i];
      end
      if (to_store) store_expected.push_back(item);
      else live_expected.push_back(item);
    end
  endtask

  function automatic bit needs_end(input decision_t decided);
    return decided.end_kind == END_CONFIRM || decided.end_kind == END_PREV_TAIL ||
        (decided.end_kind == END_PROVISIONAL && decided.action == DECIDE_DROP);
  endfunction

  // FRAME SOURCE
  function automatic frame_c make_frame(input bit simple);
    frame_c    frame;
    template_t tmpl;
    int        length;
    int        pick;
    frame         = new();
    frame.channel = $urandom_range(CHANNELS - 1);
    frame.line    = 1'($urandom_range(1));
    frame.stamp   = {$urandom(), $urandom()};
    frame.tmpl    = map_table[frame.channel];
    tmpl          = templates[frame.tmpl];
    pick          = $urandom_range(99);
    if (simple) begin
      length = RATE_BYTES;
    end else if (pick < 10) begin
      length = $urandom_range(fields_end(tmpl) + 1);
    end else if (pick < 30) begin
      length = int'(tmpl.header_bytes) + $urandom_range(24) - 6;
      if (length < 0) length = 0;
    end else if (pick < 95) begin
      length = int'(tmpl.header_bytes) + $urandom_range(300);
    end else begin
      length = $urandom_range(1472);
    end
    if ($urandom_range(99) < 10) begin
      length = (length + 7) / 8 * 8;
    end
    for (int i = 0; i < length; i++) begin
      frame.payload.push_back(8'($urandom()));
    end
    frame.aborted = !simple && ($urandom_range(99) < 15);
    // hfh_hdr sends a partial word only as the last one
    frame.empty_tail = frame.aborted && length > 0 && (length % 8 == 0) && ($urandom_range(1) == 1);

    // Decision script
    if (simple) begin
      frame.script.push_back(DECIDE_FORWARD);
    end else begin
      while ($urandom_range(
          99
      ) < 15) begin
        frame.script.push_back(DECIDE_RETRY);
      end
      pick = $urandom_range(99);
      frame.script.push_back(pick < 40 ? DECIDE_FORWARD : pick < 70 ? DECIDE_STORE : DECIDE_DROP);
    end
    frame.final_decision              = '0;
    frame.final_decision.action       = frame.script[$];
    frame.final_decision.end_kind     = simple ? END_NONE : end_kind_e'($urandom_range(3));
    frame.final_decision.behind       = 1'($urandom_range(1));
    frame.final_decision.ticket       = ticket_t'($urandom());
    frame.final_page                  = page_t'($urandom());
    frame.final_decision.first_seq    = {$urandom(), $urandom()};
    frame.final_decision.skip         = count_t'($urandom());
    frame.final_decision.count        = count_t'($urandom());
    frame.final_decision.epoch        = 1'($urandom_range(1));
    frame.final_decision.venue        = venue_t'($urandom());
    frame.final_decision.key_kind     = key_kind_e'($urandom_range(1));
    frame.final_decision.every_change = 1'($urandom_range(1));
    return frame;
  endfunction

  // Words are driven at the falling edge and taken at the next rising edge when ready is high
  // A frame that a reset has cut is never resumed, even when the reset began and ended within a gap
  task automatic send_frame(input frame_c frame);
    int words;
    int length;
    int generation;
    generation = resets;
    words = word_count(frame);
    length = frame.payload.size();
    for (int w = 0; w < words; w++) begin
      @(negedge clk);
      while (!rate_mode && $urandom_range(
          99
      ) < gap_percent) begin
        beat_valid = 1'b0;
        beat       = pay_beat_t'({$urandom(), $urandom(), $urandom()});
        @(negedge clk);
      end
      if (in_reset || resets != generation) begin
        beat_valid = 1'b0;
        return;
      end
      beat_valid = 1'b1;
      beat       = '0;
      beat.data  = {$urandom(), $urandom()};
      for (int lane = 0; lane < 8; lane++) begin
        if (8 * w + lane < length) begin
          beat.data[8*lane+:8] = frame.payload[8*w+lane];
          beat.keep[lane]      = 1'b1;
        end
      end
      beat.first   = (w == 0);
      beat.last    = (w == words - 1);
      beat.aborted = beat.last && frame.aborted;
      info         = pkt_info_t'({$urandom(), $urandom(), $urandom()});
      if (w == 0) begin
        info.channel = chan_t'(frame.channel);
        info.line    = frame.line;
        info.stamp   = frame.stamp;
      end
      while (!beat_ready) begin
        @(negedge clk);
        if (in_reset) begin
          beat_valid = 1'b0;
          return;
        end
      end
      @(posedge clk);
    end
    @(negedge clk);
    beat_valid = 1'b0;
  endtask

  initial begin : source
    beat_valid = 1'b0;
    beat       = '0;
    info       = '0;
    wait (rst_n);
    forever begin
      int generation;
      wait (sent_frames < frames.size());
      generation = resets;
      send_frame(frames[sent_frames]);
      if (in_reset || resets != generation) begin
        wait (!in_reset);
      end else begin
        sent_frames++;
      end
    end
  end

  // RESPONDERS AND CHECKS
  int     decide_wait;  // cycles until the next decision, -1 when none is due
  int     cut_frames;
  int     script_step;
  bit     forward_open;
  int     live_frame;
  int     idle_cycles;
  longint cycle;
  longint first_push;
  longint last_live;
  longint last_beat_cycle;
  int     words_pushed;
  int     rate_gap_max;
  int     sweep_channel = -1;  // map rewrite in progress

  function automatic string show_frame(input int index);
    frame_c frame;
    frame = frames[index];
    return $sformatf(
        "frame %0d: channel %0d template %0d bytes %0d aborted %0b empty tail %0b",
        index,
        frame.channel,
        frame.tmpl,
        frame.payload.size(),
        frame.aborted,
        frame.empty_tail
    );
  endfunction

  task automatic check_beat(input string stream, input beat_exp_t expected, input mrg_beat_t actual,
                            input logic [4:0] bytes, input logic [3:0] lead);
    if (actual.first != expected.first || actual.last != expected.last ||
        actual.aborted != expected.aborted || lead != expected.lead || bytes != expected.bytes) begin
      fail($sformatf(
           "%s beat of frame %0d: first %0b last %0b aborted %0b lead %0d bytes %0d, expected %0b %0b %0b %0d %0d",
           stream,
           expected.frame,
           actual.first,
           actual.last,
           actual.aborted,
           lead,
           bytes,
           expected.first,
           expected.last,
           expected.aborted,
           expected.lead,
           expected.bytes
           ));
      $display("  %s", show_frame(expected.frame));
    end
    for (int i = expected.data_from; i < expected.data_to; i++) begin
      if (actual.data[8*i+:8] != expected.data[i]) begin
        fail($sformatf(
             "%s beat of frame %0d: byte %0d is %02x, expected %02x",
             stream,
             expected.frame,
             i,
             actual.data[8*i+:8],
             expected.data[i]
             ));
      end
    end
  endtask

  initial begin : monitor
    beat_exp_t expected;
    frame_c    frame;
    decision_t decided;
    head_t     model_head;
    mrg_beat_t as_beat;
    map_write      = 1'b0;
    map_channel    = '0;
    map_template   = '0;
    head_ready     = 1'b0;
    decision_valid = 1'b0;
    decision       = '0;
    decision_page  = '0;
    end_ready      = 1'b0;
    live_ready     = 1'b0;
    store_ready    = 1'b0;
    decide_wait    = -1;
    script_step    = 0;
    forward_open   = 1'b0;
    cycle          = 0;
    rate_gap_max   = 0;
    cut_frames     = 0;
    wait (rst_n);
    forever begin
      @(negedge clk);
      cycle++;

      // Nothing may be offered or taken while in reset
      if (in_reset) begin
        decision_valid = 1'b0;
        map_write      = 1'b0;
        decide_wait    = -1;
        script_step    = 0;
        forward_open   = 1'b0;
        #1;
        if (beat_ready || head_valid || live_valid || store_valid || end_valid || live_due) begin
          fail("port active in reset");
        end
        continue;
      end

      // Drive this cycle's inputs
      head_ready     = $urandom_range(99) < head_percent;
      live_ready     = $urandom_range(99) < live_percent;
      store_ready    = $urandom_range(99) < store_percent;
      end_ready      = $urandom_range(99) < end_percent;
      decision_valid = 1'b0;
      decision       = decision_t'({$urandom(), $urandom(), $urandom(), $urandom()});
      decision_page  = page_t'($urandom());
      if (decide_wait == 0) begin
        frame = frames[decide_index];
        decision_valid = 1'b1;
        if (frame.script[script_step] == DECIDE_RETRY) begin
          decision.action = DECIDE_RETRY;
          script_step++;
        end else begin
          decision = frame.final_decision;
          decision_page = frame.final_page;
          script_step = 0;
          if (decision.action == DECIDE_FORWARD) begin
            expect_beats(decide_index, 1'b0);
          end else if (decision.action == DECIDE_STORE) begin
            expect_beats(decide_index, 1'b1);
          end
          if (needs_end(decision)) begin
            end_expected.push_back(decide_index);
          end
          decide_index++;
        end
        decide_wait = -1;
      end else if (decide_wait > 0) begin
        decide_wait--;
      end
      if (sweep_channel >= 0) begin
        map_write     = 1'b1;
        map_channel   = chan_t'(sweep_channel);
        sweep_channel = (sweep_channel == CHANNELS - 1) ? -1 : sweep_channel + 1;
      end else begin
        map_write   = !rate_mode && ($urandom_range(99) < rewrite_percent);
        map_channel = chan_t'($urandom_range(CHANNELS - 1));
      end
      map_template = tmpl_t'(map_table[map_channel]);
      #1;

      // LIVE DUE
      // The merge sees the decision itself, so the port shows only the packet after it
      if (live_due != forward_open) begin
        fail($sformatf("live_due %0b, expected %0b", live_due, !live_due));
      end
      if (decision_valid && decision.action == DECIDE_FORWARD) begin
        forward_open = 1'b1;
      end

      // The merge looks a packet's ticket up when its decision lands
      if (live_valid && live.ticket != shown_ticket) begin
        fail($sformatf("live ticket %0d, loaded %0d", live.ticket, shown_ticket));
      end
      if (decision_valid && decision.action != DECIDE_RETRY) shown_ticket = decision.ticket;

      // HEAD
      while (decide_wait < 0 && decide_index < sent_frames && cut_frame(
          frames[decide_index]
      )) begin
        decide_index++;
        cut_frames++;
      end
      if (head_valid && head_ready) begin
        if (decide_wait >= 0 || decide_index >= frames.size()) begin
          fail("head taken while a decision is due");
        end else begin
          model_head = expected_head(frames[decide_index]);
          if (!head_matches(head, model_head)) begin
            fail($sformatf(
                 "head of frame %0d: %s, expected %s",
                 decide_index,
                 show_head(
                     head
                 ),
                 show_head(
                     model_head
                 )
                 ));
          end
          decide_wait = rate_mode ? 4 : $urandom_range(decide_max);
        end
      end

      // LIVE BEATS
      if (live_valid && live_ready) begin
        if (live_expected.size() == 0) begin
          fail("live beat not expected");
        end else begin
          expected = live_expected.pop_front();
          frame = frames[expected.frame];
          decided = frame.final_decision;
          check_beat("live", expected, live.beat, live.beat.bytes, live.beat.lead);
          if (!live.ticketed || live.ticket != decided.ticket || live.channel != chan_t'(frame.channel)
              || live.item_last != expected.last) begin
            fail($sformatf("live beat of frame %0d: ticket or channel wrong", expected.frame));
          end
          if (expected.first && (live.beat.desc.token || live.beat.desc.channel != chan_t'(frame.channel)
              || live.beat.desc.template_id != tmpl_t'(frame.tmpl) ||
              live.beat.desc.origin != (frame.line ? ORIGIN_B : ORIGIN_A) ||
              live.beat.desc.epoch != decided.epoch || live.beat.desc.first_seq != decided.first_seq ||
              live.beat.desc.skip != decided.skip || live.beat.desc.count != decided.count ||
              live.beat.desc.venue != decided.venue || live.beat.desc.key_kind != decided.key_kind ||
              live.beat.desc.every_change != decided.every_change ||
              live.beat.desc.stamp != frame.stamp)) begin
            fail($sformatf("live descriptor of frame %0d: %p", expected.frame, live.beat.desc));
          end
          if (expected.last) begin
            forward_open = 1'b0;
          end
          if (rate_mode) begin
            if (!expected.first && cycle - last_beat_cycle > longint'(rate_gap_max)) begin
              rate_gap_max = int'(cycle - last_beat_cycle);
            end
            last_beat_cycle = cycle;
            last_live = cycle;
          end
        end
      end

      // STORE BEATS
      if (store_valid && store_ready) begin
        if (store_expected.size() == 0) begin
          fail("store beat not expected");
        end else begin
          expected = store_expected.pop_front();
          frame = frames[expected.frame];
          decided = frame.final_decision;
          as_beat = '0;
          as_beat.first = store.first;
          as_beat.last = store.last;
          as_beat.aborted = store.aborted;
          as_beat.data = store.data;
          check_beat("store", expected, as_beat, store.bytes, store.lead);
          if (expected.first && (store.page != frame.final_page || store.behind != decided.behind ||
              store.end_kind != decided.end_kind || store.stamp != frame.stamp ||
              !head_matches(
                  store.head, expected_head(frame)
              ))) begin
            fail($sformatf("store opening of frame %0d wrong", expected.frame));
          end
        end
      end

      // END REQUESTS
      if (end_valid && end_ready) begin
        if (end_expected.size() == 0) begin
          fail("end request not expected");
        end else begin
          frame = frames[end_expected.pop_front()];
          if (end_req.kind != frame.final_decision.end_kind || end_req.aborted != frame.aborted ||
              !head_matches(
                  end_req.head, expected_head(frame)
              )) begin
            fail($sformatf("end request: %p", end_req));
          end
        end
      end

      // RATE
      if (beat_valid && beat_ready) begin
        if (words_pushed == 0) begin
          first_push = cycle;
        end
        words_pushed++;
      end

      // STALL WATCH
      if (live_valid || store_valid || head_valid || end_valid || (beat_valid && beat_ready) ||
          decision_valid) begin
        idle_cycles = 0;
      end else begin
        idle_cycles++;
      end
      if (idle_cycles > STALL_LIMIT) begin
        $display("FAIL: no progress for %0d cycles at frame %0d", STALL_LIMIT, decide_index);
        $finish;
      end
    end
  end

  // PHASES
  task automatic run_frames(input int count, input bit simple);
    int target;
    target = frames.size() + count;
    for (int i = 0; i < count; i++) begin
      frames.push_back(make_frame(simple));
    end
    wait (decide_index == target && live_expected.size() == 0 && store_expected.size() == 0 &&
          end_expected.size() == 0 && !end_valid);
    repeat (4) @(posedge clk);
  endtask

  task automatic remap();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      map_table[channel] = $urandom_range(MAX_TEMPLATES - 1);
    end
    @(negedge clk);
    sweep_channel = 0;
    wait (sweep_channel < 0);
    repeat (2) @(posedge clk);
    rewrite_percent = 20;
  endtask

  // The reset is asserted between clock edges at a random point of the traffic. Frames not yet
  // finished are dropped from the model, and the source offers a word in the first cycle after.
  task automatic reset_in_traffic(input int count);
    for (int i = 0; i < count; i++) begin
      frames.push_back(make_frame(1'b0));
    end
    repeat ($urandom_range(100, 1500)) @(posedge clk);
    @(negedge clk);
    #2;
    in_reset = 1'b1;
    rst_n    = 1'b0;
    resets++;
    repeat (4) @(negedge clk);
    sent_frames  = frames.size();
    decide_index = frames.size();
    live_expected.delete();
    store_expected.delete();
    end_expected.delete();
    #2;
    rst_n    = 1'b1;
    in_reset = 1'b0;
  endtask

  initial begin : main
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    in_reset = 1'b0;
    resets = 0;
    decide_index = 0;
    sent_frames = 0;
    words_pushed = 0;
    rate_mode = 1'b0;
    gap_percent = 20;
    head_percent = 60;
    live_percent = 70;
    store_percent = 70;
    end_percent = 50;
    decide_max = 8;
    rewrite_percent = 0;

    set_template(0, 20, 1'b0, 8, 8, 16, 2, 0, 8);  // session, sequence and count back to back
    set_template(1, 8, 1'b1, 3, 4, 7, 1, 0, 0);  // little-endian, no session
    set_template(2, 40, 1'b0, 13, 6, 22, 2, 1, 3);  // fields across word edges, a lead of 8
    set_template(3, 32, 1'b1, 9, 8, 17, 2, 24, 8);
    set_template(4, 16, 1'b0, 4, 8, 12, 2, 14, 2);
    set_template(5, 255, 1'b1, 240, 8, 250, 2, 252, 1);  // fields at the end of a long header
    random_template(6);
    random_template(7);
    for (int id = 0; id < MAX_TEMPLATES; id++) begin
      $display("template %0d: header %0d little %0b seq %0d/%0d count %0d/%0d session %0d/%0d", id,
               templates[id].header_bytes, templates[id].little_endian, templates[id].seq.offset,
               templates[id].seq.bytes, templates[id].count.offset, templates[id].count.bytes,
               templates[id].session.offset, templates[id].session.bytes);
    end
    for (int channel = 0; channel < CHANNELS; channel++) begin
      map_table[channel] = $urandom_range(MAX_TEMPLATES - 1);
    end

    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    remap();

    // Random traffic with backpressure everywhere
    run_frames(RANDOM_FRAMES / 3, 1'b0);
    remap();
    gap_percent = 0;
    head_percent = 100;
    live_percent = 100;
    store_percent = 100;
    end_percent = 100;
    decide_max = 2;
    run_frames(RANDOM_FRAMES / 3, 1'b0);
    random_template(6);
    random_template(7);
    remap();
    gap_percent = 50;
    head_percent = 30;
    live_percent = 30;
    store_percent = 30;
    end_percent = 20;
    decide_max = 12;
    run_frames(RANDOM_FRAMES / 3, 1'b0);

    // Resets in mid-traffic, each followed by clean traffic
    for (int round = 0; round < 5; round++) begin
      reset_in_traffic(40);
      run_frames(30, 1'b0);
    end

    // Rate: back-to-back words, a decision four cycles after each head, no backpressure
    remap();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      map_table[channel] = 0;
    end
    @(negedge clk);
    sweep_channel = 0;
    wait (sweep_channel < 0);
    repeat (2) @(posedge clk);
    rate_mode = 1'b1;
    head_percent = 100;
    live_percent = 100;
    words_pushed = 0;
    rate_gap_max = 0;
    run_frames(RATE_FRAMES, 1'b1);
    $display("rate: %0d words in %0d cycles (%.3f words a cycle), largest gap between beats %0d",
             words_pushed, last_live - first_push,
             real'(words_pushed) / real'(last_live - first_push), rate_gap_max);
    if (rate_gap_max > 2) begin
      fail("beats of a decided packet are more than two cycles apart");
    end
    if (cut_frames == 0) begin
      fail("no frame was cut before its header fields");
    end

    if (errors == 0) begin
      $display("PASS: %0d frames, %0d of them cut before their header fields", frames.size(),
               cut_frames);
    end else begin
      $display("FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
