// Downstream model: frames the merged stream by template, reports cut packets and returns credits.
module arb_split_model (
    input logic clk,
    input logic rst_n,

    input  logic               mrg_valid,
    output logic               mrg_ready,
    input  hfh_pkg::mrg_beat_t mrg,

    output logic                abort_valid,
    input  logic                abort_ready,
    output hfh_pkg::abort_rpt_t abort,

    output logic deferred_credit
);

  import hfh_pkg::*;
  import arb_tb_pkg::*;

  localparam int SOURCES = 6;
  localparam int DEFERRED = 4;
  localparam int TOKENS = 5;

  typedef struct {
    bit           open;
    int           channel;
    origin_e      origin;
    bit           epoch;
    longint       first;
    longint       seq;
    int           count;
    int           skip;
    int           left;
    bit           bad;
    bit           delivered;
    bit           corrupt;    // the descriptor's sequence is that of a corrupted header
    byte unsigned bytes[$];
  } context_t;

  typedef struct {
    abort_rpt_t report;
    longint     due;
  } pending_report_t;

  context_t contexts[SOURCES];
  pending_report_t reports[$];
  int credit_delay[$];
  int ready_percent;
  int report_min;  // reports leave report_min to report_min + report_delay cycles
  int report_delay;  // after the packet's last beat
  int report_hold;  // 1: no beat is taken while a report waits, as hfh_split stops framing
  int unsigned seed;
  longint cycle;
  longint last_due;

  // Per-channel stream state
  int session_of[64];  // session of the messages now arriving
  bit started[64];  // a message of the channel has been delivered
  bit session_token[64];  // a session token came after the last message
  int tokens[64][token_e];
  longint last_live[64];
  longint token_floor[64];  // lowest sequence the next message may carry
  int reported_k[64][longint];  // live reports sent, by k
  int replay_seen[64][longint];

  int messages;
  int replayed;
  int deferred_beats;
  int credits_back;
  int credits_out;
  int live_reports;
  int replay_reports;
  int errors;

  initial begin
    ready_percent  = 100;
    report_min     = 0;
    report_delay   = 8;
    report_hold    = 0;
    seed           = 32'h5EED_0001;
    errors         = 0;
    messages       = 0;
    replayed       = 0;
    deferred_beats = 0;
    credits_back   = 0;
    credits_out    = 0;
    live_reports   = 0;
    replay_reports = 0;
    cycle          = 0;
    last_due       = 0;
    clear_channels();
  end

  function automatic void clear_channels();
    for (int c = 0; c < 64; c++) begin
      session_of[c]    = 0;
      started[c]       = 0;
      session_token[c] = 0;
      last_live[c]     = -1;
      token_floor[c]   = -1;
      tokens[c].delete();
      reported_k[c].delete();
      replay_seen[c].delete();
    end
  endfunction

  function automatic void reset_model();
    for (int i = 0; i < SOURCES; i++) begin
      contexts[i].open = 0;
      contexts[i].bytes.delete();
    end
    reports.delete();
    credit_delay.delete();
    credits_out    = 0;
    messages       = 0;
    replayed       = 0;
    deferred_beats = 0;
    credits_back   = 0;
    live_reports   = 0;
    replay_reports = 0;
    clear_channels();
  endfunction

  function automatic void error(input string text);
    $display("SPLIT ERROR [%0d]: %s", cycle, text);
    errors++;
  endfunction

  function automatic longint read_be(input byte unsigned b[$], input int at, input int width);
    longint v;
    v = 0;
    for (int i = 0; i < width; i++) begin
      v = (v << 8) | longint'(b[at+i]);
    end
    return v;
  endfunction

  function automatic longint read_le(input byte unsigned b[$], input int at, input int width);
    longint v;
    v = 0;
    for (int i = width - 1; i >= 0; i--) begin
      v = (v << 8) | longint'(b[at+i]);
    end
    return v;
  endfunction

  // Length of the message at the head of the buffer, 0 when not yet known, -1 when malformed.
  // The length is the field plus the adjust, cut to 16 bits, and must cover the field.
  function automatic int head_length(input int kind, input byte unsigned b[$]);
    int length;
    case (kind)
      0: begin
        if (b.size() < 2) return 0;
        length = (int'(read_be(b, 0, 2)) + 2) & 16'hFFFF;
        if (length < 2) return -1;
      end
      1: begin
        if (b.size() < 2) return 0;
        length = int'(b[1]) + 2;
      end
      default: length = 24;
    endcase
    return length;
  endfunction

  function automatic void deliver(input int source, input int length);
    bytes_t msg;
    longint seq;
    int     session;
    int     kind;
    int     channel;
    channel = contexts[source].channel;
    kind    = template_kind[channel];
    for (int i = 0; i < length; i++) begin
      msg.push_back(contexts[source].bytes.pop_front());
    end

    // Messages before the first kept one are framed and dropped
    if (contexts[source].skip > 0) begin
      contexts[source].skip--;
      return;
    end

    case (kind)
      0: seq = read_be(msg, 2, 8);
      1: seq = read_le(msg, 2, 8);
      default: seq = read_be(msg, 0, 8);
    endcase
    contexts[source].delivered = 1;
    contexts[source].left--;
    if (contexts[source].corrupt) begin
      // Messages of a packet whose header sequence was corrupted carry their own sequence
      contexts[source].seq++;
      ledger.deliver(channel, session_of[channel], CORRUPT_SEQ);
      return;
    end
    if (seq != contexts[source].seq) begin
      error($sformatf(
            "channel %0d source %0d message carries seq %0d, expected %0d",
            channel,
            source,
            seq,
            contexts[source].seq
            ));
    end
    session = message_session(kind, channel, contexts[source].seq, msg, session_of[channel]);
    if (session == -2) begin
      error($sformatf(
            "channel %0d seq %0d: message bytes match no session", channel, contexts[source].seq));
      session = session_of[channel];
    end

    // A message as short as its length and sequence fields carries no session bytes. After a
    // session token it is taken as the other session that sent the sequence, when the current
    // session has already delivered it.
    if (contexts[source].origin != ORIGIN_REPLAY && session_token[channel] &&
        session == session_of[channel] &&
        ledger.has_delivered(channel, session, contexts[source].seq)) begin
      for (int other = -1; other < 8; other++) begin
        if (other != session && ledger.was_sent(channel, other, contexts[source].seq) &&
            !ledger.has_delivered(channel, other, contexts[source].seq) &&
            message_bytes(kind, channel, other, contexts[source].seq, msg.size()) == msg) begin
          session = other;
          break;
        end
      end
    end

    if (contexts[source].origin == ORIGIN_REPLAY) begin
      replayed++;
      if (replay_seen[channel].exists(contexts[source].seq)) begin
        error($sformatf("channel %0d seq %0d replayed twice", channel, contexts[source].seq));
      end
      replay_seen[channel][contexts[source].seq] = 1;
    end else begin
      // A live message of another session needs a session token since the last message
      if (started[channel] && session != session_of[channel] && !session_token[channel]) begin
        error($sformatf(
              "channel %0d seq %0d of session %0d follows session %0d without a token",
              channel,
              contexts[source].seq,
              session,
              session_of[channel]
              ));
      end
      if (session_token[channel]) begin
        ledger.restart(channel);
      end
      if (token_floor[channel] >= 0 && contexts[source].seq < token_floor[channel] &&
          !session_token[channel]) begin
        error($sformatf(
              "channel %0d seq %0d follows a token at %0d",
              channel,
              contexts[source].seq,
              token_floor[channel]
              ));
      end
      token_floor[channel]   = -1;
      session_token[channel] = 0;
      session_of[channel]    = session;
      started[channel]       = 1;
      ledger.deliver(channel, session, contexts[source].seq);
      last_live[channel] = contexts[source].seq;
      messages++;
    end
    contexts[source].seq++;
  endfunction

  function automatic void frame_messages(input int source);
    int length;
    forever begin
      if (contexts[source].bad || (contexts[source].left == 0 && contexts[source].skip == 0)) begin
        return;
      end
      length = head_length(template_kind[contexts[source].channel], contexts[source].bytes);
      if (length < 0) begin
        contexts[source].bad = 1;
        return;
      end
      if (length == 0 || contexts[source].bytes.size() < length) begin
        return;
      end
      deliver(source, length);
    end
  endfunction

  function automatic void take_token(input mrg_beat_t beat);
    int channel;
    channel = int'(beat.desc.channel);
    if (!beat.first || !beat.last || beat.bytes != 5'd0 || beat.source != 3'(TOKENS)) begin
      error($sformatf(
            "channel %0d token beat first %0d last %0d bytes %0d source %0d",
            channel,
            beat.first,
            beat.last,
            beat.bytes,
            beat.source
            ));
    end
    tokens[channel][beat.desc.token_kind]++;
    token_log.push_back('{channel: channel, kind: beat.desc.token_kind,
                        first: longint'(beat.desc.first_seq)});
    if (beat.desc.token_kind == TOKEN_SESSION) begin
      session_token[channel] = 1;
      last_live[channel]     = -1;
      token_floor[channel]   = -1;
      return;
    end
    // A token of a reported packet may follow packets decided before the report
    if (reported_k[channel].exists(longint'(beat.desc.first_seq))) begin
      reported_k[channel][longint'(beat.desc.first_seq)]--;
      if (reported_k[channel][longint'(beat.desc.first_seq)] == 0) begin
        reported_k[channel].delete(longint'(beat.desc.first_seq));
      end
      return;
    end
    if (last_live[channel] >= longint'(beat.desc.first_seq)) begin
      error($sformatf(
            "channel %0d token at %0d follows message %0d",
            channel,
            beat.desc.first_seq,
            last_live[channel]
            ));
    end
    token_floor[channel] = longint'(beat.desc.first_seq);
  endfunction

  function automatic void report(input int source, input bit aborted);
    abort_rpt_t      r;
    pending_report_t p;
    longint          due;
    r               = '0;
    r.channel       = chan_t'(contexts[source].channel);
    r.first_missing = seq_t'(contexts[source].seq);
    r.packet_end    = seq_t'(contexts[source].first + contexts[source].count);
    r.delivered_any = contexts[source].delivered;
    r.malformed     = contexts[source].bad || !aborted;
    r.replay        = (contexts[source].origin == ORIGIN_REPLAY);
    r.epoch         = contexts[source].epoch;
    if (r.replay) begin
      replay_reports++;
    end else begin
      live_reports++;
      reported_k[contexts[source].channel][contexts[source].seq]++;
    end
    due  = cycle + longint'(report_min) + longint'($urandom(seed) % (report_delay + 1));
    seed = seed + 11;
    if (due < last_due) due = last_due;
    last_due = due;
    p = '{report: r, due: due};
    reports.push_back(p);
  endfunction

  function automatic void take_beat(input mrg_beat_t beat);
    int source;
    source = int'(beat.source);
    if (source >= SOURCES) begin
      error($sformatf("beat from source %0d", source));
      return;
    end
    if (beat.source == 3'(DEFERRED)) begin
      deferred_beats++;
      credits_out++;
      if (credits_out > int'(hfh_arb_pkg::DEFERRED_CREDITS)) begin
        error($sformatf("%0d deferred beats outstanding", credits_out));
      end
      credit_delay.push_back(1 + ($urandom(seed) % 6));
      seed = seed + 1;
    end
    if (beat.first && beat.desc.token) begin
      take_token(beat);
      return;
    end
    if (beat.first) begin
      if (contexts[source].open) begin
        error($sformatf("source %0d opens a packet inside another", source));
      end
      contexts[source].open      = 1;
      contexts[source].channel   = int'(beat.desc.channel);
      contexts[source].origin    = beat.desc.origin;
      contexts[source].epoch     = beat.desc.epoch;
      contexts[source].first     = longint'(beat.desc.first_seq);
      contexts[source].seq       = longint'(beat.desc.first_seq);
      contexts[source].count     = int'(beat.desc.count);
      contexts[source].skip      = int'(beat.desc.skip);
      contexts[source].left      = int'(beat.desc.count);
      contexts[source].bad       = 0;
      contexts[source].delivered = 0;
      contexts[source].corrupt   = (longint'(beat.desc.first_seq) >= CORRUPT_SEQ);
      contexts[source].bytes.delete();
      if (beat.desc.count == '0) begin
        error($sformatf(
              "channel %0d packet at %0d with a count of 0 in the stream",
              beat.desc.channel,
              beat.desc.first_seq
              ));
      end
    end else if (!contexts[source].open) begin
      error($sformatf("source %0d sends a beat outside a packet", source));
      return;
    end else if (beat.lead != '0) begin
      error($sformatf(
            "source %0d lead %0d on a beat that does not open its packet", source, beat.lead));
    end
    if (beat.bytes < 5'(beat.lead) || beat.bytes > 5'd16 ||
        (beat.bytes == 5'(beat.lead) && !(beat.first && beat.last))) begin
      error($sformatf("source %0d beat with lead %0d and bytes %0d", source, beat.lead, beat.bytes
            ));
    end

    // A beat with the abort mark is not framed
    if (!(beat.last && beat.aborted)) begin
      for (int i = int'(beat.lead); i < int'(beat.bytes); i++) begin
        contexts[source].bytes.push_back(beat.data[8*i+:8]);
      end
      frame_messages(source);
    end
    if (beat.last) begin
      if (beat.aborted || contexts[source].left != 0 || contexts[source].bad) begin
        report(source, beat.aborted);
      end
      contexts[source].open = 0;
    end
  endfunction

  function automatic bit holding();
    return report_hold != 0 && reports.size() != 0;
  endfunction

  // One clocked process with registered outputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrg_ready       <= 1'b0;
      abort_valid     <= 1'b0;
      abort           <= '0;
      deferred_credit <= 1'b0;
      reset_model();
    end else begin
      cycle = cycle + 1;
      if (mrg_valid && mrg_ready) begin
        take_beat(mrg);
      end
      mrg_ready <= ($urandom(seed) % 100) < ready_percent && !holding();
      seed = seed + 7;

      if (abort_valid && abort_ready) begin
        void'(reports.pop_front());
      end
      if (reports.size() > 0 && reports[0].due <= cycle) begin
        abort_valid <= 1'b1;
        abort       <= reports[0].report;
      end else begin
        abort_valid <= 1'b0;
      end

      deferred_credit <= 1'b0;
      foreach (credit_delay[i]) begin
        credit_delay[i]--;
      end
      if (credit_delay.size() > 0 && credit_delay[0] <= 0) begin
        void'(credit_delay.pop_front());
        deferred_credit <= 1'b1;
        credits_back++;
        credits_out--;
      end
    end
  end

  function automatic bit idle();
    bit open;
    open = 0;
    for (int i = 0; i < SOURCES; i++) begin
      open |= contexts[i].open;
    end
    return !open && reports.size() == 0 && credit_delay.size() == 0 && !abort_valid;
  endfunction

endmodule
