// Unit testbench for the message framer.
module tb_hfh_split;

  import hfh_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam hfh_cfg_t CFG = HFH_CFG;
  localparam int unsigned TEMPLATES = CFG.templates;
  localparam int unsigned SOURCES = 5;
  localparam int unsigned DEFERRED = 4;
  localparam int unsigned CREDITS = hfh_split_pkg::DEFERRED_CREDITS;
  localparam int unsigned LATENCY = 3;
  localparam longint unsigned WATCHDOG = 2_000_000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = ~clk;

  // DUT
  logic       mrg_beat_valid;
  logic       mrg_beat_ready;
  mrg_beat_t  mrg_beat;
  logic       msg_valid;
  logic       msg_ready;
  msg_t       msg;
  logic       abort_rpt_valid;
  logic       abort_rpt_ready;
  abort_rpt_t abort_rpt;
  logic       deferred_credit;
  logic       replay_done_valid;
  chan_t      replay_done_channel;
  template_t  templates           [TEMPLATES];

  hfh_split #(
      .CFG(CFG)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .mrg_beat_valid     (mrg_beat_valid),
      .mrg_beat_ready     (mrg_beat_ready),
      .mrg_beat           (mrg_beat),
      .msg_valid          (msg_valid),
      .msg_ready          (msg_ready),
      .msg                (msg),
      .abort_rpt_valid    (abort_rpt_valid),
      .abort_rpt_ready    (abort_rpt_ready),
      .abort_rpt          (abort_rpt),
      .deferred_credit    (deferred_credit),
      .replay_done_valid  (replay_done_valid),
      .replay_done_channel(replay_done_channel),
      .templates          (templates)
  );

  // TEST CONTROLS
  int unsigned     seed;
  int unsigned     offer_percent;
  int unsigned     ready_percent;
  int unsigned     report_ready_percent;
  int unsigned     abort_percent;
  int unsigned     corrupt_percent;
  int unsigned     token_percent;
  int unsigned     long_percent;
  int unsigned     skip_percent;
  int unsigned     lead_percent;
  int unsigned     errors;
  longint unsigned cycle;
  longint unsigned messages_seen;
  longint unsigned tokens_seen;
  longint unsigned reports_seen;
  longint unsigned malformed_seen;
  longint unsigned replay_reports_seen;
  longint unsigned replay_done_seen;
  longint unsigned beats_sent;
  longint unsigned stall_cycles;
  bit              traffic_on;

  // REFERENCE MODEL STATE
  // Per source: beats still to send, and for each beat how many expected messages it releases.
  mrg_beat_t       beat_q               [SOURCES] [$];
  int              beat_messages        [SOURCES] [$];
  bit              beat_report          [SOURCES] [$];
  bit              beat_done            [SOURCES] [$];
  msg_t            pending_msgs         [SOURCES] [$];
  abort_rpt_t      pending_rpts         [SOURCES] [$];
  chan_t           pending_done         [SOURCES] [$];
  msg_t            expected_msgs        [      $];
  abort_rpt_t      expected_rpts        [      $];
  chan_t           expected_done        [      $];
  int              credits;
  int              current_source;
  longint unsigned offer_cycle;
  longint unsigned accept_cycle;
  longint unsigned first_valid_cycle;
  longint unsigned done_cycle;
  bit              latency_probe;

  // HELPERS
  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Low 16 bits of the length field, widths above 8 taken as 8
  function automatic int unsigned read_length(byte unsigned bytes[$], int unsigned at,
                                              template_t layout);
    int unsigned width;
    width = (layout.msg_len.bytes > 8) ? 8 : layout.msg_len.bytes;
    if (width == 0) return 0;
    if (width == 1) return bytes[at];
    if (layout.little_endian) return {bytes[at+1], bytes[at]};
    return {bytes[at+width-2], bytes[at+width-1]};
  endfunction

  function automatic int unsigned field_width(template_t layout);
    return (layout.msg_len.bytes > 8) ? 8 : layout.msg_len.bytes;
  endfunction

  // RANDOM LAYOUTS
  task automatic randomize_templates(bit allow_wide);
    for (int index = 0; index < TEMPLATES; index++) begin
      template_t   layout;
      int unsigned draw;
      layout = '0;
      layout.little_endian = 1'($urandom);
      draw = $urandom % 10;
      unique case (draw)
        0: layout.msg_len.bytes = 4'd0;
        1, 2: layout.msg_len.bytes = 4'd1;
        default: layout.msg_len.bytes = 4'd2;
      endcase
      if (allow_wide && index >= TEMPLATES - 2) begin
        layout.msg_len.bytes = 4'(pick(3, 15));
      end
      draw = $urandom % 6;
      unique case (draw)
        0: layout.msg_len.offset = 8'(pick(4, 40));
        1: layout.msg_len.offset = 8'(pick(1, 3));
        default: layout.msg_len.offset = 8'd0;
      endcase
      if (layout.msg_len.bytes == 4'd0) begin
        layout.msg_len_adjust = 8'(pick(1, 80));
      end else begin
        layout.msg_len_adjust = chance(50) ? 8'(field_width(layout)) : 8'(pick(0, 20));
      end
      layout.header_bytes = 8'd0;
      templates[index] = layout;
    end
  endtask

  // PACKET MODEL
  // Frames the payload from the layout rules alone and queues the beats with what each releases.
  // Payload byte p sits at lane (lead + p) mod 16 of beat (lead + p) / 16.
  task automatic add_packet(int unsigned source, desc_t desc, byte unsigned bytes[$], bit aborted,
                            int unsigned lead);
    template_t   layout;
    int unsigned size;
    int unsigned beats;
    int unsigned last_beat;
    int unsigned position;
    int unsigned index;
    int unsigned offset;
    int unsigned width;
    int          fault_beat;
    int unsigned total;
    int unsigned end_beat     [ $];
    msg_t        framed       [ $];
    int          release_count[];
    int unsigned delivered;
    abort_rpt_t  report;
    bit          has_report;

    layout     = templates[desc.template_id];
    size       = bytes.size();
    // A payload that ends before its first byte still comes as one beat with bytes equal to lead
    beats      = (size == 0) ? 1 : (lead + size + 15) / 16;
    last_beat  = beats - 1;
    offset     = layout.msg_len.offset;
    width      = field_width(layout);
    position   = 0;
    index      = 0;
    fault_beat = -1;

    // Walk the messages
    forever begin
      if (desc.count == 0) break;
      if (position == size) begin
        if (index < desc.skip + desc.count) fault_beat = last_beat;
        break;
      end
      // Bytes after the last counted message are ignored
      if (index == desc.skip + desc.count) break;
      if (width > 0 && position + offset + width > size) begin
        fault_beat = last_beat;
        break;
      end
      total = (read_length(bytes, position + offset, layout) + layout.msg_len_adjust) % 65536;
      if (total == 0 || (width > 0 && total < offset + width)) begin
        fault_beat = (width > 0) ? (lead + position + offset + width - 1) / 16 :
            (lead + position) / 16;
        break;
      end
      if (position + total > size) begin
        fault_beat = last_beat;
        break;
      end
      if (index >= desc.skip) begin
        msg_t expected;
        expected = '0;
        expected.channel = desc.channel;
        expected.template_id = desc.template_id;
        expected.origin = desc.origin;
        expected.epoch = desc.epoch;
        expected.seq = desc.first_seq + seq_t'(index - desc.skip);
        expected.venue = desc.venue;
        expected.key_kind = desc.key_kind;
        expected.every_change = desc.every_change;
        expected.stamp = desc.stamp;
        expected.window_bytes = 7'((total > 64) ? 64 : total);
        for (int unsigned byte_index = 0; byte_index < 64 && byte_index < total; byte_index++) begin
          expected.window[8*byte_index+:8] = bytes[position+byte_index];
        end
        framed.push_back(expected);
        end_beat.push_back((lead + position + total - 1) / 16);
      end
      position += total;
      index++;
    end

    // Abort mark and malformed report
    delivered  = framed.size();
    has_report = 1'b0;
    report     = '0;
    if (aborted) begin
      has_report = 1'b1;
      if (fault_beat >= 0 && fault_beat < int'(last_beat)) begin
        report.malformed = 1'b1;
      end else begin
        delivered = 0;
        for (int item = 0; item < framed.size(); item++) begin
          if (end_beat[item] < last_beat) delivered++;
        end
        report.malformed = 1'b0;
      end
    end else if (fault_beat >= 0) begin
      has_report = 1'b1;
      report.malformed = 1'b1;
    end
    report.channel       = desc.channel;
    report.first_missing = desc.first_seq + seq_t'(delivered);
    report.packet_end    = desc.first_seq + seq_t'(desc.count);
    report.delivered_any = (delivered != 0);
    report.replay        = (desc.origin == ORIGIN_REPLAY);
    report.epoch         = desc.epoch;

    // Beats
    release_count        = new[beats];
    for (int item = 0; item < int'(delivered); item++) begin
      release_count[end_beat[item]]++;
      pending_msgs[source].push_back(framed[item]);
    end
    for (int unsigned beat_index = 0; beat_index < beats; beat_index++) begin
      mrg_beat_t   beat;
      int unsigned valid_end;
      int unsigned valid_start;
      beat = '0;
      beat.source = 3'(source);
      beat.first = (beat_index == 0);
      beat.last = (beat_index == last_beat);
      beat.aborted = beat.last && aborted;
      valid_start = (beat_index == 0) ? lead : 0;
      valid_end = (beat_index == last_beat) ? lead + size - 16 * beat_index : 16;
      beat.lead = 4'(valid_start);
      beat.bytes = 5'(valid_end);
      for (int unsigned byte_index = 0; byte_index < 16; byte_index++) begin
        beat.data[8*byte_index+:8] = (byte_index >= valid_start && byte_index < valid_end) ?
            bytes[16*beat_index+byte_index-lead] : 8'($urandom);
      end
      if (beat.first) beat.desc = desc;
      beat_q[source].push_back(beat);
      beat_messages[source].push_back(release_count[beat_index]);
      beat_report[source].push_back(beat.last && has_report);
      beat_done[source].push_back(beat.last && !has_report && report.replay);
    end
    if (has_report) pending_rpts[source].push_back(report);
    else if (report.replay) pending_done[source].push_back(desc.channel);
  endtask

  task automatic add_token(int unsigned source, token_e kind, chan_t channel);
    mrg_beat_t beat;
    msg_t      expected;
    beat = '0;
    beat.source = 3'(source);
    beat.first = 1'b1;
    beat.last = 1'b1;
    beat.bytes = 5'd1;
    beat.data = {$urandom, $urandom, $urandom, $urandom};
    beat.desc.token = 1'b1;
    beat.desc.token_kind = kind;
    beat.desc.channel = channel;
    beat.desc.template_id = 3'($urandom);
    beat.desc.origin = origin_e'($urandom % 3);
    beat.desc.epoch = 1'($urandom);
    beat.desc.first_seq = {$urandom, $urandom};
    beat.desc.venue = venue_t'($urandom);
    beat.desc.key_kind = key_kind_e'($urandom % 2);
    beat.desc.every_change = 1'($urandom);
    beat.desc.stamp = {$urandom, $urandom};
    expected = '0;
    expected.token = 1'b1;
    expected.token_kind = kind;
    expected.channel = channel;
    expected.template_id = beat.desc.template_id;
    expected.origin = beat.desc.origin;
    expected.epoch = beat.desc.epoch;
    expected.seq = beat.desc.first_seq;
    expected.venue = beat.desc.venue;
    expected.key_kind = beat.desc.key_kind;
    expected.every_change = beat.desc.every_change;
    expected.stamp = beat.desc.stamp;
    beat_q[source].push_back(beat);
    beat_messages[source].push_back(1);
    beat_report[source].push_back(1'b0);
    beat_done[source].push_back(1'b0);
    pending_msgs[source].push_back(expected);
  endtask

  function automatic desc_t random_desc(int unsigned template_id, int unsigned count);
    desc_t desc;
    desc = '0;
    desc.channel = 6'($urandom);
    desc.template_id = 3'(template_id);
    desc.origin = origin_e'($urandom % 3);
    desc.epoch = 1'($urandom);
    desc.first_seq = chance(10) ?
        64'hFFFF_FFFF_FFFF_FFF0 + 64'($urandom % 8) : {$urandom, $urandom};
    desc.count = count_t'(count);
    desc.venue = venue_t'($urandom);
    desc.key_kind = key_kind_e'($urandom % 2);
    desc.every_change = 1'($urandom);
    desc.stamp = {$urandom, $urandom};
    return desc;
  endfunction

  // Well-formed messages under a layout, then an optional fault
  task automatic random_packet(int unsigned source, int unsigned max_count);
    int unsigned  template_id;
    template_t    layout;
    int unsigned  count;
    byte unsigned bytes       [$];
    int unsigned  offset;
    int unsigned  width;
    int unsigned  low;
    int unsigned  high;
    desc_t        desc;
    bit           aborted;
    int unsigned  fault_kind;
    int unsigned  skip;
    int unsigned  trailing;
    int unsigned  lead;

    template_id = pick(0, TEMPLATES - 1);
    layout = templates[template_id];
    offset = layout.msg_len.offset;
    width = field_width(layout);
    count = pick(1, max_count);
    for (int unsigned item = 0; item < count; item++) begin
      int unsigned total;
      int unsigned value;
      int unsigned start;
      low = (offset + width > layout.msg_len_adjust) ? offset + width : layout.msg_len_adjust;
      if (low == 0) low = 1;
      high = layout.msg_len_adjust + ((width == 1) ? 255 : 400);
      if (width > 2) low = (low > layout.msg_len_adjust) ? low : layout.msg_len_adjust + 1;
      if (width == 0) begin
        total = layout.msg_len_adjust;
      end else if (chance(long_percent)) begin
        total = pick(low, high);
      end else if (chance(30)) begin
        total = (low > 24) ? low : 24;
      end else begin
        total = pick(low, (low + 40 < high) ? low + 40 : high);
      end
      start = bytes.size();
      for (int unsigned byte_index = 0; byte_index < total; byte_index++) begin
        bytes.push_back(8'($urandom));
      end
      value = total - layout.msg_len_adjust;
      if (width == 1) begin
        bytes[start+offset] = 8'(value);
      end else if (width >= 2) begin
        int unsigned low_at;
        low_at = layout.little_endian ? start + offset : start + offset + width - 2;
        bytes[low_at] = layout.little_endian ? 8'(value) : 8'(value >> 8);
        bytes[low_at+1] = layout.little_endian ? 8'(value >> 8) : 8'(value);
      end
    end

    // Replay framing: skipped messages ahead, undelivered ones behind
    skip = chance(skip_percent) ? pick(0, count - 1) : 0;
    trailing = chance(skip_percent) ? pick(0, count - skip - 1) : 0;
    count = count - skip - trailing;
    lead = chance(lead_percent) ? pick(0, 15) : 0;

    // Faults
    if (chance(corrupt_percent)) begin
      fault_kind = $urandom % 5;
      unique case (fault_kind)
        0: count = count + 1;
        1: count = count - 1;
        2: if (bytes.size() > 1) void'(bytes.pop_back());
        3: bytes[pick(0, bytes.size()-1)] = 8'($urandom);
        default: begin
          for (int unsigned extra = pick(1, 20); extra > 0; extra--) bytes.push_back(8'($urandom));
        end
      endcase
    end
    aborted = chance(abort_percent);
    desc = random_desc(template_id, count);
    desc.skip = count_t'(skip);
    add_packet(source, desc, bytes, aborted, lead);
  endtask

  // DRIVER AND CHECKER
  function automatic bit sources_busy();
    for (int index = 0; index < SOURCES; index++) begin
      if (beat_q[index].size() != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int choose_source();
    int candidates[$];
    for (int index = 0; index < SOURCES; index++) begin
      if (beat_q[index].size() != 0 && (index != DEFERRED || credits > 0)) begin
        candidates.push_back(index);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom%candidates.size()];
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      mrg_beat_valid  <= 1'b0;
      msg_ready       <= 1'b0;
      abort_rpt_ready <= 1'b0;
      if (msg_valid || abort_rpt_valid || mrg_beat_ready || replay_done_valid) begin
        $display("ERROR cycle %0d: outputs active in reset", cycle);
        errors++;
      end
    end else begin
      // Input handshake of the cycle just ended
      if (mrg_beat_valid && mrg_beat_ready) begin
        int unsigned release_count;
        beats_sent++;
        accept_cycle = cycle;
        void'(beat_q[current_source].pop_front());
        release_count = beat_messages[current_source].pop_front();
        for (int unsigned item = 0; item < release_count; item++) begin
          expected_msgs.push_back(pending_msgs[current_source].pop_front());
        end
        if (beat_report[current_source].pop_front()) begin
          expected_rpts.push_back(pending_rpts[current_source].pop_front());
        end
        if (beat_done[current_source].pop_front()) begin
          expected_done.push_back(pending_done[current_source].pop_front());
        end
        if (current_source == DEFERRED) credits--;
      end

      // Message handshake
      if (msg_valid && msg_ready) begin
        if (expected_msgs.size() == 0) begin
          $display("ERROR cycle %0d: unexpected message seq %0h channel %0d", cycle, msg.seq,
                   msg.channel);
          errors++;
        end else begin
          msg_t expected;
          expected = expected_msgs.pop_front();
          if (msg !== expected) begin
            $display("ERROR cycle %0d: message mismatch", cycle);
            $display("  got      token %0d ch %0d seq %0h bytes %0d win %0h", msg.token,
                     msg.channel, msg.seq, msg.window_bytes, msg.window[127:0]);
            $display("  expected token %0d ch %0d seq %0h bytes %0d win %0h", expected.token,
                     expected.channel, expected.seq, expected.window_bytes, expected.window[127:0]);
            errors++;
          end
          if (msg.token) tokens_seen++;
          else messages_seen++;
        end
      end

      // Report handshake
      if (abort_rpt_valid && abort_rpt_ready) begin
        if (expected_rpts.size() == 0) begin
          $display("ERROR cycle %0d: unexpected report channel %0d k %0h", cycle,
                   abort_rpt.channel, abort_rpt.first_missing);
          errors++;
        end else begin
          abort_rpt_t expected;
          expected = expected_rpts.pop_front();
          if (abort_rpt !== expected) begin
            $display("ERROR cycle %0d: report mismatch got ch %0d k %0h e %0h any %0d mal %0d",
                     cycle, abort_rpt.channel, abort_rpt.first_missing, abort_rpt.packet_end,
                     abort_rpt.delivered_any, abort_rpt.malformed);
            $display("  got replay %0d epoch %0d", abort_rpt.replay, abort_rpt.epoch);
            $display("  expected ch %0d k %0h e %0h any %0d mal %0d replay %0d epoch %0d",
                     expected.channel, expected.first_missing, expected.packet_end,
                     expected.delivered_any, expected.malformed, expected.replay, expected.epoch);
            errors++;
          end
          reports_seen++;
          if (abort_rpt.malformed) malformed_seen++;
          if (abort_rpt.replay) replay_reports_seen++;
        end
      end

      // Replay ends
      if (replay_done_valid) begin
        done_cycle = cycle;
        if (expected_done.size() == 0) begin
          $display("ERROR cycle %0d: unexpected replay end channel %0d", cycle,
                   replay_done_channel);
          errors++;
        end else begin
          chan_t expected;
          expected = expected_done.pop_front();
          if (replay_done_channel !== expected) begin
            $display("ERROR cycle %0d: replay end on channel %0d, expected %0d", cycle,
                     replay_done_channel, expected);
            errors++;
          end
          replay_done_seen++;
        end
      end

      // Deferred credits
      if (deferred_credit) credits++;
      if (credits > int'(CREDITS)) begin
        $display("ERROR cycle %0d: deferred credits above %0d", cycle, CREDITS);
        errors++;
      end

      if (msg_valid && first_valid_cycle == 0) first_valid_cycle = cycle;
      if (mrg_beat_valid && !mrg_beat_ready) stall_cycles++;

      // Next beat
      if (!(mrg_beat_valid && !mrg_beat_ready)) begin
        int source;
        source = traffic_on && chance(offer_percent) ? choose_source() : -1;
        if (source >= 0) begin
          current_source <= source;
          mrg_beat_valid <= 1'b1;
          mrg_beat <= beat_q[source][0];
          offer_cycle = cycle;
        end else begin
          mrg_beat_valid <= 1'b0;
          mrg_beat <= '0;
        end
      end
      msg_ready <= chance(ready_percent);
      abort_rpt_ready <= chance(report_ready_percent);
    end
  end

  // TEST SEQUENCES
  task automatic clear_model();
    for (int index = 0; index < SOURCES; index++) begin
      beat_q[index].delete();
      beat_messages[index].delete();
      beat_report[index].delete();
      beat_done[index].delete();
      pending_msgs[index].delete();
      pending_rpts[index].delete();
      pending_done[index].delete();
    end
    expected_msgs.delete();
    expected_rpts.delete();
    expected_done.delete();
    credits = CREDITS;
  endtask

  task automatic apply_reset(int unsigned length);
    #0.2 rst_n = 1'b0;
    clear_model();
    repeat (length) @(posedge clk);
    #0.2 rst_n = 1'b1;
  endtask

  task automatic wait_drained(string name);
    longint unsigned start;
    start = cycle;
    while (sources_busy() || expected_msgs.size() != 0 || expected_rpts.size() != 0 ||
           expected_done.size() != 0 || mrg_beat_valid) begin
      @(posedge clk);
      if (cycle - start > 200_000) begin
        $display("ERROR: %s did not drain (%0d messages, %0d reports, %0d replay ends left)", name,
                 expected_msgs.size(), expected_rpts.size(), expected_done.size());
        errors++;
        break;
      end
    end
    repeat (20) @(posedge clk);
    if (msg_valid || abort_rpt_valid || replay_done_valid) begin
      $display("ERROR: %s left extra output", name);
      errors++;
    end
    if (credits != int'(CREDITS)) begin
      $display("ERROR: %s lost deferred credits (%0d of %0d)", name, credits, CREDITS);
      errors++;
    end
  endtask

  task automatic set_rates(int unsigned offer, int unsigned ready, int unsigned report_ready);
    offer_percent = offer;
    ready_percent = ready;
    report_ready_percent = report_ready;
  endtask

  function automatic template_t plain_layout(int unsigned offset, int unsigned width,
                                             int unsigned adjust, bit little);
    template_t layout;
    layout = '0;
    layout.msg_len.offset = 8'(offset);
    layout.msg_len.bytes = 4'(width);
    layout.msg_len_adjust = 8'(adjust);
    layout.little_endian = little;
    return layout;
  endfunction

  // Builds a packet from message totals under one template
  // An origin or epoch of -1 is drawn at random, and cut removes bytes from the payload end.
  task automatic fixed_packet(int unsigned source, int unsigned template_id, int unsigned totals[$],
                              int unsigned count, bit aborted, seq_t first, int unsigned skip = 0,
                              int unsigned lead = 0, int origin = -1, int epoch = -1,
                              int unsigned cut = 0);
    byte unsigned bytes  [$];
    template_t    layout;
    desc_t        desc;
    layout = templates[template_id];
    foreach (totals[item]) begin
      int unsigned start;
      int unsigned value;
      int unsigned at;
      start = bytes.size();
      if (totals[item] == 0) begin
        // A length field of zero
        for (
            int unsigned byte_index = 0; byte_index < 32'(layout.msg_len.bytes); byte_index++
        ) begin
          bytes.push_back(8'h00);
        end
        continue;
      end
      for (int unsigned byte_index = 0; byte_index < totals[item]; byte_index++) begin
        bytes.push_back(8'(start + byte_index));
      end
      value = totals[item] - layout.msg_len_adjust;
      at = start + 32'(layout.msg_len.offset);
      if (layout.msg_len.bytes == 4'd2 && at + 1 < bytes.size()) begin
        bytes[at]   = layout.little_endian ? 8'(value) : 8'(value >> 8);
        bytes[at+1] = layout.little_endian ? 8'(value >> 8) : 8'(value);
      end
    end
    for (int unsigned removed = 0; removed < cut && bytes.size() > 0; removed++) begin
      void'(bytes.pop_back());
    end
    desc = random_desc(template_id, count);
    desc.first_seq = first;
    desc.skip = count_t'(skip);
    if (origin >= 0) desc.origin = origin_e'(origin);
    if (epoch >= 0) desc.epoch = 1'(epoch);
    add_packet(source, desc, bytes, aborted, lead);
  endtask

  task automatic test_latency();
    int unsigned totals[$];
    templates[0] = plain_layout(0, 2, 2, 1'b0);
    set_rates(100, 100, 100);
    totals = '{10};
    first_valid_cycle = 0;
    fixed_packet(0, 0, totals, 1, 1'b0, 64'd100);
    traffic_on = 1'b1;
    wait_drained("latency");
    if (first_valid_cycle - accept_cycle != LATENCY) begin
      $display("ERROR: latency %0d cycles, expected %0d", first_valid_cycle - accept_cycle,
               LATENCY);
      errors++;
    end
    $display("latency: message valid %0d cycles after its beat was taken",
             first_valid_cycle - accept_cycle);
  endtask

  task automatic test_full_rate();
    int unsigned     totals      [$];
    longint unsigned start_beats;
    templates[0] = plain_layout(0, 2, 2, 1'b0);
    set_rates(100, 100, 100);
    for (int item = 0; item < 60; item++) totals.push_back(24);
    fixed_packet(1, 0, totals, 60, 1'b0, 64'd1000);
    start_beats  = beats_sent;
    stall_cycles = 0;
    wait_drained("full rate");
    // 60 messages of 24 bytes are 90 beats, taken one a cycle
    $display("full rate: %0d beats, %0d stalled cycles", beats_sent - start_beats, stall_cycles);
    if (stall_cycles > 1) begin
      $display("ERROR: 24-byte messages not framed at one beat a cycle");
      errors++;
    end

    // The same from payload offsets 4 and 12, as a packet cut without repacking arrives
    for (int unsigned lead = 4; lead <= 12; lead += 8) begin
      fixed_packet(2, 0, totals, 60, 1'b0, 64'(2000 + lead), 0, lead);
      start_beats  = beats_sent;
      stall_cycles = 0;
      wait_drained("full rate with a lead");
      $display("full rate from lead %0d: %0d beats, %0d stalled cycles", lead,
               beats_sent - start_beats, stall_cycles);
      if (stall_cycles > 1) begin
        $display("ERROR: 24-byte messages from lead %0d not framed at one beat a cycle", lead);
        errors++;
      end
    end
  endtask

  task automatic test_directed();
    int unsigned totals[$];
    set_rates(100, 100, 100);

    templates[0] = plain_layout(0, 2, 2, 1'b0);
    templates[1] = plain_layout(0, 2, 2, 1'b1);
    templates[2] = plain_layout(0, 2, 0, 1'b0);
    templates[3] = plain_layout(20, 2, 0, 1'b0);

    // Short messages, several ends in one beat
    totals = '{3, 2, 5, 4, 2, 7, 9, 16, 2, 33};
    fixed_packet(0, 1, totals, totals.size(), 1'b0, 64'd10);

    // Length field across a beat edge and past the window
    totals = '{15, 30, 100, 2, 70};
    fixed_packet(2, 2, totals, totals.size(), 1'b0, 64'd20);
    wait_drained("short and straddling");

    // Length field deep in the message
    totals = '{22, 40, 23, 64, 65};
    fixed_packet(3, 3, totals, totals.size(), 1'b0, 64'd30);
    wait_drained("deep length field");

    // Abort after two messages and on the first beat
    totals = '{16, 16, 20, 30};
    fixed_packet(0, 0, totals, totals.size(), 1'b1, 64'd40);
    totals = '{8};
    fixed_packet(4, 0, totals, 1, 1'b1, 64'd50);
    wait_drained("aborts");

    // Zero length and a count past the payload are malformed, bytes past the count are ignored
    totals = '{10, 0, 10};
    fixed_packet(1, 2, totals, 3, 1'b0, 64'd60);
    totals = '{10, 10};
    fixed_packet(2, 0, totals, 3, 1'b0, 64'd70);
    fixed_packet(2, 0, totals, 1, 1'b0, 64'd80);
    fixed_packet(2, 0, totals, 0, 1'b0, 64'd90);
    wait_drained("malformed");

    // Tokens in order with packets of the same source
    totals = '{20, 20};
    fixed_packet(4, 0, totals, 2, 1'b0, 64'd200);
    add_token(4, TOKEN_GAP, 6'd5);
    fixed_packet(4, 0, totals, 2, 1'b0, 64'd202);
    add_token(0, TOKEN_ABORT, 6'd7);
    add_token(1, TOKEN_SESSION, 6'd8);
    wait_drained("tokens");
  endtask

  task automatic test_offsets();
    int unsigned totals[$];
    set_rates(100, 100, 100);
    templates[0] = plain_layout(0, 2, 2, 1'b0);
    templates[2] = plain_layout(0, 2, 0, 1'b0);
    templates[3] = plain_layout(20, 2, 0, 1'b0);
    templates[4] = plain_layout(0, 0, 1, 1'b0);

    // Every first-byte offset, with skipped and trailing messages
    for (int unsigned lead = 0; lead < 16; lead++) begin
      totals = '{24, 24, 24, 24, 24, 24, 24};
      fixed_packet(lead % 5, 0, totals, 3, 1'b0, 64'(1000 + 10 * lead), lead % 4, lead);
      totals = '{3, 15, 30, 2, 17, 70, 5};
      fixed_packet((lead + 1) % 5, 2, totals, 7 - lead % 3, 1'b0, 64'(2000 + 10 * lead), lead % 3,
                   lead);
      totals = '{22, 40, 23};
      fixed_packet((lead + 2) % 5, 3, totals, 2, 1'b0, 64'(3000 + 10 * lead), 1, lead);
    end
    wait_drained("offsets");

    // Packets inside one beat
    for (int unsigned lead = 0; lead < 16; lead++) begin
      totals = '{1};
      fixed_packet(lead % 5, 4, totals, 1, 1'b0, 64'(4000 + lead), 0, lead);
      if (lead < 14) begin
        totals = '{2};
        fixed_packet((lead + 3) % 5, 0, totals, 1, 1'b0, 64'(4100 + lead), 0, lead);
      end
    end
    wait_drained("single-beat offsets");

    // Aborts and faults among skipped messages
    totals = '{24, 24, 24, 24};
    fixed_packet(0, 0, totals, 2, 1'b1, 64'd5000, 2, 9);
    totals = '{24, 24, 24, 24, 24};
    fixed_packet(1, 0, totals, 2, 1'b1, 64'd5100, 1, 7);
    totals = '{10, 0, 10, 10};
    fixed_packet(2, 2, totals, 2, 1'b0, 64'd5200, 2, 5);
    totals = '{10, 10, 10};
    fixed_packet(3, 0, totals, 2, 1'b0, 64'd5300, 2, 11);
    fixed_packet(4, 0, totals, 0, 1'b0, 64'd5400, 2, 3);
    wait_drained("skipped faults");
  endtask

  task automatic test_replay();
    int unsigned     totals         [$];
    int              replay;
    longint unsigned reports_before;
    longint unsigned done_before;
    replay = int'(ORIGIN_REPLAY);
    set_rates(100, 100, 100);
    templates[0] = plain_layout(0, 2, 2, 1'b0);
    templates[2] = plain_layout(0, 2, 0, 1'b0);
    templates[5] = plain_layout(0, 0, 24, 1'b0);

    // A replay end is pulsed with the latency of a message
    totals = '{10};
    fixed_packet(DEFERRED, 0, totals, 1, 1'b0, 64'd6000, 0, 0, replay, 0);
    done_cycle = 0;
    wait_drained("replay end latency");
    if (done_cycle - accept_cycle != LATENCY) begin
      $display("ERROR: replay end %0d cycles after its last beat, expected %0d",
               done_cycle - accept_cycle, LATENCY);
      errors++;
    end

    // Whole replay packets, with skipped and trailing messages, on either epoch
    reports_before = replay_reports_seen;
    done_before = replay_done_seen;
    totals = '{24, 24, 24, 24, 24, 24};
    fixed_packet(DEFERRED, 0, totals, 3, 1'b0, 64'd6100, 2, 5, replay, 0);
    fixed_packet(DEFERRED, 5, totals, 4, 1'b0, 64'd6200, 1, 0, replay, 1);
    fixed_packet(DEFERRED, 0, totals, 0, 1'b0, 64'd6300, 2, 3, replay, 1);
    totals = '{3, 15, 30, 2};
    fixed_packet(2, 2, totals, 4, 1'b0, 64'd6400, 0, 11, replay, 0);
    totals = '{2};
    fixed_packet(3, 0, totals, 1, 1'b0, 64'd6500, 0, 14, replay, 1);
    wait_drained("whole replay packets");
    if (replay_done_seen - done_before != 5 || replay_reports_seen != reports_before) begin
      $display("ERROR: %0d replay ends and %0d replay reports for 5 whole packets",
               replay_done_seen - done_before, replay_reports_seen - reports_before);
      errors++;
    end

    // Replay packets cut short in every way, each reported once with its epoch
    reports_before = replay_reports_seen;
    done_before = replay_done_seen;
    totals = '{24, 24, 24, 24};
    fixed_packet(DEFERRED, 0, totals, 2, 1'b1, 64'd7000, 1, 0, replay, 1);
    totals = '{10};
    fixed_packet(DEFERRED, 0, totals, 1, 1'b1, 64'd7100, 0, 2, replay, 0);
    totals = '{10, 0, 10, 10};
    fixed_packet(DEFERRED, 2, totals, 2, 1'b0, 64'd7200, 2, 0, replay, 1);
    totals = '{10, 10, 0, 10};
    fixed_packet(DEFERRED, 2, totals, 3, 1'b0, 64'd7300, 1, 6, replay, 0);
    totals = '{24, 24, 24};
    fixed_packet(DEFERRED, 0, totals, 3, 1'b0, 64'd7400, 1, 0, replay, 1);
    fixed_packet(DEFERRED, 0, totals, 2, 1'b0, 64'd7500, 1, 0, replay, 0, 30);
    fixed_packet(DEFERRED, 0, totals, 1, 1'b0, 64'd7600, 2, 0, replay, 1, 30);
    totals = '{24, 24};
    fixed_packet(DEFERRED, 0, totals, 1, 1'b0, 64'd7700, 2, 4, replay, 0);
    totals.delete();
    fixed_packet(DEFERRED, 0, totals, 1, 1'b0, 64'd7800, 0, 7, replay, 1);
    fixed_packet(DEFERRED, 5, totals, 2, 1'b0, 64'd7900, 1, 0, replay, 0);
    fixed_packet(DEFERRED, 0, totals, 1, 1'b1, 64'd8000, 0, 3, replay, 1);
    wait_drained("cut replay packets");
    if (replay_reports_seen - reports_before != 11 || replay_done_seen != done_before) begin
      $display("ERROR: %0d replay reports and %0d replay ends for 11 cut packets",
               replay_reports_seen - reports_before, replay_done_seen - done_before);
      errors++;
    end

    // Live packets that end early or carry only the abort mark
    reports_before = reports_seen;
    totals.delete();
    fixed_packet(0, 0, totals, 1, 1'b0, 64'd8100, 0, 9, int'(ORIGIN_A), 1);
    fixed_packet(1, 5, totals, 3, 1'b0, 64'd8200, 0, 15, int'(ORIGIN_B), 0);
    fixed_packet(2, 0, totals, 1, 1'b1, 64'd8300, 0, 0, int'(ORIGIN_B), 1);
    fixed_packet(3, 0, totals, 2, 1'b1, 64'd8400, 0, 6, int'(ORIGIN_A), 0);
    totals = '{24, 24};
    fixed_packet(0, 0, totals, 3, 1'b0, 64'd8500, 0, 0, int'(ORIGIN_A), 0);
    totals = '{24};
    fixed_packet(1, 0, totals, 1, 1'b0, 64'd8600, 0, 2, int'(ORIGIN_B), 1, 4);
    wait_drained("short live packets");
    if (reports_seen - reports_before != 6) begin
      $display("ERROR: %0d reports for 6 short live packets", reports_seen - reports_before);
      errors++;
    end
    $display("replay: %0d replay ends, %0d replay reports", replay_done_seen, replay_reports_seen);
  endtask

  task automatic test_random(int unsigned packets, bit with_reset);
    int unsigned reset_at;
    reset_at = with_reset ? pick(packets / 4, packets / 2) : packets + 1;
    for (int unsigned packet = 0; packet < packets; packet++) begin
      int unsigned source;
      source = pick(0, SOURCES - 1);
      while (beat_q[source].size() > 200) @(posedge clk);
      if (chance(token_percent)) begin
        add_token(source, token_e'($urandom % 3), 6'($urandom));
      end else begin
        random_packet(source, 12);
      end
      if (packet == reset_at) begin
        repeat (pick(0, 30)) @(posedge clk);
        $display("reset in traffic at cycle %0d", cycle);
        apply_reset(pick(1, 5));
      end
    end
    wait_drained("random");
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    traffic_on = 1'b0;
    current_source = 0;
    mrg_beat_valid = 1'b0;
    mrg_beat = '0;
    for (int index = 0; index < TEMPLATES; index++) templates[index] = '0;
    clear_model();
    corrupt_percent = 0;
    abort_percent = 0;
    token_percent = 0;
    long_percent = 10;
    skip_percent = 0;
    lead_percent = 0;
    set_rates(100, 100, 100);

    #0.5 apply_reset(3);
    traffic_on = 1'b1;
    test_latency();
    test_full_rate();
    test_directed();
    test_offsets();
    test_replay();

    // Random layouts, interleaving and backpressure
    randomize_templates(1'b0);
    abort_percent   = 10;
    corrupt_percent = 10;
    token_percent   = 8;
    skip_percent    = 30;
    lead_percent    = 50;
    set_rates(70, 60, 50);
    test_random(1500, 1'b0);

    randomize_templates(1'b1);
    set_rates(95, 30, 20);
    long_percent = 30;
    test_random(1000, 1'b1);

    randomize_templates(1'b0);
    set_rates(100, 95, 95);
    long_percent = 5;
    test_random(1500, 1'b1);

    // Access in the first cycle after reset
    #0.2 rst_n = 1'b0;
    clear_model();
    repeat (2) @(posedge clk);
    random_packet(0, 3);
    set_rates(100, 100, 100);
    #0.2 rst_n = 1'b1;
    wait_drained("first cycle after reset");

    $display("messages %0d tokens %0d reports %0d (malformed %0d, replay %0d)", messages_seen,
             tokens_seen, reports_seen, malformed_seen, replay_reports_seen);
    $display("replay ends %0d beats %0d cycles %0d", replay_done_seen, beats_sent, cycle);
    if (errors != 0) begin
      $display("FAIL: %0d errors, seed %0d", errors, seed);
      $fatal(1);
    end
    $display("PASS tb_hfh_split seed %0d", seed);
    $finish;
  end

  // WATCHDOG
  initial begin
    #(2 * WATCHDOG);
    $display("FAIL: watchdog at cycle %0d, seed %0d", cycle, seed);
    $fatal(1);
  end

endmodule
