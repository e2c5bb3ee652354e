package tb_top_pkg;

  // CLOCKS
  // Core rising edges fall on odd picoseconds and receive edges on even ones, so they never meet.

  localparam int unsigned CORE_HALF_PS = 833;
  localparam int unsigned RX_HALF_PS = 1280;
  localparam int unsigned RX_PERIOD_PS = 2 * RX_HALF_PS;

  // LIMITS

  localparam int unsigned PCAP_BYTES_MAX = 8 * 1024 * 1024;
  localparam int unsigned MAX_CASE_CHANNELS = 64;
  localparam int unsigned MAX_CASE_TEMPLATES = 8;

  // CASE CONFIGURATION

  typedef struct {
    bit used;
    int number;
    bit little;
    int header;
    int seq_offset;
    int seq_bytes;
    int count_offset;
    int count_bytes;
    int session_offset;
    int session_bytes;
    int length_offset;
    int length_bytes;
    int length_adjust;
    int type_offset;
    int key_offset;
    int key_bytes;
    int side_offset;
    int bid_code;
    int bid_price_offset;
    int bid_price_bytes;
    int bid_size_offset;
    int bid_size_bytes;
    int ask_price_offset;
    int ask_price_bytes;
    int ask_size_offset;
    int ask_size_bytes;
    int halt_offset;
    int halt_bytes;
    int scale;
  } layout_t;

  typedef struct {
    bit used;
    bit enable;
    int mode;
    int template_id;
    int venue;
    bit ticker;
    bit replay;
    bit every;
    int window;
    int cap;
    longint timeout;
    bit [31:0] address[2];
    int udp_port[2];
  } channel_info_t;

  // FRAMES

  class tb_frame;
    int port;
    int index;
    longint time_ns;
    byte unsigned data[];
    bit hold;
    string mark_labels[$];
    int mark_values[$];

    // Error injection: the frame ends at cut_beat with tuser set
    int cut_beat = -1;

    // Filled in by the MAC model
    bit started;
    bit finished;
    bit reset_cut;  // a receive reset ended the frame early
    int beats_sent;
    longint beat_cycle[];  // core cycle of each accepted beat

    // Filled in by the header parse
    bit parsed;
    bit udp_ok;
    bit [31:0] address;
    int udp_port;
    int payload_offset;
    int payload_bytes;
    int channel = -1;
    int line;
    longint unsigned session;
    longint unsigned seq;
    int count;
    bit malformed;
    int message_offset[$];
    int message_bytes[$];

    function int beats();
      return (data.size() + 7) / 8;
    endfunction

    function int last_beat();
      return (cut_beat >= 0 && cut_beat < beats()) ? cut_beat : beats() - 1;
    endfunction

    function bit has_mark(string label, output int value);
      foreach (mark_labels[i]) begin
        if (mark_labels[i] == label) begin
          value = mark_values[i];
          return 1;
        end
      end
      return 0;
    endfunction
  endclass

  localparam int ARCHIVE = 4;  // frame list of packets that no port sends

  tb_frame port_frames[ARCHIVE+1][$];

  // MESSAGES AND BOOK OPERATIONS

  typedef enum int {
    OP_LIVE,
    OP_REPLAY,
    OP_FLIP,    // token that flipped the epoch, or the flip at the end of a merged pass
    OP_MERGE,
    OP_REUSE
  } op_kind_e;

  typedef struct {
    logic [319:0] data;
    longint       valid_cycle;   // first cycle the beat was offered
    longint       accept_cycle;
  } stream_beat_t;

  class tb_message;
    int channel;
    int session_index;
    longint unsigned session;
    longint unsigned seq;
    byte unsigned raw[];
    int code;
    int action;
    bit ask_side;
    bit halted;
    longint unsigned key;
    int instrument = -1;
    int venue;
    longint unsigned bid_price;
    longint unsigned bid_size;
    longint unsigned ask_price;
    longint unsigned ask_size;
    bit overflow;
    bit effect;
    bit every = 1;  // output mode of its channel when its frame was sent

    // Deliveries in the era being checked
    bit offered;  // in a frame of an admitted line that reached the block
    longint ingress = -1;  // earliest cycle its last word was taken from a whole frame
    longint frame_starts[$];  // first beat cycle of every frame that delivered it
    bit first_in_packet;
    int live_records;
    int replay_records;
    int live_record = -1;  // index of the record that applied it live
    longint replay_cycle = -1;  // first beat of the earliest replay packet that carried it
    longint unsigned replay_stamp;
    longint replay_cycles[$];  // every replay packet that delivered it
    longint unsigned replay_stamps[$];
    longint latest_before = -1;  // latest ingress of an earlier sequence of its session
    longint ingress_header = -1;  // header word of the frame that gave the ingress
    longint first_header = -1;  // earliest header word of any frame covering it
    bit decided_owed;  // its packet was decided while an earlier sequence was owed
  endclass

  class tb_op;
    op_kind_e kind;
    int channel;
    tb_message message;
    int position_min;  // first record index that can reflect the operation
    int position_max;  // first record index that must reflect it
    int generation;  // replay: generation of its gap record
    int before_seq = -1;  // token: live operations at or past this sequence follow it
    int after_seq = -1;  // token: live operations below this sequence precede it
    int session_index;
    int old_session_index = -1;  // session token: the session it ends
    int old_end = -1;  // session token: live operations of the old session below it precede it
    tb_op pass_flip;  // end-of-pass flip: the flip that started the pass
    function bit exact();
      return position_min == position_max;
    endfunction
  endclass

  typedef struct {
    longint unsigned price;
    longint unsigned size;
    bit              stale;
    int              generation;
    bit              replayed;
  } side_model_t;

  localparam int ENTRY_WRITERS = 4;  // channels whose epoch state travels with an entry

  typedef struct {
    side_model_t bid;
    side_model_t ask;
    bit          halted;
    int          channel;
    int          writers;
    int          writer_channel[ENTRY_WRITERS];
    int          writer_generation[ENTRY_WRITERS];
    bit          writer_merge[ENTRY_WRITERS];
    bit          valid;                             // every operation of the candidate was legal
    tb_message   trigger;
  } entry_model_t;

  // SHARED TIME BASE

  longint core_cycle;  // index of the next core clock edge

  // Nanosecond time of the PTP model at a core cycle
  function automatic longint unsigned ptp_at(longint cycle);
    return 64'd1_000_000 + longint'((cycle * 5) / 3);
  endfunction

  // BYTE FIELDS

  function automatic longint unsigned field_value(const ref byte unsigned data[], input int base,
                                                  input int offset, input int width,
                                                  input bit little);
    longint unsigned value = 0;
    for (int i = 0; i < width; i++) begin
      int index = little ? base + offset + width - 1 - i : base + offset + i;
      value = (value << 8) | longint'(data[index]);
    end
    return value;
  endfunction

  // Ethernet, optional VLAN, IPv4 and UDP, with the checks the header parser makes
  function automatic void parse_headers(tb_frame frame);
    int position = 12;
    int ether_type;
    int header_words;
    int total_length;
    int fragment;
    int udp_length;
    int sum = 0;
    frame.parsed = 1;
    frame.udp_ok = 0;
    if (frame.data.size() < 60) return;
    ether_type = int'(field_value(frame.data, 0, position, 2, 0));
    if (ether_type == 'h8100) begin
      position += 4;
      ether_type = int'(field_value(frame.data, 0, position, 2, 0));
    end
    position += 2;
    if (ether_type != 'h0800) return;
    if (frame.data[position][7:4] != 4) return;
    header_words = int'(frame.data[position][3:0]);
    if (header_words < 5 || position + 4 * header_words + 8 > frame.data.size()) return;
    for (int i = 0; i < 2 * header_words; i++) begin
      sum += int'(field_value(frame.data, position, 2 * i, 2, 0));
    end
    while (sum > 'hFFFF) sum = (sum & 'hFFFF) + (sum >> 16);
    if (sum != 'hFFFF) return;
    total_length = int'(field_value(frame.data, position, 2, 2, 0));
    fragment = int'(field_value(frame.data, position, 6, 2, 0));
    if ((fragment & 'h3FFF) != 0) return;
    if (frame.data[position+9] != 17) return;
    if (total_length > 1500 || total_length < 4 * header_words + 8) return;
    frame.address = 32'(field_value(frame.data, position, 16, 4, 0));
    position += 4 * header_words;
    frame.udp_port = int'(field_value(frame.data, position, 2, 2, 0));
    udp_length = int'(field_value(frame.data, position, 4, 2, 0));
    if (udp_length < 8 || udp_length > total_length - 4 * header_words) return;
    frame.payload_offset = position + 8;
    frame.payload_bytes  = udp_length - 8;
    // A frame that ends inside its payload is a malformed packet, not a header drop
    if (frame.payload_offset + frame.payload_bytes > frame.data.size())
      frame.payload_bytes = frame.data.size() - frame.payload_offset;
    frame.udp_ok = 1;
  endfunction

  // Full bytes of a message from its length field
  function automatic int message_length(const ref byte unsigned data[], input int base,
                                        input layout_t layout);
    return (int'(field_value(data, base, layout.length_offset, layout.length_bytes, layout.little))
            + layout.length_adjust) & 'hFFFF;
  endfunction

  // PCAP FILES

  logic [7:0] pcap_buffer[PCAP_BYTES_MAX];

  function automatic longint unsigned pcap_word(int position);
    return {
      pcap_buffer[position+3],
      pcap_buffer[position+2],
      pcap_buffer[position+1],
      pcap_buffer[position]
    };
  endfunction

  // Reads a little-endian pcap with nanosecond or microsecond stamps into the port's frame list
  function automatic int read_pcap(string path, int port);
    int descriptor;
    int size;
    int position;
    bit nano;
    descriptor = $fopen(path, "rb");
    if (descriptor == 0) return -1;
    void'($fseek(descriptor, 0, 2));
    size = $ftell(descriptor);
    void'($fseek(descriptor, 0, 0));
    if (size > PCAP_BYTES_MAX) begin
      $fclose(descriptor);
      return -2;
    end
    void'($fread(pcap_buffer, descriptor, 0, size));
    $fclose(descriptor);
    case (pcap_word(
        0
    ))
      'hA1B23C4D: nano = 1;
      'hA1B2C3D4: nano = 0;
      default: return -3;
    endcase
    position = 24;
    while (position + 16 <= size) begin
      tb_frame frame = new();
      longint unsigned seconds = pcap_word(position);
      longint unsigned fraction = pcap_word(position + 4);
      int length = int'(pcap_word(position + 8));
      frame.port = port;
      frame.index = port_frames[port].size();
      frame.time_ns = longint'(seconds * 1_000_000_000 + (nano ? fraction : fraction * 1000));
      frame.data = new[length];
      foreach (frame.data[i]) frame.data[i] = pcap_buffer[position+16+i];
      port_frames[port].push_back(frame);
      position += 16 + length;
    end
    return port_frames[port].size();
  endfunction

endpackage
