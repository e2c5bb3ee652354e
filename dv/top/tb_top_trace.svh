// STAGE TRACE
// The latency tests watch the handshakes between the units of hfh_top through hierarchical
// references to its wiring, so that the slowest messages can be followed stage by stage.

typedef struct {
  longint offered;
  longint taken;
  longint last;
} trace_packet_t;

typedef struct {
  int     channel;
  longint first_seq;
  int     count;
  int     source;
  int     origin;
  longint stamp;
  longint offered;
  longint taken;
  longint last;
} trace_merge_t;

typedef struct {
  longint offered;
  longint taken;
} trace_step_t;

bit            trace_on;
trace_packet_t trace_pay     [PORTS][longint];  // payload into hfh_arb, by ingress stamp
trace_merge_t  trace_merge   [int][$];          // merged stream into hfh_split, by channel
trace_step_t   trace_msg     [string];          // message stream into hfh_fld
trace_step_t   trace_dec     [string];          // decoded stream into hfh_sym
trace_step_t   trace_upd     [string];          // update stream into hfh_book
longint        trace_replay  [string];          // first replayed message offered to hfh_fld
byte unsigned  trace_activity[longint];         // cycles with any activity bit set

// Activity bits of one cycle
localparam int ACT_MERGE_STALL = 0;  // merged beat valid and not ready
localparam int ACT_MERGE_LIVE = 1;  // live port beat taken
localparam int ACT_MERGE_DEFERRED = 2;  // deferred source beat taken
localparam int ACT_MERGE_TOKEN = 3;  // token taken
localparam int ACT_MSG_STALL = 4;  // message valid and not ready
localparam int ACT_UPD_STALL = 5;  // update valid and not ready
localparam int ACT_UPD_TAKEN = 6;
localparam int ACT_BOOK_OTHER = 7;  // reissue or sweep taken by the book

function automatic string trace_key(int channel, longint seq);
  return $sformatf("%0d/%0d", channel, seq);
endfunction

function automatic void trace_clear();
  foreach (trace_pay[port]) trace_pay[port].delete();
  trace_merge.delete();
  trace_msg.delete();
  trace_dec.delete();
  trace_upd.delete();
  trace_replay.delete();
  trace_activity.delete();
endfunction

function automatic void trace_step(ref trace_step_t steps[string], input string key,
                                   input bit taken);
  if (!steps.exists(key)) steps[key] = '{offered: core_cycle, taken: -1};
  if (taken && steps[key].taken < 0) steps[key].taken = core_cycle;
endfunction

// PAYLOAD INTO HFH_ARB
for (genvar port = 0; port < PORTS; port++) begin : g_trace_port
  longint stamp;
  always @(posedge clk) begin
    if (trace_on && dut.pay_beat_valid[port]) begin
      if (dut.pay_beat[port].first) begin
        stamp = longint'(dut.pkt_info[port].stamp);
        if (!trace_pay[port].exists(stamp))
          trace_pay[port][stamp] = '{offered: core_cycle, taken: -1, last: -1};
        if (dut.pay_beat_ready[port]) trace_pay[port][stamp].taken = core_cycle;
      end
      if (dut.pay_beat_ready[port] && dut.pay_beat[port].last && trace_pay[port].exists(stamp))
        trace_pay[port][stamp].last = core_cycle;
    end
  end
end

// MERGED STREAM, MESSAGES, DECODES AND UPDATES
// Merge beats of different sources interleave, so each source keeps its open packet
trace_merge_t trace_open      [8];
bit           trace_offer_seen[8];

always @(posedge clk) begin
  if (trace_on) begin
    byte unsigned activity;
    mrg_beat_t beat;
    activity = 0;
    beat = dut.mrg_beat;

    if (dut.mrg_beat_valid && !dut.mrg_beat_ready) activity[ACT_MERGE_STALL] = 1;
    if (dut.mrg_beat_valid && beat.first && !beat.desc.token && !trace_offer_seen[beat.source]) begin
      trace_offer_seen[beat.source] = 1;
      trace_open[beat.source].offered = core_cycle;
    end
    if (dut.mrg_beat_valid && dut.mrg_beat_ready) begin
      if (beat.desc.token && beat.first) activity[ACT_MERGE_TOKEN] = 1;
      else if (beat.source == 3'd4) activity[ACT_MERGE_DEFERRED] = 1;
      else activity[ACT_MERGE_LIVE] = 1;
      if (beat.first && !beat.desc.token) begin
        trace_open[beat.source].channel = int'(beat.desc.channel);
        trace_open[beat.source].first_seq = longint'(beat.desc.first_seq);
        trace_open[beat.source].count = int'(beat.desc.count);
        trace_open[beat.source].source = int'(beat.source);
        trace_open[beat.source].origin = int'(beat.desc.origin);
        trace_open[beat.source].stamp = longint'(beat.desc.stamp);
        trace_open[beat.source].taken = core_cycle;
        trace_open[beat.source].last = -1;
        trace_offer_seen[beat.source] = 0;
      end
      if (beat.last && !beat.desc.token) begin
        trace_open[beat.source].last = core_cycle;
        trace_merge[trace_open[beat.source].channel].push_back(trace_open[beat.source]);
      end
    end

    if (dut.msg_valid && !dut.msg.token && dut.msg.origin == ORIGIN_REPLAY &&
        !trace_replay.exists(trace_key(int'(dut.msg.channel), longint'(dut.msg.seq))))
      trace_replay[trace_key(int'(dut.msg.channel), longint'(dut.msg.seq))] = core_cycle;
    if (dut.msg_valid && !dut.msg.token && dut.msg.origin != ORIGIN_REPLAY) begin
      if (!dut.msg_ready) activity[ACT_MSG_STALL] = 1;
      trace_step(trace_msg, trace_key(int'(dut.msg.channel), longint'(dut.msg.seq)), dut.msg_ready);
    end
    if (dut.dec_valid && !dut.dec.token && dut.dec.origin != ORIGIN_REPLAY)
      trace_step(trace_dec, trace_key(int'(dut.dec.channel), longint'(dut.dec.seq)), dut.dec_ready);
    if (dut.upd_valid) begin
      if (!dut.upd_ready) activity[ACT_UPD_STALL] = 1;
      else activity[ACT_UPD_TAKEN] = 1;
      if (!dut.upd.token && dut.upd.origin != ORIGIN_REPLAY)
        trace_step(trace_upd, trace_key(int'(dut.upd.channel), longint'(dut.upd.seq)),
                   dut.upd_ready);
    end
    if ((dut.reissue_valid && dut.reissue_ready) || (dut.sweep_valid && dut.sweep_ready))
      activity[ACT_BOOK_OTHER] = 1;
    if (activity != 0) trace_activity[core_cycle] = activity;
  end
end

function automatic int trace_count(longint from_cycle, longint to_cycle, int bit_index);
  int total = 0;
  for (longint cycle = from_cycle; cycle < to_cycle; cycle++) begin
    byte unsigned activity;
    if (!trace_activity.exists(cycle)) continue;
    activity = trace_activity[cycle];
    if (((activity >> bit_index) & 8'd1) != 0) total++;
  end
  return total;
endfunction

function automatic string trace_at(longint cycle, longint ingress);
  return cycle < 0 ? "    -" : $sformatf("%5d", cycle - ingress);
endfunction

// One line per message, slowest first, with each boundary's cycle after the message's last word.
// pay: first payload beat of its packet offered to and taken by hfh_arb. mrg: its packet's
// descriptor offered to and taken by hfh_split, and the packet's last merged beat. msg, dec and
// upd: the message offered to and taken by hfh_fld, hfh_sym and hfh_book. During the wait from
// the last word to the book, the window counts merged-stream stall cycles, beats taken from the
// live ports, the deferred source and tokens, message stall cycles into hfh_fld, and update stall
// cycles, updates taken and other operations (reissues and sweep steps) taken by hfh_book.
function automatic void print_stage_trace(tb_message slow[$], int slow_latency[$], int limit);
  int order[$];
  foreach (slow_latency[m]) order.push_back(m);
  order.rsort() with (slow_latency[item]);
  $display("%s: stage cycles of the %0d slowest messages, after the last word", test_name,
           order.size() < limit ? order.size() : limit);
  $display("  chan seq        last word  first total | pay off take | mrg src off take last | msg off take |",
           " dec take | upd off take | rec || mrg stall live defer token | msg stall |",
           " upd stall taken other");
  foreach (order[k]) begin
    tb_message message = slow[order[k]];
    longint ingress = message.ingress;
    string key = trace_key(message.channel, longint'(message.seq));
    trace_merge_t packet = '{channel: -1, source: -1, offered: -1, taken: -1, last: -1,
                             default: 0};
    trace_packet_t pay = '{offered: -1, taken: -1, last: -1};
    trace_step_t msg = trace_msg.exists(key) ? trace_msg[key] : '{offered: -1, taken: -1};
    trace_step_t dec = trace_dec.exists(key) ? trace_dec[key] : '{offered: -1, taken: -1};
    trace_step_t upd = trace_upd.exists(key) ? trace_upd[key] : '{offered: -1, taken: -1};
    longint book_cycle;
    if (k == limit) break;

    // The live packet that delivered it
    if (trace_merge.exists(message.channel))
      foreach (trace_merge[message.channel][p]) begin
        trace_merge_t item = trace_merge[message.channel][p];
        if (item.origin != int'(ORIGIN_REPLAY) && longint'(message.seq) >= item.first_seq &&
            longint'(message.seq) < item.first_seq + item.count) begin
          packet = item;
          break;
        end
      end
    if (packet.source >= 0 && packet.source < PORTS && trace_pay[packet.source].exists(packet.stamp))
      pay = trace_pay[packet.source][packet.stamp];

    book_cycle = upd.taken >= 0 ? upd.taken : ingress + slow_latency[order[k]];
    $display("  %4d %-10d %-10d %5s %5d | %s %s | %3s %s %s %s | %s %s | %s | %s %s | %s || %s %s %s %s | %s | %s %s %s",
             message.channel, message.seq, ingress, message.first_in_packet ? "yes" : "no",
             slow_latency[order[k]], trace_at(pay.offered, ingress), trace_at(pay.taken, ingress),
             packet.source < 0 ? "-" : packet.source == 4 ? "def" : $sformatf("p%0d", packet.source),
             trace_at(packet.offered, ingress), trace_at(packet.taken, ingress),
             trace_at(packet.last, ingress), trace_at(msg.offered, ingress),
             trace_at(msg.taken, ingress), trace_at(dec.taken, ingress),
             trace_at(upd.offered, ingress), trace_at(upd.taken, ingress),
             trace_at(ingress + slow_latency[order[k]] - 1, ingress),
             $sformatf("%5d", trace_count(ingress, book_cycle, ACT_MERGE_STALL)),
             $sformatf("%4d", trace_count(ingress, book_cycle, ACT_MERGE_LIVE)),
             $sformatf("%5d", trace_count(ingress, book_cycle, ACT_MERGE_DEFERRED)),
             $sformatf("%5d", trace_count(ingress, book_cycle, ACT_MERGE_TOKEN)),
             $sformatf("%9d", trace_count(ingress, book_cycle, ACT_MSG_STALL)),
             $sformatf("%9d", trace_count(ingress, book_cycle, ACT_UPD_STALL)),
             $sformatf("%5d", trace_count(ingress, book_cycle, ACT_UPD_TAKEN)),
             $sformatf("%5d", trace_count(ingress, book_cycle, ACT_BOOK_OTHER)));
  end
endfunction
