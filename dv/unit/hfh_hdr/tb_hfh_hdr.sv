// Unit testbench of the header parser.

module tb_hfh_hdr;

  import hfh_pkg::*;

  localparam int unsigned PORT = 2;
  localparam int unsigned HALF = 833;
  localparam int unsigned WATCHDOG = 600_000;
  localparam int unsigned STAT_PORT = PORT_STAT_BASE + 16 * PORT;
  localparam int unsigned TABLE_KEYS = 24;

  // ERROR KINDS
  typedef enum int {
    ERR_NONE,
    ERR_OUTER_TYPE,
    ERR_INNER_TYPE,
    ERR_VERSION,
    ERR_SHORT_IHL,
    ERR_MORE_FRAGMENTS,
    ERR_OFFSET,
    ERR_PROTOCOL,
    ERR_CHECKSUM,
    ERR_UDP_LENGTH,
    ERR_TOTAL_LENGTH,
    ERR_LONG_TOTAL,
    ERR_EMPTY_PAYLOAD,
    ERR_MISS,
    ERR_TRUNCATE,
    ERR_FCS,
    ERR_CLOSE,
    ERR_KINDS
  } error_e;

  // FRAME
  class frame_c;
    int unsigned id;
    error_e error;
    byte unsigned bytes[$];  // frame as sent, zero past its end within the last beat
    int unsigned length;  // bytes in the frame
    bit aborted;  // abort mark on the last beat
    bit close_beat;  // an empty aborted beat follows the data beats
    time_t stamp;
    // expected results
    bit issues;
    int unsigned drops;
    int unsigned misses;
    logic [63:0] out_data[$];
    logic [7:0] out_keep[$];
    bit out_aborted;  // output ends with an empty aborted beat
    chan_t channel;
    logic line;
    int unsigned payload;
    bit exact_end;  // the payload ends the frame, with no padding or trailer
    bit ends_early;  // the frame ends inside its payload without an abort mark
    logic [47:0] key;
  endclass

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned seed = 1;
  longint cycle = 0;
  int errors = 0;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
  end

  always #(HALF) clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  logic beat_valid = 1'b0;
  logic beat_ready;
  rx_beat_t beat = '0;
  logic chan_req_valid;
  logic chan_req_ready = 1'b0;
  chan_req_t chan_req;
  logic chan_rsp_valid = 1'b0;
  chan_rsp_t chan_rsp = '0;
  logic pay_valid;
  logic pay_ready = 1'b0;
  pay_beat_t pay;
  pkt_info_t info;
  stat_inc_t [1:0] stat_inc;

  hfh_hdr #(
      .PORT(PORT)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .beat_valid    (beat_valid),
      .beat_ready    (beat_ready),
      .beat          (beat),
      .chan_req_valid(chan_req_valid),
      .chan_req_ready(chan_req_ready),
      .chan_req      (chan_req),
      .chan_rsp_valid(chan_rsp_valid),
      .chan_rsp      (chan_rsp),
      .pay_valid     (pay_valid),
      .pay_ready     (pay_ready),
      .pay           (pay),
      .info          (info),
      .stat_inc      (stat_inc)
  );

  task automatic fail(string text);
    $fatal(1, "FAIL: %s (cycle %0d)", text, cycle);
  endtask

  // MATCH TABLE MODEL
  logic [47:0] table_keys[TABLE_KEYS];
  logic [6:0] table_values[logic [47:0]];  // {line, channel}

  task automatic fill_table();
    for (int i = 0; i < TABLE_KEYS; i++) begin
      logic [47:0] key;
      do begin
        key = {8'd239, 8'($urandom_range(255)), 16'($urandom), 16'($urandom_range(65535, 1024))};
      end while (table_values.exists(
          key
      ));
      table_keys[i] = key;
      table_values[key] = 7'($urandom);
    end
  endtask

  // FRAME BUILDER
  function automatic logic [15:0] ones_sum(byte unsigned data[$], int unsigned first,
                                           int unsigned count);
    logic [31:0] sum = 0;
    for (int unsigned i = 0; i < count; i += 2) begin
      sum += {data[first+i], data[first+i+1]};
    end
    while (sum[31:16] != 0) sum = sum[15:0] + sum[31:16];
    return sum[15:0];
  endfunction

  function automatic void put16(ref byte unsigned data[$], input int unsigned at,
                                input logic [15:0] value);
    data[at]   = value[15:8];
    data[at+1] = value[7:0];
  endfunction

  int unsigned next_id = 0;
  int unsigned knob_max_payload = 160;
  int unsigned knob_error_pct = 45;

  function automatic frame_c build_frame(error_e error);
    frame_c frame = new();
    bit vlan;
    int unsigned ihl;
    int unsigned payload;
    int unsigned ip_start;
    int unsigned udp_start;
    int unsigned total;
    int unsigned udp_length;
    logic [47:0] key;
    logic [15:0] checksum;

    frame.id = next_id++;
    frame.error = error;
    frame.stamp = {$urandom, $urandom};
    vlan = $urandom_range(2) == 0;
    if (error == ERR_INNER_TYPE) vlan = 1'b1;
    ihl = ($urandom_range(2) == 0) ? $urandom_range(15, 6) : 5;
    payload = ($urandom_range(3) == 0) ? $urandom_range(20, 1) :
        $urandom_range(knob_max_payload, 1);
    if (error == ERR_EMPTY_PAYLOAD) payload = 0;
    key = (error == ERR_MISS) ? {8'd224, 24'($urandom), 16'($urandom)} :
        table_keys[$urandom_range(TABLE_KEYS-1)];

    // Ethernet
    for (int i = 0; i < 12; i++) frame.bytes.push_back(8'($urandom));
    if (vlan) begin
      frame.bytes.push_back(8'h81);
      frame.bytes.push_back(8'h00);
      frame.bytes.push_back(8'($urandom));
      frame.bytes.push_back(8'($urandom));
    end
    frame.bytes.push_back(8'h08);
    frame.bytes.push_back(8'h00);
    if (error == ERR_OUTER_TYPE) begin
      frame.bytes[12] = 8'h86;
      frame.bytes[13] = 8'hdd;
    end
    if (error == ERR_INNER_TYPE) frame.bytes[17] = 8'h06;

    // IPv4 header and options
    ip_start = frame.bytes.size();
    total = 4 * ihl + 8 + payload;
    for (int i = 0; i < 4 * ihl; i++) frame.bytes.push_back(8'($urandom));
    frame.bytes[ip_start] = {4'd4, 4'(ihl)};
    put16(frame.bytes, ip_start + 2, 16'(total));
    put16(frame.bytes, ip_start + 6, {1'b0, 1'($urandom), 1'b0, 13'd0});
    frame.bytes[ip_start+9] = 8'd17;
    put16(frame.bytes, ip_start + 16, key[47:32]);
    put16(frame.bytes, ip_start + 18, key[31:16]);
    case (error)
      ERR_VERSION: frame.bytes[ip_start] = {4'd6, 4'(ihl)};
      ERR_SHORT_IHL: frame.bytes[ip_start] = {4'd4, 4'($urandom_range(4))};
      ERR_MORE_FRAGMENTS: frame.bytes[ip_start+6] = 8'h20;
      ERR_OFFSET: frame.bytes[ip_start+7] = 8'($urandom_range(255, 1));
      ERR_PROTOCOL: frame.bytes[ip_start+9] = 8'd6;
      ERR_TOTAL_LENGTH: put16(frame.bytes, ip_start + 2, 16'(total + $urandom_range(8, 1)));
      ERR_LONG_TOTAL: begin
        total = $urandom_range(1600, 1501);
        put16(frame.bytes, ip_start + 2, 16'(total));
      end
      default: ;
    endcase
    put16(frame.bytes, ip_start + 10, 16'd0);
    checksum = ~ones_sum(frame.bytes, ip_start, 4 * ihl);
    if (error == ERR_CHECKSUM) checksum ^= 16'(1 << $urandom_range(15));
    put16(frame.bytes, ip_start + 10, checksum);

    // UDP header and payload
    udp_start  = frame.bytes.size();
    udp_length = 8 + payload;
    if (error == ERR_UDP_LENGTH) udp_length += ($urandom_range(1)) ? 2 : -1;
    // A long total length comes with a UDP length that agrees with it
    if (error == ERR_LONG_TOTAL) udp_length = total - 4 * ihl;
    for (int i = 0; i < 8; i++) frame.bytes.push_back(8'($urandom));
    put16(frame.bytes, udp_start + 2, key[15:0]);
    put16(frame.bytes, udp_start + 4, 16'(udp_length));
    for (int i = 0; i < payload; i++) frame.bytes.push_back(8'($urandom));

    // Padding to the Ethernet minimum, and sometimes a trailer
    while (frame.bytes.size() < 60) frame.bytes.push_back(8'($urandom));
    if ($urandom_range(9) == 0) begin
      repeat ($urandom_range(12, 1)) frame.bytes.push_back(8'($urandom));
    end

    // Truncation, FCS error and overflow close
    frame.length = frame.bytes.size();
    // Cut anywhere, or near the payload start; an FCS error also comes on the whole frame
    if (error == ERR_TRUNCATE || error == ERR_FCS || error == ERR_CLOSE) begin
      case ($urandom_range(
          2
      ))
        0: frame.length = $urandom_range(frame.length, 1);
        1: frame.length = $urandom_range(frame.length, (udp_start > 10) ? udp_start - 10 : 1);
        default: if (error != ERR_FCS) frame.length = $urandom_range(frame.length - 1, 1);
      endcase
    end
    if (error == ERR_CLOSE) frame.length = (frame.length + 7) / 8 * 8;
    frame.aborted = (error == ERR_FCS || error == ERR_CLOSE);
    frame.close_beat = (error == ERR_CLOSE);
    while (frame.bytes.size() > frame.length) void'(frame.bytes.pop_back());
    while (frame.bytes.size() % 8 != 0) frame.bytes.push_back(8'h00);
    model_frame(frame);
    return frame;
  endfunction

  // OUTCOME MODEL
  // Works from the bytes as a parser in software would, and applies the beat rules for aborted
  // and truncated frames.
  function automatic byte unsigned byte_at(frame_c frame, int unsigned at);
    return (at < frame.bytes.size()) ? frame.bytes[at] : 8'h00;
  endfunction

  function automatic logic [15:0] word16(frame_c frame, int unsigned at);
    return {byte_at(frame, at), byte_at(frame, at + 1)};
  endfunction

  function automatic void model_frame(frame_c frame);
    int unsigned last_beat;
    bit vlan;
    int unsigned ip_start;
    int unsigned ihl;
    int unsigned total;
    int unsigned start;
    int unsigned first_beat;
    int unsigned udp_beat;
    int unsigned fail_beat;
    int unsigned payload;
    int unsigned beats;
    int unsigned formed;
    int unsigned sent;
    int unsigned carried;
    logic [47:0] key;
    logic [31:0] sum;

    frame.issues = 1'b0;
    frame.drops = 0;
    frame.misses = 0;
    frame.out_aborted = 1'b0;
    frame.ends_early = 1'b0;
    last_beat = frame.close_beat ? frame.length / 8 : (frame.length - 1) / 8;

    // Checks in the order of the beats that carry them
    fail_beat = 1000;
    vlan = (word16(frame, 12) == 16'h8100);
    ip_start = vlan ? 18 : 14;
    ihl = byte_at(frame, ip_start) & 15;
    total = word16(frame, ip_start + 2);
    start = ip_start + 4 * ihl + 8;
    first_beat = start / 8;
    udp_beat = (start - 4) / 8;
    frame.key = {
      word16(frame, ip_start + 16), word16(frame, ip_start + 18), word16(frame, start - 6)
    };
    if (word16(frame, 12) != 16'h0800 && !vlan) fail_beat = 1;
    else if (vlan && word16(frame, 16) != 16'h0800) fail_beat = 2;
    else if ((byte_at(
            frame, ip_start
        ) >> 4) != 4 || ihl < 5 || (byte_at(
            frame, ip_start + 6
        ) & 8'h20) != 0 || word16(
            frame, ip_start + 6
        ) [12:0] != 0 || total < 4 * ihl + 9 || total > 1500) begin
      fail_beat = vlan ? 3 : 2;
    end else if (byte_at(frame, ip_start + 9) != 17) fail_beat = vlan ? 4 : 3;
    else if (word16(frame, start - 4) != total - 4 * ihl) fail_beat = udp_beat;

    if ($test$plusargs("trace")) begin
      $display("model %0d: last %0d ihl %0d start %0d udp %0d fail %0d total %0d", frame.id,
               last_beat, ihl, start, udp_beat, fail_beat, total);
    end
    if (fail_beat <= last_beat) begin
      if (fail_beat < last_beat || !frame.aborted) frame.drops = 1;
      return;
    end
    if (last_beat < (vlan ? 3 : 2)) begin
      if (!frame.aborted) frame.drops = 1;
      return;
    end
    frame.issues = (last_beat > udp_beat) || (last_beat == udp_beat && !frame.aborted);

    // Frame ends before the payload can be judged
    if (last_beat < first_beat || (frame.aborted && last_beat <= first_beat + 1)) begin
      if (!frame.aborted) frame.drops = 1;
      return;
    end

    // Checksum and lookup
    sum = 0;
    for (int unsigned i = 0; i < 4 * ihl; i += 2) sum += word16(frame, ip_start + i);
    while (sum[31:16] != 0) sum = sum[15:0] + sum[31:16];
    if (sum[15:0] != 16'hffff) begin
      frame.drops = 1;
      return;
    end
    key = {word16(frame, ip_start + 16), word16(frame, ip_start + 18), word16(frame, start - 6)};
    if (!table_values.exists(key)) begin
      frame.misses = 1;
      return;
    end
    {frame.line, frame.channel} = table_values[key];

    // Payload beats
    payload = total - 4 * ihl - 8;
    carried = payload;
    frame.payload = payload;
    frame.exact_end = (frame.length == start + payload);
    beats = (payload + 7) / 8;
    if (frame.aborted) begin
      formed = (last_beat >= first_beat + 1) ? last_beat - first_beat - 1 : 0;
      if (formed > beats) formed = beats;
      sent = (formed == beats) ? beats - 1 : formed;
    end else if (frame.length < start + payload) begin
      // A frame cut inside its payload sends every payload byte it carries and ends without an
      // abort mark, and one that carries no payload byte is a header drop
      carried = (frame.length > start) ? frame.length - start : 0;
      frame.ends_early = 1'b1;
      sent = (carried + 7) / 8;
      if (carried == 0) frame.drops = 1;
    end else begin
      sent = beats;
    end
    for (int unsigned m = 0; m < sent; m++) begin
      logic [63:0] data = '0;
      int unsigned bytes = (8 * m + 8 <= carried) ? 8 : carried - 8 * m;
      for (int unsigned i = 0; i < bytes; i++) data[8*i+:8] = frame.bytes[start+8*m+i];
      frame.out_data.push_back(data);
      frame.out_keep.push_back(8'((9'd1 << bytes) - 1));
    end
    frame.out_aborted = frame.aborted && (sent != beats) && (sent != 0);
  endfunction

  // SOURCE
  frame_c input_queue[$];
  frame_c expect_queue[$];
  int unsigned knob_gap_pct = 20;
  int unsigned expected_drops = 0;
  int unsigned expected_misses = 0;
  int unsigned expected_lookups = 0;
  longint beat_time[int unsigned][int unsigned];  // frame id, beat index: input handshake cycle
  frame_c source_frame;
  int unsigned source_beat = 0;
  bit source_busy = 1'b0;

  task automatic queue_frame(frame_c frame);
    if ($test$plusargs("trace")) begin
      $display("frame %0d error %s length %0d issues %0d drops %0d misses %0d out %0d key %h",
               frame.id, frame.error.name(), frame.length, frame.issues, frame.drops, frame.misses,
               frame.out_data.size(), frame.key);
    end
    input_queue.push_back(frame);
    expect_queue.push_back(frame);
    expected_drops += frame.drops;
    expected_misses += frame.misses;
    expected_lookups += frame.issues;
  endtask

  function automatic rx_beat_t make_beat(frame_c frame, int unsigned index);
    rx_beat_t value = '0;
    int unsigned data_beats = frame.bytes.size() / 8;
    value.first = (index == 0);
    value.stamp = frame.stamp;
    if (index < data_beats) begin
      for (int i = 0; i < 8; i++) begin
        value.data[8*i+:8] = frame.bytes[8*index+i];
        value.keep[i] = (8 * index + i < frame.length);
      end
    end
    value.last = frame.close_beat ? (index == data_beats) : (index == data_beats - 1);
    value.aborted = value.last && frame.aborted;
    return value;
  endfunction

  // Transfers are sampled on the rising edge and the next beat is driven on the falling edge, so
  // a beat can be waiting in the first cycle after a reset is released.
  bit source_moved = 1'b0;

  always @(posedge clk) begin
    source_moved = 1'b0;
    if (!rst_n) begin
      source_busy = 1'b0;
      beat_valid  = 1'b0;
    end else if (beat_valid && beat_ready) begin
      beat_time[source_frame.id][source_beat] = cycle;
      source_beat++;
      source_moved = 1'b1;
      if (beat.last) source_busy = 1'b0;
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      beat_valid = 1'b0;
    end else if (!beat_valid || source_moved) begin
      if (!source_busy && input_queue.size() != 0) begin
        source_frame = input_queue.pop_front();
        source_beat  = 0;
        source_busy  = 1'b1;
      end
      if (source_busy && ($urandom_range(99) >= knob_gap_pct || source_beat == 0)) begin
        beat_valid = 1'b1;
        beat = make_beat(source_frame, source_beat);
      end else begin
        beat_valid = 1'b0;
      end
    end
  end

  // MATCH TABLE RESPONDER
  int unsigned knob_req_ready_pct = 70;
  int unsigned knob_rsp_delay_max = 6;
  int unsigned lookups = 0;
  bit rsp_pending = 1'b0;
  int unsigned rsp_delay = 0;
  chan_rsp_t rsp_value;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_pending = 1'b0;
      chan_rsp_valid <= 1'b0;
      chan_req_ready <= 1'b0;
    end else begin
      chan_rsp_valid <= 1'b0;
      if (chan_req_valid && chan_req_ready) begin
        automatic logic [47:0] key = {chan_req.address, chan_req.udp_port};
        if (rsp_pending) fail("second lookup before the first was answered");
        lookups++;
        if ($test$plusargs("trace"))
          $display("%0d lookup %h hit %0d", cycle, key, table_values.exists(key));
        rsp_value = '0;
        if (table_values.exists(key)) begin
          rsp_value.hit = 1'b1;
          {rsp_value.line, rsp_value.channel} = table_values[key];
        end
        rsp_pending = 1'b1;
        rsp_delay   = $urandom_range(knob_rsp_delay_max);
      end else if (rsp_pending) begin
        if (rsp_delay == 0) begin
          chan_rsp_valid <= 1'b1;
          chan_rsp <= rsp_value;
          rsp_pending = 1'b0;
        end else begin
          rsp_delay--;
        end
      end
      chan_req_ready <= ($urandom_range(99) < knob_req_ready_pct);
    end
  end

  // SINK AND CHECKER
  int unsigned knob_ready_pct = 80;
  frame_c sink_frame;
  int unsigned sink_beat = 0;
  bit sink_open = 1'b0;
  int unsigned frames_checked = 0;
  int unsigned frames_cut = 0;
  int unsigned frames_padded = 0;
  int unsigned frames_early = 0;
  int unsigned latency_histogram[8];
  longint last_out_cycle = 0;
  bit check_contiguous = 1'b0;

  // Frames without output are skipped; the next output must belong to the next frame that has one
  function automatic frame_c next_expected();
    while (expect_queue.size() != 0) begin
      frame_c frame = expect_queue.pop_front();
      if (frame.out_data.size() != 0) return frame;
    end
    return null;
  endfunction

  task automatic check_output();
    int unsigned expected_beats;
    logic [63:0] masked = pay.data;
    if (pay.first) begin
      if (sink_open) fail("first beat inside an open packet");
      sink_frame = next_expected();
      if (sink_frame == null) fail("output with no packet expected");
      sink_beat = 0;
      sink_open = 1'b1;
      if (info.channel != sink_frame.channel || info.line != sink_frame.line ||
          info.udp_bytes != 16'(sink_frame.payload) || info.stamp != sink_frame.stamp) begin
        fail($sformatf("frame %0d info mismatch", sink_frame.id));
      end
    end else if (!sink_open) begin
      fail("beat outside a packet");
    end else if (check_contiguous && sink_frame.exact_end && cycle != last_out_cycle + 1) begin
      fail($sformatf("frame %0d payload beats not back to back", sink_frame.id));
    end
    last_out_cycle = cycle;
    expected_beats = sink_frame.out_data.size();
    if (sink_beat == expected_beats) begin
      if (!sink_frame.out_aborted || !pay.last || !pay.aborted || pay.keep != 0) begin
        fail($sformatf("frame %0d: expected an abort mark", sink_frame.id));
      end
      frames_cut++;
      sink_open = 1'b0;
      frames_checked++;
      return;
    end
    if (sink_beat > expected_beats) fail("too many beats");
    for (int i = 0; i < 8; i++) begin
      if (!pay.keep[i]) masked[8*i+:8] = 8'h00;
    end
    if (masked != sink_frame.out_data[sink_beat] || pay.keep != sink_frame.out_keep[sink_beat]) begin
      fail($sformatf(
           "frame %0d beat %0d data %h keep %h, expected %h keep %h",
           sink_frame.id,
           sink_beat,
           pay.data,
           pay.keep,
           sink_frame.out_data[sink_beat],
           sink_frame.out_keep[sink_beat]
           ));
    end
    if (pay.aborted) fail("abort mark on a data beat");
    if (pay.last != (sink_beat + 1 == expected_beats && !sink_frame.out_aborted)) begin
      fail($sformatf("frame %0d beat %0d last flag wrong", sink_frame.id, sink_beat));
    end
    if (!sink_frame.aborted && sink_frame.drops == 0 && sink_beat != 0) begin
      record_latency(sink_frame, sink_beat);
    end
    sink_beat++;
    if (pay.last) begin
      sink_open = 1'b0;
      frames_checked++;
      if (!sink_frame.exact_end) frames_padded++;
      if (sink_frame.ends_early) frames_early++;
    end
  endtask

  // Cycles from the input beat that holds an output beat's last byte to that output beat
  task automatic record_latency(frame_c frame, int unsigned index);
    bit vlan = (word16(frame, 12) == 16'h8100);
    int unsigned ihl = byte_at(frame, vlan ? 18 : 14) & 15;
    int unsigned start = (vlan ? 18 : 14) + 4 * ihl + 8;
    int unsigned last_byte;
    int unsigned input_beat;
    longint delay;
    if (start + frame.payload != frame.length) return;
    last_byte = start + 8 * index + ((8 * index + 8 <= frame.payload) ? 8 : frame.payload - 8 * index) - 1;
    if (last_byte / 8 <= start / 8 + 1) return;
    input_beat = last_byte / 8;
    delay = cycle - beat_time[frame.id][input_beat];
    if (delay < 0 || delay > 7) delay = 7;
    latency_histogram[delay]++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      sink_open = 1'b0;
    end else begin
      if (pay_valid && pay_ready) check_output();
      pay_ready <= ($urandom_range(99) < knob_ready_pct);
    end
  end

  // STATISTICS
  int unsigned drops = 0;
  int unsigned misses = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (stat_inc[0].valid) begin
        drops++;
        if (stat_inc[0].id != STAT_ID_W'(STAT_PORT + STAT_PORT_HDR_DROP)) fail("drop counter id");
      end
      if (stat_inc[1].valid) begin
        misses++;
        if (stat_inc[1].id != STAT_ID_W'(STAT_PORT + STAT_PORT_MISS)) fail("miss counter id");
      end
    end
  end

  // PHASES
  task automatic wait_idle();
    int unsigned quiet = 0;
    while (quiet < 40) begin
      @(posedge clk);
      if (input_queue.size() == 0 && !source_busy && !beat_valid && !pay_valid) quiet++;
      else quiet = 0;
    end
  endtask

  task automatic check_counts(string name);
    wait_idle();
    if (drops != expected_drops || misses != expected_misses || lookups != expected_lookups) begin
      fail($sformatf(
           "%s: drops %0d/%0d misses %0d/%0d lookups %0d/%0d",
           name,
           drops,
           expected_drops,
           misses,
           expected_misses,
           lookups,
           expected_lookups
           ));
    end
    if (sink_open || next_expected() != null) fail($sformatf("%s: output missing", name));
    $display("%s: %0d packets out, %0d dropped, %0d missed, %0d lookups", name, frames_checked,
             drops, misses, lookups);
  endtask

  task automatic clear_counts();
    drops = 0;
    misses = 0;
    lookups = 0;
    expected_drops = 0;
    expected_misses = 0;
    expected_lookups = 0;
  endtask

  task automatic random_frames(int unsigned count);
    repeat (count) begin
      error_e error = ERR_NONE;
      if ($urandom_range(99) < knob_error_pct) error = error_e'($urandom_range(ERR_KINDS - 1, 1));
      queue_frame(build_frame(error));
    end
  endtask

  int unsigned first_after_reset;

  initial begin
    for (int i = 0; i < 8; i++) latency_histogram[i] = 0;
    fill_table();
    fork
      begin
        repeat (WATCHDOG) @(posedge clk);
        $fatal(1, "FAIL: watchdog expired");
      end
    join_none

    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // Every error kind once, with and without a VLAN tag
    knob_gap_pct = 0;
    knob_ready_pct = 100;
    for (int kind = 0; kind < ERR_KINDS; kind++) begin
      repeat (4) queue_frame(build_frame(error_e'(kind)));
    end
    check_counts("directed");

    // Latency and back-to-back payload with no backpressure
    clear_counts();
    knob_req_ready_pct = 100;
    knob_rsp_delay_max = 0;
    knob_error_pct = 0;
    knob_max_payload = 400;
    check_contiguous = 1'b1;
    repeat (150) queue_frame(build_frame(ERR_NONE));
    check_counts("back to back");
    check_contiguous = 1'b0;
    $display("payload beat latency (cycles from the input beat holding its last byte):");
    for (int i = 1; i < 8; i++)
    if (latency_histogram[i] != 0) $display("  %0d: %0d", i, latency_histogram[i]);
    if (latency_histogram[0] != 0 || latency_histogram[1] != 0 || latency_histogram[4] != 0 ||
        latency_histogram[5] != 0 || latency_histogram[6] != 0 || latency_histogram[7] != 0) begin
      fail("payload beat latency outside 2 to 3 cycles");
    end

    // Random traffic with errors and backpressure everywhere
    clear_counts();
    knob_gap_pct = 25;
    knob_ready_pct = 70;
    knob_req_ready_pct = 60;
    knob_rsp_delay_max = 8;
    knob_error_pct = 45;
    knob_max_payload = 200;
    random_frames(1500);
    check_counts("random");

    // Core reset in mid-traffic, then a frame in the first cycle after reset
    for (int round = 0; round < 20; round++) begin
      random_frames(20);
      repeat ($urandom_range(300, 10)) @(posedge clk);
      #($urandom_range(HALF * 2 - 2, 1));
      rst_n = 1'b0;
      repeat ($urandom_range(4, 1)) @(posedge clk);
      input_queue.delete();
      expect_queue.delete();
      clear_counts();
      first_after_reset = next_id;
      queue_frame(build_frame(ERR_NONE));
      random_frames(10);
      // The first beat waits from the first cycle and is taken at the second clock edge
      #(HALF - 100) rst_n = 1'b1;
      @(negedge clk);
      #1;
      if (!beat_valid || beat_ready || !beat.first) fail("first cycle after reset");
      @(negedge clk);
      #1;
      if (!beat_valid || !beat_ready || !beat.first) fail("second cycle after reset");
      check_counts("after reset");
    end

    $display("frames built %0d, packets checked %0d, ended by an abort mark %0d, with padding %0d",
             next_id, frames_checked, frames_cut, frames_padded);
    $display("packets of frames that end inside their payload %0d", frames_early);
    if (frames_cut == 0 || frames_padded == 0 || frames_early == 0) begin
      fail("abort, padding or early end case not reached");
    end
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS tb_hfh_hdr seed %0d", seed);
    $finish;
  end

endmodule
