// Downstream model: frames the merged stream by template, reports aborts and returns credits.
module arb_split_model (
    input logic clk,
    input logic rst_n,

    input  logic               mrg_valid,
    output logic               mrg_ready,
    input  hfh_pkg::mrg_beat_t mrg,

    output logic                abort_valid,
    input  logic                abort_ready,
    output hfh_pkg::abort_rpt_t abort,

    output logic deferred_credit,

    input int template_kind[64]
);

  import hfh_pkg::*;
  import arb_tb_pkg::*;

  typedef struct {
    bit           open;
    int           channel;
    origin_e      origin;
    bit           epoch;
    longint       first;
    longint       seq;
    int           skip;
    int           left;
    bit           bad;
    bit           delivered;
    byte unsigned bytes[$];
  } context_t;

  context_t contexts[5];
  abort_rpt_t reports[$];
  int credit_delay[$];
  int ready_percent;
  int unsigned seed;
  int session_of[64];  // session number of the messages now arriving, per channel
  bit started[64];
  int tokens[64][token_e];
  int messages;
  int replayed;
  int deferred_beats;
  int credits_back;
  int errors;
  int replay_seen[64][longint];
  // Token order check: each declared range's token sits between the messages around it
  longint last_live[64];
  longint token_lo[64][$];

  initial begin
    ready_percent  = 100;
    seed           = 32'h5EED_0001;
    errors         = 0;
    messages       = 0;
    replayed       = 0;
    deferred_beats = 0;
    credits_back   = 0;
    for (int c = 0; c < 64; c++) begin
      session_of[c] = 0;
      started[c]    = 0;
      last_live[c]  = -1;
    end
  end

  function automatic void reset_model();
    for (int i = 0; i < 5; i++) begin
      contexts[i].open = 0;
      contexts[i].bytes.delete();
    end
    reports.delete();
    credit_delay.delete();
    for (int c = 0; c < 64; c++) begin
      session_of[c] = 0;
      started[c]    = 0;
      last_live[c]  = -1;
      token_lo[c].delete();
      replay_seen[c].delete();
    end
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

  // Length of the message at the head of the buffer, 0 when not yet known, -1 when malformed
  function automatic int head_length(input int kind, input byte unsigned b[$]);
    int length;
    case (kind)
      0: begin
        if (b.size() < 2) return 0;
        length = int'(read_be(b, 0, 2)) + 2;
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
    context_t     x;
    byte unsigned msg         [$];
    byte unsigned expect_bytes[$];
    longint       seq;
    int           session;
    int           kind;
    x    = contexts[source];
    kind = template_kind[x.channel];
    for (int i = 0; i < length; i++) begin
      msg.push_back(x.bytes.pop_front());
    end
    contexts[source].bytes = x.bytes;
    // Messages before the first admitted one are framed and dropped
    if (x.skip > 0) begin
      contexts[source].skip = x.skip - 1;
      return;
    end
    case (kind)
      0: seq = read_be(msg, 2, 8);
      1: seq = read_le(msg, 2, 8);
      default: seq = read_be(msg, 0, 8);
    endcase
    if (seq != x.seq) begin
      $display("SPLIT ERROR: channel %0d source %0d message carries seq %0d, expected %0d",
               x.channel, source, seq, x.seq);
      errors++;
    end
    // The bytes must be those of the session the token order says is current
    session = session_of[x.channel];
    expect_bytes = message_bytes(kind, x.channel, session, x.seq, msg.size());
    if (expect_bytes != msg) begin
      $display("SPLIT ERROR: channel %0d seq %0d message bytes are not those of session %0d",
               x.channel, x.seq, session);
      errors++;
    end
    if (x.origin == ORIGIN_REPLAY) begin
      replayed++;
      if (replay_seen[x.channel].exists(x.seq)) begin
        $display("SPLIT ERROR: channel %0d seq %0d replayed twice", x.channel, x.seq);
        errors++;
      end
      replay_seen[x.channel][x.seq] = 1;
    end else begin
      ledger.deliver(x.channel, session, x.seq);
      last_live[x.channel] = x.seq;
      messages++;
    end
    contexts[source].seq       = x.seq + 1;
    contexts[source].left      = x.left - 1;
    contexts[source].delivered = 1;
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

  function automatic void take_beat(input mrg_beat_t beat);
    int source;
    source = int'(beat.source);
    if (beat.source == 3'(4)) begin
      deferred_beats++;
      credit_delay.push_back(1 + ($urandom(seed) % 6));
      seed = seed + 1;
    end
    if (beat.first && beat.desc.token) begin
      tokens[beat.desc.channel][beat.desc.token_kind]++;
      if (beat.desc.token_kind == TOKEN_SESSION) begin
        if (started[beat.desc.channel]) begin
          session_of[beat.desc.channel]++;
        end
        started[beat.desc.channel]   = 1;
        last_live[beat.desc.channel] = -1;
      end
      if (beat.desc.token_kind == TOKEN_GAP || beat.desc.token_kind == TOKEN_ABORT) begin
        if (last_live[beat.desc.channel] >= longint'(beat.desc.first_seq)) begin
          $display("SPLIT ERROR: channel %0d token at %0d follows message %0d", beat.desc.channel,
                   beat.desc.first_seq, last_live[beat.desc.channel]);
          errors++;
        end
        token_lo[beat.desc.channel].push_back(longint'(beat.desc.first_seq));
      end
      return;
    end
    // A first session starts from a packet, with no token ahead of it
    if (beat.first) begin
      started[beat.desc.channel] = 1;
      if (contexts[source].open) begin
        $display("SPLIT ERROR: source %0d opens a packet inside another", source);
        errors++;
      end
      contexts[source].open      = 1;
      contexts[source].channel   = int'(beat.desc.channel);
      contexts[source].origin    = beat.desc.origin;
      contexts[source].epoch     = beat.desc.epoch;
      contexts[source].first     = longint'(beat.desc.first_seq);
      contexts[source].seq       = longint'(beat.desc.first_seq);
      contexts[source].skip      = int'(beat.desc.skip);
      contexts[source].left      = int'(beat.desc.count);
      contexts[source].bad       = 0;
      contexts[source].delivered = 0;
      contexts[source].bytes.delete();
    end else if (!contexts[source].open) begin
      $display("SPLIT ERROR: source %0d sends a beat outside a packet", source);
      errors++;
      return;
    end
    // The aborted beat itself is never framed
    if (!(beat.last && beat.aborted)) begin
      if (beat.lead != '0 && !beat.first) begin
        $display("SPLIT ERROR: source %0d lead %0d on a beat that does not open its packet", source,
                 beat.lead);
        errors++;
      end
      for (int i = int'(beat.lead); i < int'(beat.bytes); i++) begin
        contexts[source].bytes.push_back(beat.data[8*i+:8]);
      end
      frame_messages(source);
    end
    // A replayed packet comes whole, so bytes after its admitted messages are dropped
    if (beat.last) begin
      if (beat.aborted || contexts[source].left != 0 || contexts[source].bad) begin
        abort_rpt_t r;
        r               = '0;
        r.channel       = chan_t'(contexts[source].channel);
        r.first_missing = seq_t'(contexts[source].seq);
        r.packet_end    = seq_t'(contexts[source].first) + seq_t'(beat.desc.count);
        r.packet_end    = seq_t'(contexts[source].seq + contexts[source].left);
        r.delivered_any = contexts[source].delivered;
        r.malformed     = !beat.aborted;
        reports.push_back(r);
      end else if (contexts[source].bytes.size() != 0 &&
                   contexts[source].origin != ORIGIN_REPLAY) begin
        $display("SPLIT ERROR: source %0d channel %0d packet ends with %0d stray bytes", source,
                 contexts[source].channel, contexts[source].bytes.size());
        errors++;
      end
      contexts[source].open = 0;
    end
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
      if (mrg_valid && mrg_ready) begin
        take_beat(mrg);
      end
      mrg_ready <= ($urandom(seed) % 100) < ready_percent;
      seed = seed + 7;

      if (abort_valid && abort_ready) begin
        void'(reports.pop_front());
      end
      if (reports.size() > 0) begin
        abort_valid <= 1'b1;
        abort       <= reports[0];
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
      end
    end
  end

  function automatic bit idle();
    bit open;
    open = 0;
    for (int i = 0; i < 5; i++) begin
      open |= contexts[i].open;
    end
    return !open && reports.size() == 0 && credit_delay.size() == 0 && !abort_valid;
  endfunction

endmodule
