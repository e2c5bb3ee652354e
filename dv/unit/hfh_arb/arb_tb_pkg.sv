// Stimulus, message contents and the sequence ledger of the arbitration testbench.
package arb_tb_pkg;

  import hfh_pkg::*;

  localparam int unsigned CHANNELS = 64;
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
  // not delivered lies in exactly one declared range.
  class Ledger;
    int unsigned delivered       [CHANNELS][longint];
    int unsigned declared        [CHANNELS][longint];
    longint      last_key        [CHANNELS];
    longint      sent_lo         [CHANNELS][int];  // session number: lowest sequence sent
    longint      sent_hi         [CHANNELS][int];  // session number: end of what was sent
    int          errors;
    int          delivered_total;
    int          declared_total;

    function new();
      clear();
    endfunction

    function void clear();
      for (int c = 0; c < CHANNELS; c++) begin
        delivered[c].delete();
        declared[c].delete();
        sent_lo[c].delete();
        sent_hi[c].delete();
        last_key[c] = -1;
      end
      errors = 0;
      delivered_total = 0;
      declared_total = 0;
    endfunction

    static function longint key(input int session, input longint seq);
      return (longint'(session) << 40) + seq;
    endfunction

    function void note_sent(input int channel, input int session, input longint lo,
                            input longint hi);
      if (!sent_lo[channel].exists(session) || lo < sent_lo[channel][session]) begin
        sent_lo[channel][session] = lo;
      end
      if (!sent_hi[channel].exists(session) || hi > sent_hi[channel][session]) begin
        sent_hi[channel][session] = hi;
      end
    endfunction

    function void deliver(input int channel, input int session, input longint seq);
      longint k;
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
      for (longint seq = lo; seq < hi; seq++) begin
        longint k;
        k = key(session, seq);
        if (declared[channel].exists(k)) begin
          $display("LEDGER ERROR: channel %0d session %0d seq %0d declared twice", channel,
                   session, seq);
          errors++;
          declared[channel][k]++;
        end else begin
          declared[channel][k] = 1;
        end
        declared_total++;
      end
    endfunction

    // Accounting of a session starts at the lowest sequence the block delivered or declared in it
    function int check(input int channel, input bit quiet);
      int failures;
      failures = 0;
      foreach (sent_hi[channel][session]) begin
        longint lo;
        longint hi;
        bit     found;
        hi    = sent_hi[channel][session];
        lo    = hi;
        found = 0;
        foreach (delivered[channel][k]) begin
          if ((k >> 40) == session && (k & 40'hFF_FFFF_FFFF) < lo) begin
            lo = k & 40'hFF_FFFF_FFFF;
            found = 1;
          end
        end
        foreach (declared[channel][k]) begin
          if ((k >> 40) == session && (k & 40'hFF_FFFF_FFFF) < lo) begin
            lo = k & 40'hFF_FFFF_FFFF;
            found = 1;
          end
        end
        if (!found) begin
          continue;
        end
        for (longint seq = lo; seq < hi; seq++) begin
          longint k;
          int d;
          int g;
          k = key(session, seq);
          d = delivered[channel].exists(k) ? delivered[channel][k] : 0;
          g = declared[channel].exists(k) ? declared[channel][k] : 0;
          if (d + g != 1) begin
            if (failures < 8 && !quiet) begin
              $display("LEDGER ERROR: channel %0d session %0d seq %0d delivered %0d declared %0d",
                       channel, session, seq, d, g);
            end
            failures++;
          end
        end
      end
      foreach (delivered[channel][k]) begin
        int session;
        session = int'(k >> 40);
        if (!sent_hi[channel].exists(
                session
            ) || (k & 40'hFF_FFFF_FFFF) >= sent_hi[channel][session]) begin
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
