// REVIEW CASES OF THE REBUILT ARBITRATION UNIT

// Cycles from a message's last word to its live record, or -1 when it has none
function automatic int live_latency(tb_message message);
  if (message == null || message.live_record < 0 || message.ingress < 0) return -1;
  return int'(model.records[message.live_record].valid_cycle - message.ingress + 1);
endfunction

function automatic tb_message frame_message(tb_frame frame, int k);
  string name = model.message_name(frame.channel, frame.session, frame.seq + longint'(k));
  return model.messages.exists(name) ? model.messages[name] : null;
endfunction

// Frames of one line of a channel that the MAC sent, in port order
function automatic void line_frames(int channel, int line, output tb_frame frames[$]);
  frames.delete();
  for (int port = 0; port < PORTS; port++)
  foreach (port_frames[port][index]) begin
    tb_frame frame = port_frames[port][index];
    if (frame.channel == channel && frame.line == line && frame.started && frame.count > 0)
      frames.push_back(frame);
  end
endfunction

// The other line's copy of a packet, same channel and first sequence
function automatic tb_frame copy_of(tb_frame frame);
  for (int port = 0; port < PORTS; port++)
  foreach (port_frames[port][index]) begin
    tb_frame other = port_frames[port][index];
    if (other.channel == frame.channel && other.line != frame.line && other.seq == frame.seq &&
        other.session == frame.session && other.count == frame.count)
      return other;
  end
  return null;
endfunction

// Cycle at which a frame's last word of its k-th message was written, or the end of time
function automatic longint line_ingress(tb_frame frame, int k);
  int beat;
  if (frame == null || k >= frame.message_offset.size()) return 64'h7FFF_FFFF_FFFF_FFFF;
  beat = (frame.message_offset[k] + frame.message_bytes[k] - 1) / 8;
  if (!frame.started || beat >= frame.beats_sent) return 64'h7FFF_FFFF_FFFF_FFFF;
  return frame.beat_cycle[beat];
endfunction

// First sequence a cut frame does not deliver
function automatic longint unsigned cut_sequence(tb_frame frame);
  foreach (frame.message_offset[k]) begin
    if ((frame.message_offset[k] + frame.message_bytes[k] - 1) / 8 >= frame.cut_beat)
      return frame.seq + longint'(k);
  end
  return frame.seq + longint'(frame.count);
endfunction

// The message ending in the first half of the cut word's 128-bit beat may be lost with it, so
// k is the model's first undelivered sequence or the one before it
function automatic bit abort_range_fits(event_t beat, longint unsigned k, longint unsigned e);
  return beat.hi == e && (beat.lo == k || beat.lo + 1 == k);
endfunction

function automatic longint header_cycle(tb_frame frame);
  return frame.beat_cycle[header_beat(frame)];
endfunction

// HOLE FILLED AT LINE RATE
// Each channel has a pair of ports to itself, both lines back to back. A loses three packets and
// B's copy fills each hole. The packets A sends after the fill may be stored behind the release,
// but from the fifth one on every message must be within the latency target again.

task automatic test_review_25();
  localparam int SETTLE_PACKETS = 4;
  localparam int SHOWN_PACKETS = 8;
  int settled[$];
  int latency[$];
  int first_latency[$];
  int fills = 0;
  int over = 0;
  int after_b = 0;
  string first_over;
  watchdog_limit = 2_000_000;
  trace_clear();
  trace_on = 1;
  bring_up(load_directory, "load_refill");
  start_macs();
  count_mac_stalls(1);
  wait_traffic_done(1_500_000, 2000);
  check_model(era_start, core_cycle + 1);
  expect_events(EVENT_DECLARED, 0, "declared");

  for (int channel = 0; channel < 2; channel++) begin
    tb_frame a_frames[$];
    tb_frame b_frames[$];
    tb_frame lost[$];
    line_frames(channel, 0, a_frames);
    line_frames(channel, 1, b_frames);
    foreach (b_frames[b]) if (copy_of(b_frames[b]) == null) lost.push_back(b_frames[b]);
    foreach (lost[h]) begin
      tb_frame fill = lost[h];
      longint unsigned stop = h + 1 < lost.size() ? lost[h+1].seq : 64'hFFFF_FFFF_FFFF_FFFF;
      int packet = 0;
      string shown = "";
      if (!fill.finished) continue;
      fills++;
      foreach (a_frames[a]) begin
        tb_frame frame = a_frames[a];
        tb_frame frame_copy = copy_of(frame);
        int slowest = -1;
        if (header_cycle(frame) <= header_cycle(fill) || frame.seq >= stop) continue;
        for (int k = 0; k < frame.count; k++) begin
          tb_message message = frame_message(frame, k);
          int cycles = live_latency(message);
          if (message == null || !message.effect) continue;
          if (cycles < 0) begin
            error($sformatf(
                  "channel %0d sequence %0d has no live record", channel, frame.seq + longint'(k)));
            continue;
          end
          if (cycles > slowest) slowest = cycles;
          if (packet < SETTLE_PACKETS) continue;
          settled.push_back(cycles);
          if (cycles > 40 && model.records[message.live_record].valid_cycle > line_ingress(
                  frame_copy, k
              ))
            after_b++;
          if (cycles > 40 && over++ == 0)
            first_over = $sformatf(
                "channel %0d, packet %0d after the fill of %0d, sequence %0d took %0d cycles",
                channel,
                packet + 1,
                fill.seq,
                frame.seq + longint'(k),
                cycles
            );
        end
        if (packet < SHOWN_PACKETS) shown = {shown, $sformatf(" %0d", slowest)};
        packet++;
      end
      $display(
          "%s: channel %0d fill of [%0d, %0d) at cycle %0d, slowest message of the next %0d A packets:%s",
          test_name, channel, fill.seq, fill.seq + longint'(fill.count), header_cycle(fill),
          SHOWN_PACKETS, shown);
      if (packet <= SETTLE_PACKETS)
        error($sformatf(
              "channel %0d: only %0d A packets follow the fill of %0d", channel, packet, fill.seq));
    end
  end
  if (fills != 6) error($sformatf("%0d holes filled by B, expected 6", fills));

  model.latencies(latency, first_latency);
  print_distribution("all messages outside holes", latency);
  print_distribution("first of a packet", first_latency);
  print_distribution("packets decided while an earlier sequence was owed", model.waited_latency);
  print_distribution($sformatf("packets from the %0dth after a fill", SETTLE_PACKETS + 1), settled);
  print_stage_trace(model.measured, model.measured_latency, 10);
  if (settled.size() == 0) error("no message after a fill was measured");
  if (over > 0)
    error($sformatf(
          "%0d messages from the %0dth packet after a fill exceed 40 cycles, %0d of them applied after B's copy arrived, first %s",
          over,
          SETTLE_PACKETS + 1,
          after_b,
          first_over
          ));
  if (mac_stalls() != 0) error($sformatf("%0d MAC stall cycles in mid-frame", mac_stalls()));
  figure = $sformatf(
      "%0d fills, from the %0dth packet after each %0d messages max %0d cycles (target 40)",
      fills,
      SETTLE_PACKETS + 1,
      settled.size(),
      largest(
          settled
      )
  );
endtask

// FCS ABORT BESIDE A LONG RELEASE
// Full load on all four ports. B of channel 3 lags five rounds of its port, so the hole A leaves
// holds about four packets when B fills it. While that run is released, packets of two other
// channels of ports 0 and 1 are cut by an FCS error, each on the copy that leads, and their
// tokens enter the stream beside the release.

task automatic test_review_26();
  localparam int RELEASE_CHANNEL = 3;
  tb_frame fill;
  tb_frame cut[$];
  longint unsigned cut_k[$];
  tb_frame a_frames[$];
  tb_frame b_frames[$];
  int released = 0;
  longint release_end = -1;
  longint unsigned overflow = 0;
  longint unsigned buffer_full = 0;
  watchdog_limit = 2_000_000;
  bring_up(load_directory, "load_abort_release");
  foreach (port_frames[1][index]) begin
    tb_frame frame = port_frames[1][index];
    if (frame.channel == RELEASE_CHANNEL && frame.count > 0 && copy_of(frame) == null) fill = frame;
  end
  if (fill == null) begin
    $display("FAIL %s: the feed has no lost packet on channel %0d", test_name, RELEASE_CHANNEL);
    $fatal(1, "case");
  end

  // Two leading copies of other channels on the pair's ports, due within 3 us after the fill
  for (int port = 0; port < 2; port++) begin
    foreach (port_frames[port][index]) begin
      tb_frame frame = port_frames[port][index];
      tb_frame other;
      bit taken = 0;
      if (cut.size() == 2) break;
      if (frame.channel < 0 || frame.channel == RELEASE_CHANNEL || frame.count < 8) continue;
      if (frame.time_ns < fill.time_ns + 100 || frame.time_ns > fill.time_ns + 3000) continue;
      foreach (cut[c]) if (cut[c].channel == frame.channel) taken = 1;
      other = copy_of(frame);
      if (taken || other == null || other.time_ns < frame.time_ns + 60) continue;
      frame.cut_beat = frame.beats() / 2;
      cut.push_back(frame);
      cut_k.push_back(cut_sequence(frame));
      note($sformatf(
           "channel %0d: frame %0d of port %0d [%0d, %0d) cut at beat %0d of %0d",
           frame.channel,
           index,
           port,
           frame.seq,
           frame.seq + longint'(frame.count),
           frame.cut_beat,
           frame.beats()
           ));
    end
  end
  if (cut.size() != 2) error($sformatf("%0d leading copies found to cut, expected 2", cut.size()));

  start_macs();
  count_mac_stalls(1);
  wait_traffic_done(1_500_000, 2000);
  wait_passes_done();
  wait_quiet(3000);
  check_model(era_start, core_cycle + 1);
  line_frames(RELEASE_CHANNEL, 0, a_frames);
  line_frames(RELEASE_CHANNEL, 1, b_frames);

  // Ingress
  for (int port = 0; port < PORTS; port++) begin
    longint unsigned value;
    port_counter(port, STAT_PORT_OVERFLOW, value);
    if (value != 0) error($sformatf("port %0d: %0d receive FIFO overflows", port, value));
    overflow += value;
  end
  for (int channel = 0; channel < 16; channel++) begin
    longint unsigned value;
    channel_counter(channel, STAT_CHAN_BUFFER_FULL, value);
    buffer_full += value;
  end
  if (buffer_full != 0) error($sformatf("%0d packets dropped for a full buffer", buffer_full));
  if (mac_stalls() != 0) error($sformatf("%0d MAC stall cycles in mid-frame", mac_stalls()));
  if (model.records_skipped != 0)
    error($sformatf("%0d records could not be checked by the model", model.records_skipped));

  // The run released after the fill, and the aborts inside that release
  foreach (a_frames[a]) begin
    tb_frame frame = a_frames[a];
    if (frame.seq < fill.seq || header_cycle(frame) > header_cycle(fill)) continue;
    for (int k = 0; k < frame.count; k++) begin
      tb_message message = frame_message(frame, k);
      if (message == null || message.live_record < 0) continue;
      released++;
      if (model.records[message.live_record].valid_cycle > release_end)
        release_end = model.records[message.live_record].valid_cycle;
    end
  end
  note($sformatf(
       "fill of [%0d, %0d) decided near cycle %0d, %0d buffered messages released by cycle %0d",
       fill.seq,
       fill.seq + longint'(fill.count),
       header_cycle(
           fill
       ),
       released,
       release_end
       ));
  if (released < 80) error($sformatf("the release carries %0d messages, fewer than 80", released));
  if (count_channel_events(RELEASE_CHANNEL, EVENT_DECLARED) != 0)
    error($sformatf("channel %0d declared a gap, so B did not fill its hole", RELEASE_CHANNEL));
  foreach (cut[c]) begin
    tb_frame frame = cut[c];
    int aborts[$];
    longint cut_end = frame.beat_cycle[frame.last_beat()];
    longint unsigned end_seq = frame.seq + longint'(frame.count);
    if (cut_end < header_cycle(fill) || cut_end > release_end)
      error($sformatf(
            "channel %0d: the cut frame ended at cycle %0d, outside the release",
            frame.channel,
            cut_end
            ));
    channel_events(frame.channel, EVENT_LATE_ABORT, 0, aborts);
    if (aborts.size() != 1 || !abort_range_fits(event_at(aborts[0]), cut_k[c], end_seq))
      error($sformatf(
            "channel %0d: %0d late aborts, expected one of [%0d, %0d)",
            frame.channel,
            aborts.size(),
            cut_k[c],
            end_seq
            ));
    else cut_k[c] = event_at(aborts[0]).lo;
  end

  // Gaps only where a cut copy's rest had no other copy left
  foreach (event_sink.beats[i]) begin
    event_t beat = event_at(i);
    bit explained = 0;
    if (beat.kind != EVENT_DECLARED) continue;
    foreach (cut[c])
    if (int'(beat.channel) == cut[c].channel && beat.lo == cut_k[c] &&
        beat.hi == cut[c].seq + longint'(cut[c].count))
      explained = 1;
    if (!explained) error({"a gap no cut explains: ", event_line(i)});
  end
  figure = $sformatf(
      "%0d overflows (target 0), release of %0d messages, %0d late aborts, %0d records",
      overflow,
      released,
      model.event_count(
          EVENT_LATE_ABORT
      ),
      record_sink.beats.size()
  );
endtask

// LEADING COPY'S FCS ERROR, OTHER LINE BELOW AND ABOVE THE SKEW
// A copy that trails by less than the leading frame's duration plus 16 core cycles is decided as
// a duplicate before the abort is reported, so the rest [k, e) is declared and recovered by
// replay. A copy that trails by more fills the reopened hole live.

task automatic test_review_27();
  localparam int CHANNELS = 8;
  localparam int REPORT_CYCLES = 16;
  localparam int MARGIN = 24;  // lags this close to the skew are not counted either way
  tb_frame lead[CHANNELS];
  longint unsigned lead_k[CHANNELS];
  int below = 0;
  int above = 0;
  watchdog_limit = 1_200_000;
  bring_up(case_directory, "late_abort_skew");
  for (int channel = 0; channel < CHANNELS; channel++) begin
    int port = 2 * (channel / 4);
    tb_frame frame = port_frames[port][marked_frame(port, "long", channel)];
    case (channel)
      1, 6: frame.cut_beat = (2 * frame.beats()) / 3;
      3, 5: frame.cut_beat = frame.beats() - 12;
      default: frame.cut_beat = frame.beats() - 1;
    endcase
    lead[channel]   = frame;
    lead_k[channel] = cut_sequence(frame);
  end
  answer_policy.delete();
  answer_delay.delete();
  answers_pending.delete();
  start_recovery_traffic(100, 100);
  finish_recovery(900_000);

  for (int channel = 0; channel < CHANNELS; channel++) begin
    tb_frame frame = lead[channel];
    tb_frame other = copy_of(frame);
    longint unsigned k = lead_k[channel];
    longint unsigned e = frame.seq + longint'(frame.count);
    longint lag, skew;
    bit is_below;
    int aborts[$];
    if (other == null || !other.started) begin
      error($sformatf("channel %0d: the other line's copy was not sent", channel));
      continue;
    end
    lag = other.beat_cycle[0] - frame.beat_cycle[0];
    skew = frame.beat_cycle[frame.last_beat()] - frame.beat_cycle[0] + REPORT_CYCLES;
    is_below = lag < skew;
    $display("%s: channel %0d lag %0d cycles, skew %0d cycles, [%0d, %0d) cut, %s", test_name,
             channel, lag, skew, k, e, is_below ? "declared and replayed" : "filled by B");
    if (lag > skew - MARGIN && lag < skew + MARGIN) begin
      error($sformatf(
            "channel %0d: lag %0d is within %0d cycles of the skew %0d", channel, lag, MARGIN, skew
            ));
      continue;
    end
    channel_events(channel, EVENT_LATE_ABORT, 0, aborts);
    if (aborts.size() != 1 || !abort_range_fits(event_at(aborts[0]), k, e))
      error($sformatf(
            "channel %0d: %0d late aborts, expected one of [%0d, %0d)", channel, aborts.size(), k, e
            ));
    else k = event_at(aborts[0]).lo;
    if (is_below) begin
      int declared[$];
      below++;
      expect_sequence(
          channel,
          '{EVENT_SESSION, EVENT_LATE_ABORT, EVENT_DECLARED, EVENT_REQUEST, EVENT_RECOVERED});
      channel_events(channel, EVENT_DECLARED, 0, declared);
      if (declared.size() == 1 && (event_at(declared[0]).lo != k || event_at(declared[0]).hi != e))
        error({
              $sformatf("channel %0d: declared range is not [%0d, %0d): ", channel, k, e),
              event_line(declared[0])
              });
    end else begin
      above++;
      expect_sequence(channel, '{EVENT_SESSION, EVENT_LATE_ABORT});
    end
    for (longint unsigned seq = k; seq < e; seq++) begin
      tb_message message = frame_message(frame, int'(seq - frame.seq));
      if (message == null || !message.effect) continue;
      if (is_below && message.live_records != 0)
        error($sformatf("channel %0d: sequence %0d applied live below the skew", channel, seq));
      if (!is_below && message.live_records != 1)
        error($sformatf("channel %0d: sequence %0d not applied live above the skew", channel, seq));
    end
  end
  if (below == 0 || above == 0)
    error($sformatf("%0d channels below the skew and %0d above, expected some of each", below, above
          ));
  if (model.open_ranges() != 0) error($sformatf("%0d ranges never closed", model.open_ranges()));
  figure = $sformatf("%0d channels below the skew declared and replayed, %0d above filled by B",
                     below, above);
endtask

// FOUR HEADERS AT ONCE
// A and B copies of two streams in lockstep, so every slot brings a header on each of the four
// ports within one receive clock period.

task automatic test_review_29();
  int latency[$];
  int first_latency[$];
  int spread[$];
  watchdog_limit = 2_000_000;
  trace_clear();
  trace_on = 1;
  bring_up(load_directory, "load_lockstep");
  start_macs();
  wait_traffic_done(1_500_000, 2000);
  check_model(era_start, core_cycle + 1);
  expect_events(EVENT_DECLARED, 0, "declared");

  // Arrival of the four headers of each slot
  foreach (port_frames[0][index]) begin
    longint first = -1;
    longint last = -1;
    bit complete = 1;
    for (int port = 0; port < PORTS; port++) begin
      tb_frame frame;
      if (index >= port_frames[port].size()) begin
        complete = 0;
        break;
      end
      frame = port_frames[port][index];
      if (!frame.finished || frame.count == 0) begin
        complete = 0;
        break;
      end
      if (first < 0 || header_cycle(frame) < first) first = header_cycle(frame);
      if (header_cycle(frame) > last) last = header_cycle(frame);
    end
    if (complete) spread.push_back(int'(last - first));
  end
  $display("%s: header words of one slot on the four ports, spread in core cycles:", test_name);
  begin
    int histogram[int];
    foreach (spread[i]) histogram[spread[i]]++;
    foreach (histogram[value]) $display("  %3d cycles: %0d slots", value, histogram[value]);
  end
  if (spread.size() == 0) error("no slot with a header on all four ports");
  else if (largest(spread) > 2)
    error($sformatf(
          "headers of one slot spread over %0d cycles, so the ports left lockstep", largest(spread)
          ));

  model.latencies(latency, first_latency);
  print_distribution("all messages", latency);
  print_distribution("first of a packet", first_latency);
  print_distribution("packets decided while an earlier sequence was owed", model.waited_latency);
  print_stage_trace(model.measured, model.measured_latency, 10);
  if (first_latency.size() == 0) error("no first message was measured");
  else if (largest(first_latency) > 40)
    error($sformatf("first messages take up to %0d cycles, above 40", largest(first_latency)));
  if (latency.size() > 0 && largest(latency) > 40)
    error($sformatf("latency %0d cycles exceeds 40", largest(latency)));
  figure = $sformatf(
      "%0d slots with four headers within %0d cycles, first messages max %0d, all max %0d (target 40)",
      spread.size(),
      largest(
          spread
      ),
      largest(
          first_latency
      ),
      largest(
          latency
      )
  );
endtask

// TEST SELECTION

function automatic bit review_test_exists(string name);
  return name inside {"top_review_25", "top_review_26", "top_review_27", "top_review_29"};
endfunction

task automatic run_review_test(string name);
  case (name)
    "top_review_25": test_review_25();
    "top_review_26": test_review_26();
    "top_review_27": test_review_27();
    "top_review_29": test_review_29();
    default: begin
      $display("FAIL %s: unknown test", name);
      $fatal(1, "unknown test");
    end
  endcase
endtask
