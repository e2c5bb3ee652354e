// Stimulus, message contents and the sequence ledger of the arbitration testbench.
package arb_tb_pkg;

  import hfh_pkg::*;
  import hfh_arb_pkg::head_t;
  import hfh_arb_pkg::decision_t;
  import hfh_arb_pkg::page_t;
  import hfh_arb_pkg::end_req_t;

  localparam int unsigned CHANNELS = 64;

  // Configuration the testbench has given each channel, read by the models
  chan_cfg_t chan_cfg[CHANNELS];
  int template_kind[CHANNELS];
  localparam longint unsigned SESSION_BASE = 64'h5345_5353_0000_0100;

  // TEMPLATES
  // 0: big-endian, 8-byte session, 2-byte length prefix. 1: little-endian, 4-byte session, a
  // type byte ahead of a 1-byte length. 2: fixed 24-byte messages, no session field.

  function automatic template_t make_template(input int kind);
    template_t t;
    t = '0;
    case (kind)
      0: begin
        t.header_bytes   = 8'd20;
        t.session        = '{offset: 8'd0, bytes: 4'd8};
        t.seq            = '{offset: 8'd8, bytes: 4'd8};
        t.count          = '{offset: 8'd16, bytes: 4'd2};
        t.msg_len        = '{offset: 8'd0, bytes: 4'd2};
        t.msg_len_adjust = 8'd2;
      end
      1: begin
        t.little_endian  = 1'b1;
        t.header_bytes   = 8'd16;
        t.seq            = '{offset: 8'd0, bytes: 4'd8};
        t.count          = '{offset: 8'd8, bytes: 4'd2};
        t.session        = '{offset: 8'd10, bytes: 4'd4};
        t.msg_len        = '{offset: 8'd1, bytes: 4'd1};
        t.msg_len_adjust = 8'd2;
      end
      default: begin
        t.header_bytes   = 8'd12;
        t.seq            = '{offset: 8'd0, bytes: 4'd8};
        t.count          = '{offset: 8'd8, bytes: 4'd2};
        t.msg_len        = '{offset: 8'd0, bytes: 4'd0};
        t.msg_len_adjust = 8'd24;
      end
    endcase
    return t;
  endfunction

  // Session value as it appears on the wire for a session number
  function automatic longint unsigned session_value(input int kind, input int number);
    case (kind)
      0: return SESSION_BASE + longint'(number);
      1: return longint'(32'h5300_0000 + number);
      default: return 0;
    endcase
  endfunction

  function automatic int session_number(input int kind, input longint unsigned value);
    case (kind)
      0: return int'(value - SESSION_BASE);
      1: return int'(value - 32'h5300_0000);
      default: return 0;
    endcase
  endfunction

  function automatic logic [7:0] mix(input int channel, input int session, input longint seq,
                                     input int index);
    logic [31:0] h;
    h = 32'h9E37_79B9 * (channel + 1) ^ (session * 32'h85EB_CA6B) ^ 32'(seq) ^ 32'(seq >> 32);
    h = h ^ (h >> 15) ^ (32'(index) * 32'hC2B2_AE35);
    h = h * 32'h2741_DC3B;
    return h[23:16];
  endfunction

  // MESSAGE LENGTHS
  function automatic int message_length(input int kind, input int channel, input int session,
                                        input longint seq, input int length_lo,
                                        input int length_hi);
    int span;
    if (kind == 2) begin
      return 24;
    end
    // A message holds its length field and the 8-byte sequence at least
    if (length_lo < 10) begin
      length_lo = 10;
    end
    span = length_hi - length_lo + 1;
    if (span <= 1) begin
      return length_lo;
    end
    return length_lo + (int'(mix(channel, session, seq, 999)) % span);
  endfunction

  typedef byte unsigned bytes_t[$];

  function automatic bytes_t be_bytes(input longint unsigned value, input int width);
    bytes_t b;
    for (int i = width - 1; i >= 0; i--) begin
      b.push_back(byte'(value >> (8 * i)));
    end
    return b;
  endfunction

  function automatic bytes_t le_bytes(input longint unsigned value, input int width);
    bytes_t b;
    for (int i = 0; i < width; i++) begin
      b.push_back(byte'(value >> (8 * i)));
    end
    return b;
  endfunction

  // Message bytes of one sequence
  function automatic bytes_t message_bytes(input int kind, input int channel, input int session,
                                           input longint seq, input int length);
    bytes_t b;
    case (kind)
      0: b = {be_bytes(longint'(length - 2), 2), be_bytes(seq, 8)};
      1: b = {8'h51, byte'(length - 2), le_bytes(seq, 8)};
      default: b = be_bytes(seq, 8);
    endcase
    while (b.size() < length) begin
      b.push_back(mix(channel, session, seq, b.size()));
    end
    return b;
  endfunction

  // UDP payload of a packet [s, s + count)
  function automatic bytes_t packet_bytes(
      input int kind, input int channel, input int session, input longint s, input int count,
      input longint unsigned session_field, input int length_lo, input int length_hi);
    bytes_t b;
    case (kind)
      0:
      b = {
        be_bytes(session_field, 8), be_bytes(s, 8), be_bytes(longint'(count), 2), be_bytes(0, 2)
      };
      1:
      b = {
        le_bytes(s, 8), le_bytes(longint'(count), 2), le_bytes(session_field, 4), le_bytes(0, 2)
      };
      default: b = {be_bytes(s, 8), be_bytes(longint'(count), 2), be_bytes(0, 2)};
    endcase
    for (int i = 0; i < count; i++) begin
      b = {
        b,
        message_bytes(
            kind,
            channel,
            session,
            s + i,
            message_length(
                kind, channel, session, s + i, length_lo, length_hi)
        )
      };
    end
    return b;
  endfunction

  // Session whose bytes a message carries: the expected one first, then every session a test
  // uses, -1 standing for a corrupt session field. Returns -2 when none matches.
  function automatic int message_session(input int kind, input int channel, input longint seq,
                                         input bytes_t msg, input int expected);
    if (message_bytes(kind, channel, expected, seq, msg.size()) == msg) begin
      return expected;
    end
    for (int session = -1; session < 8; session++) begin
      if (session != expected && message_bytes(
              kind, channel, session, seq, msg.size()
          ) == msg) begin
        return session;
      end
    end
    return -2;
  endfunction

  // PORT PROBES
  // Handshakes seen at each payload port's engine side, written by the probe bound into the port
  // and stamped with the testbench cycle.
  typedef struct {
    int     port;
    longint cycle;
    int     waited;  // cycles the header was offered before the engine took it
    head_t  head;
  } head_rec_t;

  typedef struct {
    int        port;
    longint    cycle;
    decision_t decision;
    page_t     page;      // first page of a store
  } decision_rec_t;

  typedef struct {
    int       port;
    longint   cycle;
    end_req_t req;
  } end_rec_t;

  // Tokens in the merged stream, in order
  typedef struct {
    int     channel;
    token_e kind;
    longint first;
  } token_rec_t;

  token_rec_t token_log[$];
  longint now_cycle;
  head_rec_t head_log[$];
  decision_rec_t decision_log[$];
  end_rec_t end_log[$];
  int probes_bound;

  function automatic void clear_probes();
    head_log.delete();
    decision_log.delete();
    end_log.delete();
    token_log.delete();
  endfunction

  // Cycle in which the engine took a header of a port and channel, the n-th one with that first
  // sequence, or -1
  function automatic longint head_taken(input int port, input int channel, input longint first,
                                        input int n = 0);
    foreach (head_log[i]) begin
      if (head_log[i].port == port && int'(head_log[i].head.channel) == channel &&
          longint'(head_log[i].head.first) == first) begin
        if (n == 0) return head_log[i].cycle;
        n--;
      end
    end
    return -1;
  endfunction

  // FRAMES
  class Frame;
    int           channel;
    bit           line;
    int           session;  // session number, or -1 for a corrupt field
    longint       s;
    int           count;
    bit           aborted;  // FCS error on the last beat
    int           cut_bytes;  // bytes that reach the block before the abort, 0 for all
    int           gap;  // idle core cycles before the frame
    byte unsigned payload                                                              [$];
  endclass

  // LEDGER
  // Every sequence of every session is delivered at most once, in order, and every one that is
  // not delivered lies in exactly one declared range. Sent and declared sequences are kept as
  // ranges, because a declaration can cover 2^31 sequences.
  typedef struct {
    int     session;
    longint lo;
    longint hi;
  } range_t;

  // Sequences at or above this are those of a corrupted header and stay out of the ledger
  localparam longint CORRUPT_SEQ = 64'h0000_0080_0000_0000;

  class Ledger;
    int unsigned delivered         [CHANNELS][longint];
    range_t      declared          [CHANNELS]          [$];
    range_t      sent              [CHANNELS]          [$];
    longint      last_key          [CHANNELS];
    int          errors;
    int          delivered_total;
    longint      declared_total;
    int          corrupt_delivered;

    function new();
      clear();
    endfunction

    function void clear();
      for (int c = 0; c < CHANNELS; c++) begin
        delivered[c].delete();
        declared[c].delete();
        sent[c].delete();
        last_key[c] = -1;
      end
      errors = 0;
      delivered_total = 0;
      declared_total = 0;
      corrupt_delivered = 0;
    endfunction

    static function longint key(input int session, input longint seq);
      return (longint'(session) << 40) + seq;
    endfunction

    function void note_sent(input int channel, input int session, input longint lo,
                            input longint hi);
      sent[channel].push_back('{session: session, lo: lo, hi: hi});
    endfunction

    function bit has_delivered(input int channel, input int session, input longint seq);
      return delivered[channel].exists(key(session, seq));
    endfunction

    function bit was_sent(input int channel, input int session, input longint seq);
      foreach (sent[channel][i]) begin
        if (sent[channel][i].session == session && sent[channel][i].lo <= seq &&
            seq < sent[channel][i].hi) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // A session token lets the next session start at any sequence
    function void restart(input int channel);
      last_key[channel] = -1;
    endfunction

    function void deliver(input int channel, input int session, input longint seq);
      longint k;
      if (seq >= CORRUPT_SEQ || seq < 0) begin
        corrupt_delivered++;
        return;
      end
      k = key(session, seq);
      if (k <= last_key[channel]) begin
        $display(
            "LEDGER ERROR: channel %0d session %0d seq %0d delivered out of order (after key %0h)",
            channel, session, seq, last_key[channel]);
        errors++;
      end
      last_key[channel] = k;
      if (delivered[channel].exists(k)) begin
        $display("LEDGER ERROR: channel %0d session %0d seq %0d delivered twice", channel, session,
                 seq);
        errors++;
        delivered[channel][k]++;
      end else begin
        delivered[channel][k] = 1;
      end
      delivered_total++;
    endfunction

    function void declare_range(input int channel, input int session, input longint lo,
                                input longint hi);
      if (hi <= lo) begin
        return;
      end
      declared[channel].push_back('{session: session, lo: lo, hi: hi});
      declared_total += hi - lo;
    endfunction

    function int declared_cover(input int channel, input int session, input longint seq);
      int n;
      n = 0;
      foreach (declared[channel][i]) begin
        if (declared[channel][i].session == session && declared[channel][i].lo <= seq &&
            seq < declared[channel][i].hi) begin
          n++;
        end
      end
      return n;
    endfunction

    function bit is_sent(input int channel, input int session, input longint seq);
      foreach (sent[channel][i]) begin
        if (sent[channel][i].session == session && sent[channel][i].lo <= seq &&
            seq < sent[channel][i].hi) begin
          return 1;
        end
      end
      return 0;
    endfunction

    // Accounting of a session starts at the lowest sequence the block delivered or declared in it
    function int check(input int channel, input bit quiet);
      int failures;
      int sessions [int];
      failures = 0;
      foreach (declared[channel][i]) begin
        for (int j = i + 1; j < declared[channel].size(); j++) begin
          if (declared[channel][i].session == declared[channel][j].session &&
              declared[channel][i].lo < declared[channel][j].hi &&
              declared[channel][j].lo < declared[channel][i].hi) begin
            if (!quiet) begin
              $display("LEDGER ERROR: channel %0d session %0d declared [%0d, %0d) and [%0d, %0d)",
                       channel, declared[channel][i].session, declared[channel][i].lo,
                       declared[channel][i].hi, declared[channel][j].lo, declared[channel][j].hi);
            end
            failures++;
          end
        end
      end
      foreach (sent[channel][i]) sessions[sent[channel][i].session] = 1;
      foreach (sessions[session]) begin
        longint lo;
        bit     found;
        found = 0;
        lo    = 0;
        foreach (delivered[channel][k]) begin
          if ((k >> 40) == session && (!found || (k & 40'hFF_FFFF_FFFF) < lo)) begin
            lo = k & 40'hFF_FFFF_FFFF;
            found = 1;
          end
        end
        foreach (declared[channel][i]) begin
          if (declared[channel][i].session == session && (!found || declared[channel][i].lo < lo))
          begin
            lo = declared[channel][i].lo;
            found = 1;
          end
        end
        if (!found) begin
          continue;
        end
        foreach (sent[channel][i]) begin
          longint from;
          if (sent[channel][i].session != session) continue;
          from = (sent[channel][i].lo > lo) ? sent[channel][i].lo : lo;
          for (longint seq = from; seq < sent[channel][i].hi; seq++) begin
            int d;
            int g;
            bit earlier;
            // A sequence inside an earlier sent range of the session was counted there
            earlier = 0;
            for (int j = 0; j < i; j++) begin
              if (sent[channel][j].session == session && sent[channel][j].lo <= seq &&
                  seq < sent[channel][j].hi) begin
                earlier = 1;
              end
            end
            if (earlier) continue;
            d = delivered[channel].exists(key(session, seq)) ?
                delivered[channel][key(session, seq)] : 0;
            g = declared_cover(channel, session, seq);
            if (d + g != 1) begin
              if (failures < 8 && !quiet) begin
                $display("LEDGER ERROR: channel %0d session %0d seq %0d delivered %0d declared %0d",
                         channel, session, seq, d, g);
              end
              failures++;
            end
          end
        end
      end
      foreach (delivered[channel][k]) begin
        if (!is_sent(channel, int'(k >> 40), k & 40'hFF_FFFF_FFFF)) begin
          if (!quiet) begin
            $display("LEDGER ERROR: channel %0d delivered a sequence never sent (key %0h)",
                     channel, k);
          end
          failures++;
        end
      end
      errors += failures;
      return failures;
    endfunction
  endclass

  Ledger ledger;

endpackage
