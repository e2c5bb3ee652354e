// Ethernet, VLAN, IPv4 and UDP header parser that realigns the UDP payload.
module hfh_hdr #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    parameter type beat_t = hfh_pkg::rx_beat_t,
    parameter type pay_t = hfh_pkg::pay_beat_t,
    parameter type info_t = hfh_pkg::pkt_info_t,
    parameter type lookup_req_t = hfh_pkg::chan_req_t,
    parameter type lookup_rsp_t = hfh_pkg::chan_rsp_t,
    parameter int unsigned PORT = 0,
    localparam int unsigned STAT_LANES = 2
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                beat_valid,
    output logic                                beat_ready,
    input  beat_t                               beat,
    output logic                                chan_req_valid,
    input  logic                                chan_req_ready,
    output lookup_req_t                         chan_req,
    input  logic                                chan_rsp_valid,
    input  lookup_rsp_t                         chan_rsp,
    output logic                                pay_valid,
    input  logic                                pay_ready,
    output pay_t                                pay,
    output info_t                               info,
    output hfh_pkg::stat_inc_t [STAT_LANES-1:0] stat_inc
);

  import hfh_pkg::*;

  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETHERTYPE_VLAN = 16'h8100;
  localparam logic [7:0] PROTOCOL_UDP = 8'd17;
  localparam int unsigned INDEX_W = 4;
  localparam int unsigned MAX_TOTAL = 1500;  // IPv4 total length
  localparam int unsigned LENGTH_W = 11;  // IPv4 and UDP payload bytes, at most 1,480
  localparam int unsigned STAT_PORT = PORT_STAT_BASE + 16 * PORT;

  typedef enum logic [1:0] {
    HEADER,
    PAYLOAD,
    PADDING,  // last payload beat held until the frame ends
    DISCARD
  } state_e;

  if (PORT >= CFG.ports) begin : g_bad_port
    $error("hfh_hdr: PORT must name a receive port");
  end

  function automatic logic [15:0] word_at(input logic [RX_DATA_W-1:0] data, input int unsigned at);
    return {data[8*at+:8], data[8*(at+1)+:8]};
  endfunction

  // INPUT STAGE
  // beat_ready is a register, raised only for a cycle in which the item register is sure to take
  // a beat. After a frame's last beat nothing more is taken until the frame has left the unit, so
  // a first beat always meets an empty unit and its stamp can go straight into info.
  logic                 beat_take;
  logic                 item_free;  // item register takes a new beat this cycle
  logic                 closing;  // last beat taken, frame not yet out of the unit
  logic                 closing_next;
  logic                 unit_empty_next;
  logic                 item_stall_next;

  // ITEM STAGE
  // One input beat, or a tail item that sends payload bytes left in the frame's last beat.
  logic                 item_valid;
  logic                 item_valid_next;
  logic [RX_DATA_W-1:0] item_data;
  logic [          3:0] item_bytes;
  logic                 item_last;
  logic                 item_aborted;
  logic                 item_tail;
  logic [        63:16] prev_data;  // bytes 2 to 7 of the previous beat
  logic [          3:0] prev_bytes;
  logic                 consume;
  logic                 load_tail;
  logic                 item_end;

  assign beat_take = beat_valid && beat_ready;
  assign item_free = !item_valid || (consume && !load_tail);
  assign item_end = item_last || item_tail;
  assign item_valid_next = load_tail || beat_take || (item_valid && !item_free);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_ready <= 1'b0;
      closing    <= 1'b0;
      item_valid <= 1'b0;
      item_tail  <= 1'b0;
    end else begin
      beat_ready <= !closing_next && !item_stall_next;
      closing    <= closing_next;
      item_valid <= item_valid_next;
      if (load_tail) begin
        item_tail <= 1'b1;
      end else if (item_free) begin
        item_tail <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (consume && !item_tail) begin
      prev_data  <= item_data[63:16];
      prev_bytes <= item_bytes;
    end
    if (load_tail) begin
      item_bytes   <= '0;
      item_last    <= 1'b0;
      item_aborted <= 1'b0;
    end else if (beat_take) begin
      item_data    <= beat.data;
      item_bytes   <= 4'($countones(beat.keep));
      item_last    <= beat.last;
      item_aborted <= beat.aborted;
    end
  end

  // FRAME STATE
  state_e                 state;
  logic   [  INDEX_W-1:0] beat_index;
  logic                   vlan;
  logic                   ip_known;
  logic   [          3:0] ihl;
  logic   [ LENGTH_W-1:0] udp_bytes;  // UDP payload bytes expected from the IPv4 length
  logic   [  INDEX_W-1:0] start_beat;  // beat holding the first payload byte
  logic                   shift6;  // payload starts at byte 6 of that beat, else byte 2
  logic   [ LENGTH_W-1:0] left;  // payload bytes not yet sent
  logic                   issued;
  logic                   waiting;
  logic                   answered;
  logic                   hit;
  logic                   checksum_done;
  logic                   checksum_ok;
  logic                   at_udp;  // item holds the UDP length
  logic                   at_payload_start;  // item follows the first payload byte

  // VIEW
  // One view serves the IPv4 header and the payload. Every header field is read from it only while
  // an item is parsed, and every payload beat is formed from it only afterwards.
  logic                   view_shift6;
  logic   [RX_DATA_W-1:0] view;

  assign view = view_shift6 ? {item_data[47:0], prev_data[63:48]} :
      {item_data[15:0], prev_data[63:16]};

  // HEADER FIELDS
  logic [ INDEX_W-1:0] ip_base;
  logic                ip_active;
  logic [ INDEX_W-1:0] ip_index;
  logic [ INDEX_W-1:0] header_last_index;
  logic                udp_item;
  logic [        15:0] outer_type;
  logic [        15:0] inner_type;
  logic [         3:0] version;
  logic [         3:0] ihl_new;
  logic [        15:0] total_length;
  logic                more_fragments;
  logic [        12:0] fragment_offset;
  logic [        16:0] ip_payload_new;
  logic [LENGTH_W-1:0] udp_bytes_new;
  logic [         4:0] payload_word;
  logic [        31:0] address_new;
  logic [        15:0] udp_port;
  logic [        15:0] udp_length;
  logic                bad_ip;

  assign ip_base = INDEX_W'(2) + INDEX_W'(vlan);
  assign ip_active = !item_tail && (beat_index >= ip_base);
  assign ip_index = beat_index - ip_base;
  assign header_last_index = INDEX_W'((ihl - 4'd1) >> 1);
  assign udp_item = at_udp && !item_tail;

  assign outer_type = word_at(item_data, 4);
  assign inner_type = word_at(item_data, 0);
  assign version = view[7:4];
  assign ihl_new = view[3:0];
  assign total_length = word_at(view, 2);
  assign more_fragments = view[53];
  assign fragment_offset = {view[52:48], view[63:56]};
  assign ip_payload_new = {1'b0, total_length} - {11'd0, ihl_new, 2'b00};
  assign udp_bytes_new = ip_payload_new[LENGTH_W-1:0] - LENGTH_W'(8);

  // The payload starts at byte 4 * payload_word + 2 of the frame, that is 42 bytes plus the tag
  // and the options, so it begins at byte 2 or 6 of a beat.
  assign payload_word = 5'd5 + 5'(vlan) + 5'(ihl_new);
  assign address_new = {word_at(view, 0), word_at(view, 2)};

  // UDP ports and length are taken from the raw beat because the realigned view of the IPv4
  // stream can complete one beat too late with a VLAN tag or an odd IHL.
  assign udp_port = shift6 ? word_at(item_data, 0) : word_at(item_data, 4);
  assign udp_length = shift6 ? word_at(item_data, 2) : word_at(item_data, 6);

  // A fragment has MF set or a nonzero offset. DF is ignored.
  assign bad_ip = (version != 4'd4) || (ihl_new < 4'd5) || more_fragments ||
      (fragment_offset != '0) || (total_length > 16'(MAX_TOTAL)) || ip_payload_new[16] ||
      (ip_payload_new[15:0] < 16'd9);

  // CHECKSUM
  // Header words are added four a beat in carry-save form, with the carry out of bit 15 wrapped
  // into bit 0. That keeps the sum modulo 0xFFFF, the ones' complement sum, in two 16-bit
  // registers and needs no carry-propagate adder. The header is good when the two registers add
  // to 0 modulo 0xFFFF, that is when one is the complement of the other or both are all zeros or
  // all ones.
  typedef struct packed {
    logic [15:0] bits;
    logic [15:0] carries;
  } carry_save_t;

  function automatic carry_save_t compress(input logic [15:0] first, input logic [15:0] second,
                                           input logic [15:0] third);
    logic [15:0] majority;
    majority = (first & second) | (first & third) | (second & third);
    return '{bits: first ^ second ^ third, carries: {majority[14:0], majority[15]}};
  endfunction

  logic               checksum_feed;
  logic        [ 5:0] word_base;
  logic        [15:0] header_word   [4];
  carry_save_t        sum;
  carry_save_t        sum_start;
  carry_save_t        level_a;
  carry_save_t        level_b;
  carry_save_t        level_c;
  carry_save_t        sum_next;
  logic               sum_end;
  logic               sum_good;

  assign word_base = {ip_index, 2'b00};

  always_comb begin
    for (int word = 0; word < 4; word++) begin
      header_word[word] = word_at(view, 2 * word);
      if (ip_index >= INDEX_W'(2) && (word_base + 6'(word) >= {1'b0, ihl, 1'b0})) begin
        header_word[word] = '0;
      end
    end
  end

  assign sum_start = (ip_index == '0) ? '0 : sum;
  assign level_a = compress(sum_start.bits, sum_start.carries, header_word[0]);
  assign level_b = compress(header_word[1], header_word[2], header_word[3]);
  assign level_c = compress(level_a.bits, level_a.carries, level_b.bits);
  assign sum_next = compress(level_c.bits, level_c.carries, level_b.carries);

  assign sum_good = ((sum.bits ^ sum.carries) == '1) ||
      ((sum.bits == sum.carries) && ((sum.bits == '0) || (sum.bits == '1)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_end <= 1'b0;
    end else begin
      sum_end <= checksum_feed && (ip_index != '0) && (ip_index == header_last_index);
    end
  end

  always_ff @(posedge clk) begin
    if (checksum_feed) begin
      sum <= sum_next;
    end
  end

  // ITEM DECISIONS
  typedef enum logic [2:0] {
    SEND_NONE,
    SEND_FULL,   // eight payload bytes, more to come
    SEND_FINAL,  // last payload bytes, or the last bytes of a frame that ends early
    SEND_PARK,   // last payload bytes, frame continues with padding
    SEND_ABORT   // empty last beat with the abort mark
  } send_e;

  logic        lookup_busy;
  logic        decided;
  logic        started;
  logic        first_payload;
  logic        parse_item;
  logic        fail_now;
  logic        issue_now;
  logic        out_free;
  logic        parked;
  logic        parked_first;
  logic        head_valid;
  logic        head_parked;
  pay_t        head;
  logic        hold_valid;  // second beat, behind the head
  logic        hold_parked;
  pay_t        hold;
  logic  [3:0] shift_bytes;
  logic  [3:0] low_bytes;
  logic  [3:0] high_bytes;
  logic  [3:0] view_bytes;
  logic  [3:0] rest_bytes;
  logic        fits_view;
  logic  [3:0] final_bytes;
  send_e       send;
  logic        tail_after;
  logic        count_drop;
  logic        count_miss;
  logic        frame_end;
  logic        to_discard;
  logic        release_parked;
  logic        cancel_parked;

  assign lookup_busy = chan_req_valid || waiting;
  assign decided = issued && answered && checksum_done;
  assign started = (state == PAYLOAD);
  assign first_payload = (state == HEADER) && at_payload_start;
  assign parse_item = (state == HEADER) && !first_payload;
  assign view_shift6 = parse_item ? !vlan : shift6;
  assign out_free = !parked && !(head_valid && hold_valid);

  assign fail_now = parse_item && !(item_last && item_aborted) &&
      (((beat_index == 4'd1) && (outer_type != ETHERTYPE_IPV4) && (outer_type != ETHERTYPE_VLAN)) ||
       ((beat_index == 4'd2) && vlan && (inner_type != ETHERTYPE_IPV4)) ||
       (ip_active && (ip_index == 4'd0) && bad_ip) ||
       (ip_active && (ip_index == 4'd1) && (view[15:8] != PROTOCOL_UDP)) ||
       (udp_item && (udp_length != 16'(udp_bytes) + 16'd8)));
  assign issue_now = parse_item && udp_item && !fail_now && !(item_last && item_aborted);
  assign checksum_feed = consume && parse_item && ip_active && !fail_now &&
      ((ip_index == '0) || (ip_index <= header_last_index));

  // Payload byte accounting for the realigned view
  assign shift_bytes = shift6 ? 4'd6 : 4'd2;
  assign low_bytes = (prev_bytes > shift_bytes) ? prev_bytes - shift_bytes : 4'd0;
  assign high_bytes = (item_bytes < shift_bytes) ? item_bytes : shift_bytes;
  assign view_bytes = low_bytes + high_bytes;
  assign rest_bytes = (item_bytes > shift_bytes) ? item_bytes - shift_bytes : 4'd0;
  assign fits_view = left <= LENGTH_W'(view_bytes);
  assign final_bytes = fits_view ? left[3:0] : view_bytes;

  always_comb begin
    consume        = 1'b0;
    load_tail      = 1'b0;
    send           = SEND_NONE;
    tail_after     = 1'b0;
    count_drop     = 1'b0;
    count_miss     = 1'b0;
    frame_end      = 1'b0;
    to_discard     = 1'b0;
    release_parked = 1'b0;
    cancel_parked  = 1'b0;

    if (item_valid) begin
      unique case (state)
        HEADER: begin
          if (parse_item) begin
            consume = !(issue_now && lookup_busy);
            if (fail_now) begin
              count_drop = 1'b1;
              frame_end  = item_last;
              to_discard = !item_last;
            end else if (item_last) begin
              if (!item_aborted && ip_known && (beat_index == start_beat)) begin
                load_tail = consume;
              end else begin
                count_drop = !item_aborted;
                frame_end  = 1'b1;
              end
            end
          end else if (item_last && item_aborted) begin
            consume   = 1'b1;
            frame_end = 1'b1;
          end else if (decided) begin
            if (!checksum_ok || !hit) begin
              consume    = 1'b1;
              count_drop = !checksum_ok;
              count_miss = checksum_ok;
              frame_end  = item_end;
              to_discard = !item_end;
            end else begin
              consume = out_free;
              if (fits_view) begin
                send = item_end ? SEND_FINAL : SEND_PARK;
                frame_end = item_end;
              end else if (!item_end) begin
                send = SEND_FULL;
              end else if (item_last && (rest_bytes != '0)) begin
                send = SEND_FULL;
                tail_after = 1'b1;
              end else if (view_bytes != '0) begin
                // The frame ends inside the UDP payload, so what it carries is sent and the
                // packet is found malformed downstream
                send = SEND_FINAL;
                frame_end = 1'b1;
              end else begin
                // A frame that ends with its UDP header carries no packet header to decide on
                count_drop = 1'b1;
                frame_end  = 1'b1;
              end
            end
          end
        end

        PAYLOAD: begin
          consume = out_free;
          if (item_last && item_aborted) begin
            send      = SEND_ABORT;
            frame_end = 1'b1;
          end else if (fits_view) begin
            send      = item_end ? SEND_FINAL : SEND_PARK;
            frame_end = item_end;
          end else if (!item_end) begin
            send = SEND_FULL;
          end else if (item_last && (rest_bytes != '0)) begin
            send       = SEND_FULL;
            tail_after = 1'b1;
          end else begin
            send      = SEND_FINAL;
            frame_end = 1'b1;
          end
        end

        PADDING: begin
          consume = 1'b1;
          if (item_last) begin
            frame_end      = 1'b1;
            cancel_parked  = item_aborted && parked_first;
            release_parked = !cancel_parked;
          end
        end

        default: begin
          consume   = 1'b1;
          frame_end = item_last;
        end
      endcase

      if (tail_after) begin
        load_tail = consume;
      end
    end

    // Nothing is counted or changed for an item that is not consumed
    if (!consume) begin
      send           = SEND_NONE;
      count_drop     = 1'b0;
      count_miss     = 1'b0;
      frame_end      = 1'b0;
      to_discard     = 1'b0;
      release_parked = 1'b0;
      cancel_parked  = 1'b0;
    end
  end

  // FRAME REGISTERS
  // Next values are formed apart from the registers, because the input ready looks one cycle
  // ahead at them.
  state_e               state_next;
  logic   [INDEX_W-1:0] beat_index_next;
  logic                 vlan_next;
  logic                 ip_known_next;
  logic   [INDEX_W-1:0] start_beat_next;
  logic                 shift6_next;
  logic                 issued_next;
  logic                 answered_next;
  logic                 checksum_done_next;
  logic                 chan_req_valid_next;

  always_comb begin
    state_next         = state;
    beat_index_next    = beat_index;
    vlan_next          = vlan;
    ip_known_next      = ip_known;
    start_beat_next    = start_beat;
    shift6_next        = shift6;
    issued_next        = issued;
    checksum_done_next = checksum_done;

    if (sum_end) begin
      checksum_done_next = 1'b1;
    end
    if (checksum_feed && (ip_index == '0)) begin
      checksum_done_next = 1'b0;
    end

    if (consume) begin
      if (!item_tail && (beat_index != '1)) begin
        beat_index_next = beat_index + 1'b1;
      end
      if (parse_item && (beat_index == 4'd1)) begin
        vlan_next = (outer_type == ETHERTYPE_VLAN);
      end
      if (parse_item && ip_active && (ip_index == 4'd0)) begin
        ip_known_next   = 1'b1;
        start_beat_next = payload_word[4:1];
        shift6_next     = payload_word[0];
      end
      if (issue_now) begin
        issued_next = 1'b1;
      end

      if (send == SEND_FULL) begin
        state_next = PAYLOAD;
      end else if (send == SEND_PARK) begin
        state_next = PADDING;
      end else if (to_discard) begin
        state_next = DISCARD;
      end

      if (frame_end) begin
        state_next      = HEADER;
        beat_index_next = '0;
        vlan_next       = 1'b0;
        ip_known_next   = 1'b0;
        issued_next     = 1'b0;
      end
    end

    answered_next = answered;
    if (issue_now && consume) begin
      answered_next = 1'b0;
    end
    if (chan_rsp_valid) begin
      answered_next = 1'b1;
    end
    chan_req_valid_next = (issue_now && consume) || (chan_req_valid && !chan_req_ready);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state          <= HEADER;
      beat_index     <= '0;
      vlan           <= 1'b0;
      ip_known       <= 1'b0;
      issued         <= 1'b0;
      checksum_done  <= 1'b0;
      answered       <= 1'b0;
      chan_req_valid <= 1'b0;
      waiting        <= 1'b0;
    end else begin
      state          <= state_next;
      beat_index     <= beat_index_next;
      vlan           <= vlan_next;
      ip_known       <= ip_known_next;
      issued         <= issued_next;
      checksum_done  <= checksum_done_next;
      answered       <= answered_next;
      chan_req_valid <= chan_req_valid_next;
      if (chan_req_valid && chan_req_ready) begin
        waiting <= 1'b1;
      end
      if (chan_rsp_valid) begin
        waiting <= 1'b0;
      end
    end
  end

  // Header fields are read only once ip_known or the state says they were written
  always_ff @(posedge clk) begin
    start_beat <= start_beat_next;
    shift6     <= shift6_next;
    if (sum_end) begin
      checksum_ok <= sum_good;
    end
    if (consume && parse_item && ip_active && (ip_index == 4'd0)) begin
      ihl       <= ihl_new;
      udp_bytes <= udp_bytes_new;
    end
    if (consume && parse_item && udp_item) begin
      left <= udp_bytes;
    end else if (consume && (send == SEND_FULL)) begin
      left <= left - LENGTH_W'(8);
    end
  end

  // LOOKUP
  // The address goes straight into the request, because no request is left waiting when a frame
  // begins. Header fields go straight into info, because the unit holds nothing of the previous
  // packet by then, and the answer of a dropped frame comes before the next frame's request.
  // The UDP length in info is the IPv4 register, which matches udp_length for every frame sent.
  assign info.udp_bytes = 16'(udp_bytes);

  always_ff @(posedge clk) begin
    if (parse_item && ip_active && (ip_index == 4'd2) && consume) begin
      chan_req.address <= address_new;
    end
    if (issue_now && consume) begin
      chan_req.udp_port <= udp_port;
    end
    if (chan_rsp_valid) begin
      hit          <= chan_rsp.hit;
      info.channel <= chan_rsp.channel;
      info.line    <= chan_rsp.line;
    end
    if (beat_take && beat.first) begin
      info.stamp <= beat.stamp;
    end
  end

  // OUTPUT QUEUE
  // The head register drives pay, and a beat that meets a stalled head waits in the hold
  // register behind it, so pay_ready reaches no further than the queue and the ready register of
  // the input. A parked last beat stays in the register it entered until it is released or
  // dropped, and moves to the head with its parked mark.
  logic head_free;
  logic head_valid_now;
  logic head_parked_now;
  pay_t head_now;
  logic hold_valid_now;
  logic hold_parked_now;
  pay_t hold_now;
  logic head_valid_next;
  logic head_parked_next;
  logic hold_valid_next;
  logic hold_parked_next;
  logic parked_next;
  pay_t sent;

  assign pay_valid = head_valid;
  assign pay = head;
  assign parked = head_parked || hold_parked;
  assign parked_first = head_parked ? head.first : hold.first;
  assign head_free = (head_valid && pay_ready) || (!head_valid && !head_parked);

  // Bytes outside keep are left as they are, an abort beat's data included
  always_comb begin
    sent         = '0;
    sent.data    = view;
    sent.keep    = (send == SEND_FULL) ? 8'hff : 8'((9'd1 << final_bytes) - 1'b1);
    sent.first   = !started;
    sent.last    = (send != SEND_FULL);
    sent.aborted = (send == SEND_ABORT);
    if (send == SEND_ABORT) begin
      sent.keep = '0;
    end
  end

  // Release or drop of the parked beat
  always_comb begin
    head_valid_now  = head_valid;
    head_parked_now = head_parked;
    head_now        = head;
    hold_valid_now  = hold_valid;
    hold_parked_now = hold_parked;
    hold_now        = hold;
    if (send == SEND_NONE && release_parked) begin
      if (head_parked) begin
        head_valid_now  = 1'b1;
        head_parked_now = 1'b0;
        if (item_aborted) begin
          head_now.keep    = '0;
          head_now.aborted = 1'b1;
        end
      end else begin
        hold_valid_now  = 1'b1;
        hold_parked_now = 1'b0;
        if (item_aborted) begin
          hold_now.keep    = '0;
          hold_now.aborted = 1'b1;
        end
      end
    end else if (send == SEND_NONE && cancel_parked) begin
      head_parked_now = 1'b0;
      hold_parked_now = 1'b0;
    end
  end

  // A send meets at most one occupied register, because out_free asks for a free one
  always_comb begin
    head_valid_next  = head_valid_now;
    head_parked_next = head_parked_now;
    hold_valid_next  = hold_valid_now;
    hold_parked_next = hold_parked_now;
    if (head_free) begin
      if (hold_valid_now || hold_parked_now) begin
        head_valid_next  = hold_valid_now;
        head_parked_next = hold_parked_now;
        hold_valid_next  = 1'b0;
        hold_parked_next = 1'b0;
      end else begin
        head_valid_next  = (send != SEND_NONE) && (send != SEND_PARK);
        head_parked_next = (send == SEND_PARK);
      end
    end else if (send != SEND_NONE) begin
      hold_valid_next  = (send != SEND_PARK);
      hold_parked_next = (send == SEND_PARK);
    end
  end

  assign parked_next = head_parked_next || hold_parked_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid  <= 1'b0;
      head_parked <= 1'b0;
      hold_valid  <= 1'b0;
      hold_parked <= 1'b0;
    end else begin
      head_valid  <= head_valid_next;
      head_parked <= head_parked_next;
      hold_valid  <= hold_valid_next;
      hold_parked <= hold_parked_next;
    end
  end

  always_ff @(posedge clk) begin
    if (head_free) begin
      if (hold_valid_now || hold_parked_now) begin
        head <= hold_now;
      end else if (send != SEND_NONE) begin
        head <= sent;
      end
    end else begin
      head <= head_now;
      if (send != SEND_NONE) begin
        hold <= sent;
      end
    end
    if (!(send != SEND_NONE && !head_free)) begin
      hold <= hold_now;
    end
  end

  // FRAME CLOSE
  assign unit_empty_next = !item_valid_next && !head_valid_next && !hold_valid_next &&
      !parked_next && !chan_req_valid_next;
  assign closing_next = (beat_take && beat.last) || (closing && !unit_empty_next);

  // INPUT READY
  // An item can wait only for its lookup to be sent, for its decision, or for room at the output,
  // and each of these is known one cycle ahead. A last beat or a tail item never meets the ready,
  // because closing is set from the cycle after the last beat is taken.
  logic [INDEX_W-1:0] udp_beat_next;
  logic               at_udp_next;
  logic               at_payload_start_next;
  logic               lookup_busy_next;
  logic               waiting_next;
  logic               udp_wait_next;
  logic               decision_wait_next;
  logic               out_free_next;

  assign waiting_next = (waiting || (chan_req_valid && chan_req_ready)) && !chan_rsp_valid;
  assign lookup_busy_next = chan_req_valid_next || waiting_next;
  assign udp_beat_next = shift6_next ? start_beat_next : start_beat_next - 1'b1;
  assign at_udp_next = ip_known_next && (beat_index_next == udp_beat_next);
  assign at_payload_start_next = ip_known_next && (beat_index_next == start_beat_next + 1'b1);
  assign udp_wait_next = (state_next == HEADER) && at_udp_next && lookup_busy_next;
  assign decision_wait_next = (state_next == HEADER) && at_payload_start_next &&
      !(issued_next && answered_next && checksum_done_next);
  assign out_free_next = !parked_next && !(head_valid_next && hold_valid_next);
  assign item_stall_next = item_valid_next && (udp_wait_next || decision_wait_next ||
      !out_free_next);

  // Item position for the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at_udp           <= 1'b0;
      at_payload_start <= 1'b0;
    end else begin
      at_udp           <= at_udp_next;
      at_payload_start <= at_payload_start_next;
    end
  end

  // STATISTICS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_inc <= '0;
    end else begin
      stat_inc[0].valid <= count_drop;
      stat_inc[0].id    <= STAT_ID_W'(STAT_PORT + STAT_PORT_HDR_DROP);
      stat_inc[1].valid <= count_miss;
      stat_inc[1].id    <= STAT_ID_W'(STAT_PORT + STAT_PORT_MISS);
    end
  end

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n)
      pay_valid && !pay_ready |=> pay_valid && $stable(
      pay
  ) && $stable(
      info
  ))
  else $error("hfh_hdr: payload beat changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
      chan_req_valid && !chan_req_ready |=> chan_req_valid && $stable(
      chan_req
  ))
  else $error("hfh_hdr: lookup request changed while waiting");

  assert property (@(posedge clk) disable iff (!rst_n) chan_rsp_valid |-> waiting)
  else $error("hfh_hdr: lookup response without a request");

  assert property (@(posedge clk) disable iff (!rst_n) (hold_valid || hold_parked) |-> head_valid)
  else $error("hfh_hdr: beat held behind an empty head");

  assert property (@(posedge clk) disable iff (!rst_n)
      !(head_valid && head_parked) && !(hold_valid && hold_parked) && !(head_parked && hold_parked))
  else $error("hfh_hdr: parked beat also valid");

  assert property (@(posedge clk) disable iff (!rst_n) pay_valid && pay.aborted |-> pay.last)
  else $error("hfh_hdr: abort mark on a beat that is not last");

  assert property (@(posedge clk) disable iff (!rst_n)
      item_valid && first_payload && !(item_last && item_aborted) |-> issued || !decided)
  else $error("hfh_hdr: payload decision without a lookup");

  assert property (@(posedge clk) disable iff (!rst_n)
      beat_take |-> beat.first == (!item_valid && state == HEADER && beat_index == '0))
  else $error("hfh_hdr: input frame start disagrees with the parser");

  assert property (@(posedge clk) disable iff (!rst_n) beat_ready |-> item_free && !closing)
  else $error("hfh_hdr: input ready while the item register is kept");

  assert property (@(posedge clk) disable iff (!rst_n)
      chan_rsp_valid |-> !pay_valid && !parked && state != PAYLOAD)
  else $error("hfh_hdr: lookup answer while a packet is in the output");
`endif

endmodule
