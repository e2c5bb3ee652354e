package tb_model_pkg;

  import hfh_pkg::*;
  import tb_top_pkg::*;

  // LIMITS

  localparam int VENUES = int'(HFH_CFG.venues);
  localparam int INSTRUMENTS = int'(HFH_CFG.instruments);
  localparam int CANDIDATE_LIMIT = 256;
  localparam int COMBINATION_LIMIT = 4096;
  localparam longint PASS_CYCLES_MIN = 2 * longint'(HFH_CFG.instruments);
  localparam longint STAMP_LAST_CYCLE = 5;  // the stamp is sampled 1 to 6 cycles after the edge
  localparam longint unsigned PRICE_LIMIT = 64'd1 << PRICE_W;
  localparam longint unsigned SIZE_MAX = (64'd1 << SIZE_W) - 1;

  // ABANDON CAUSES

  localparam int CAUSE_REPLAY_OFF = 0;
  localparam int CAUSE_TIMEOUT = 1;
  localparam int CAUSE_MERGED = 2;
  localparam int CAUSE_OLD_SESSION = 5;
  localparam int CAUSE_REPLAY_CUT = 7;

  // LEDGER ENTRIES

  typedef struct {
    int     channel;
    int     session_index;
    longint lo;
    longint hi;
    int     generation;     // generation its replay must carry, -1 when none may
    bit     requested;
    bit     closed;
    bit     session_range;  // old-session range abandoned at a session reset
    longint close_cycle;    // acceptance of the event that closed it, -1 while open
    longint open_cycle;     // first cycle its EVENT_DECLARED was offered
  } range_t;

  typedef struct {
    int     kind;
    int     channel;
    longint lo;
    longint hi;
    int     outcome;
    longint accept_cycle;
  } event_note_t;

  // A channel's session event and the packets that may have caused it
  typedef struct {
    int              session_index;
    longint unsigned first;
    int              old_index;     // session it ended, -1 for none
    longint unsigned old_end;
    bit              old_held;      // the old session had a session event of its own
    bit              resume;
    int              line;          // line whose packet started the session, -1 when either
    longint          earliest;      // first cycle its packet can have been decided
    longint          accept_cycle;
  } session_step_t;

  // Replay packets as presented, copied from the replay source
  typedef struct {
    int           channel;
    longint       first_cycle;
    longint       last_cycle;
    byte unsigned payload[];
  } replay_note_t;

  class tb_reference_model;

    // CASE CONFIGURATION

    string case_name;
    layout_t layouts[MAX_CASE_TEMPLATES];
    channel_info_t channels[MAX_CASE_CHANNELS];
    int type_action[MAX_CASE_TEMPLATES][256];
    int map_instrument[longint];  // venue and locate
    int ticker_instrument[string];  // venue and key
    int map_venue[$];
    int map_locate[$];
    int ticker_venue[$];
    longint unsigned ticker_key[$];
    int ticker_target[$];
    int type_template[$];
    int type_code[$];
    longint unsigned span_key[$];  // tickers present for a range of one channel's sequences
    int span_instrument[$];
    int span_channel[$];
    longint unsigned span_first[$];
    longint unsigned span_end[$];

    // Settings written at run time: frames from a pcap time on follow them, and the test gives
    // the cycle of each write
    longint phase_ns[MAX_CASE_CHANNELS][$];
    channel_info_t phase_info[MAX_CASE_CHANNELS][$];
    longint phase_cycle[MAX_CASE_CHANNELS][$];

    // First session started cut-through from a first packet that aborts after delivering
    bit first_start_cut_through;

    // Enable and arbitration mode written at run time, per channel in cycle order
    longint mode_cycle[MAX_CASE_CHANNELS][$];
    bit mode_enable[MAX_CASE_CHANNELS][$];
    int mode_value[MAX_CASE_CHANNELS][$];

    // FEED

    tb_message messages[string];
    tb_message message_list[$];
    longint unsigned sessions[MAX_CASE_CHANNELS][$];
    byte unsigned session_header[string][];
    tb_message by_instrument[int][$];

    // CAPTURE OF ONE ERA

    stream_beat_t records[$];
    stream_beat_t events[$];
    record_t record_fields[$];
    tb_op record_op[$];  // live or replay operation a record names
    tb_message record_trigger[$];

    tb_op live_ops[MAX_CASE_CHANNELS][int][$];  // per instrument, in stream order
    tb_op floating_ops[MAX_CASE_CHANNELS][$];  // tokens and end-of-pass flips
    tb_op replay_ops[MAX_CASE_CHANNELS][int][$];
    tb_op exact_ops[int][$];  // per instrument, by position

    range_t ranges[$];

    event_note_t event_notes[$];

    // Results of one era
    int errors;
    int records_checked;
    int records_ambiguous;
    int records_skipped;
    int events_declared;
    int events_request;
    int events_recovered;
    int events_abandoned;
    int events_late_abort;
    int events_session;
    int sequences_applied;
    int sequences_missing;
    longint era_first;
    longint era_last;
    bit debug;

    // Replay presentations (filled by the tests from the replay source)

    replay_note_t replays[$];

    // ERRORS

    function void fail(string text);
      errors++;
      if (errors <= 40) $display("MODEL ERROR: %s", text);
      if (errors == 41) $display("MODEL ERROR: further errors not shown");
    endfunction

    // CONFIGURATION FILE

    function int load_case(string directory, string name);
      int descriptor;
      string line;
      string keyword;
      int count;
      case_name = name;
      foreach (layouts[i]) layouts[i].used = 0;
      foreach (channels[i]) channels[i].used = 0;
      foreach (type_action[i, j]) begin
        type_action[i][j] = int'(ACT_IGNORE);
      end
      map_instrument.delete();
      ticker_instrument.delete();
      map_venue.delete();
      map_locate.delete();
      ticker_venue.delete();
      ticker_key.delete();
      ticker_target.delete();
      type_template.delete();
      type_code.delete();
      span_key.delete();
      span_instrument.delete();
      span_channel.delete();
      span_first.delete();
      span_end.delete();
      foreach (mode_cycle[c]) begin
        mode_cycle[c].delete();
        mode_enable[c].delete();
        mode_value[c].delete();
        phase_ns[c].delete();
        phase_info[c].delete();
        phase_cycle[c].delete();
      end
      foreach (port_frames[port]) port_frames[port].delete();
      descriptor = $fopen({directory, "/", name, ".cfg"}, "r");
      if (descriptor == 0) begin
        fail($sformatf("case file %s/%s.cfg not found", directory, name));
        return -1;
      end
      while ($fgets(
          line, descriptor
      ) > 0) begin
        if (line.len() < 2 || line[0] == "#") continue;
        void'($sscanf(line, "%s", keyword));
        case (keyword)
          "template": begin
            layout_t layout;
            count = $sscanf(
                line,
                "template %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
                layout.number,
                layout.little,
                layout.header,
                layout.seq_offset,
                layout.seq_bytes,
                layout.count_offset,
                layout.count_bytes,
                layout.session_offset,
                layout.session_bytes,
                layout.length_offset,
                layout.length_bytes,
                layout.length_adjust,
                layout.type_offset,
                layout.key_offset,
                layout.key_bytes,
                layout.side_offset,
                layout.bid_code,
                layout.bid_price_offset,
                layout.bid_price_bytes,
                layout.bid_size_offset,
                layout.bid_size_bytes,
                layout.ask_price_offset,
                layout.ask_price_bytes,
                layout.ask_size_offset,
                layout.ask_size_bytes,
                layout.halt_offset,
                layout.halt_bytes,
                layout.scale
            );
            if (count != 28) fail({"bad template line: ", line});
            layout.used = 1;
            layouts[layout.number] = layout;
          end
          "type": begin
            int template_id, code, action;
            void'($sscanf(line, "type %d %d %d", template_id, code, action));
            type_action[template_id][code] = action;
            type_template.push_back(template_id);
            type_code.push_back(code);
          end
          "channel": begin
            channel_info_t info;
            int number;
            count = $sscanf(
                line,
                "channel %d %d %d %d %d %d %d %d %d %d %d %h %d %h %d",
                number,
                info.enable,
                info.mode,
                info.template_id,
                info.venue,
                info.ticker,
                info.replay,
                info.every,
                info.window,
                info.cap,
                info.timeout,
                info.address[0],
                info.udp_port[0],
                info.address[1],
                info.udp_port[1]
            );
            if (count != 15) fail({"bad channel line: ", line});
            info.used = 1;
            channels[number] = info;
          end
          "phase": begin
            channel_info_t info;
            int number;
            longint from_ns;
            count = $sscanf(
                line,
                "phase %d %d %d %d %d %d %d %d %d %d %d %d",
                number,
                from_ns,
                info.enable,
                info.mode,
                info.template_id,
                info.venue,
                info.ticker,
                info.replay,
                info.every,
                info.window,
                info.cap,
                info.timeout
            );
            if (count != 12 || !channels[number].used) fail({"bad phase line: ", line});
            info.used = 1;
            info.address = channels[number].address;
            info.udp_port = channels[number].udp_port;
            phase_ns[number].push_back(from_ns);
            phase_info[number].push_back(info);
            phase_cycle[number].push_back(-1);
          end
          "map": begin
            int venue, locate, instrument;
            void'($sscanf(line, "map %d %d %d", venue, locate, instrument));
            map_instrument[longint'(venue)<<32|longint'(locate)] = instrument;
            map_venue.push_back(venue);
            map_locate.push_back(locate);
          end
          "ticker": begin
            int venue, instrument;
            string text;
            longint unsigned key = 0;
            void'($sscanf(line, "ticker %d %s %d", venue, text, instrument));
            for (int i = 0; i < 8; i++) key = (key << 8) | text.substr(2 * i, 2 * i + 1).atohex();
            ticker_instrument[$sformatf("%016h", key)] = instrument;
            ticker_venue.push_back(venue);
            ticker_key.push_back(key);
            ticker_target.push_back(instrument);
          end
          "ticker_span": begin
            string text;
            int instrument, channel;
            longint unsigned first, last, key = 0;
            void'($sscanf(line, "ticker_span %s %d %d %d %d", text, instrument, channel, first, last));
            for (int i = 0; i < 8; i++) key = (key << 8) | text.substr(2 * i, 2 * i + 1).atohex();
            span_key.push_back(key);
            span_instrument.push_back(instrument);
            span_channel.push_back(channel);
            span_first.push_back(first);
            span_end.push_back(last);
          end
          "port": begin
            int port;
            string file;
            void'($sscanf(line, "port %d %s", port, file));
            count = read_pcap({directory, "/", file}, port);
            if (count < 0) fail($sformatf("cannot read %s/%s (%0d)", directory, file, count));
          end
          "archive": begin
            // Packets no line delivers, kept for the content of replays
            string file;
            void'($sscanf(line, "archive %s", file));
            count = read_pcap({directory, "/", file}, ARCHIVE);
            if (count < 0) fail($sformatf("cannot read %s/%s (%0d)", directory, file, count));
          end
          "hold": begin
            int port, index;
            void'($sscanf(line, "hold %d %d", port, index));
            port_frames[port][index].hold = 1;
          end
          "mark": begin
            int port, index, value;
            string label;
            void'($sscanf(line, "mark %d %d %s %d", port, index, label, value));
            port_frames[port][index].mark_labels.push_back(label);
            port_frames[port][index].mark_values.push_back(value);
          end
          default: fail({"unknown case line: ", line});
        endcase
      end
      $fclose(descriptor);
      build_feed();
      return 0;
    endfunction

    // SETTINGS IN FORCE

    function channel_info_t info_at_ns(int channel, longint time_ns);
      channel_info_t info = channels[channel];
      foreach (phase_ns[channel][k]) if (phase_ns[channel][k] <= time_ns) info = phase_info[channel][k];
      return info;
    endfunction

    function channel_info_t info_at_cycle(int channel, longint cycle);
      channel_info_t info = channels[channel];
      foreach (phase_cycle[channel][k])
      if (phase_cycle[channel][k] >= 0 && phase_cycle[channel][k] <= cycle)
        info = phase_info[channel][k];
      return info;
    endfunction

    // A ticker changed by the host while its messages were looked up maps each message to the
    // instrument the test observed, so writers and final views follow it
    function void remap_message(tb_message message, int instrument);
      if (message.instrument >= 0 && by_instrument.exists(message.instrument)) begin
        int found[$] = by_instrument[message.instrument].find_first_index(item) with (item == message);
        if (found.size() > 0) by_instrument[message.instrument].delete(found[0]);
        if (by_instrument[message.instrument].size() == 0) by_instrument.delete(message.instrument);
      end
      message.instrument = instrument;
      message.effect = message.action != int'(ACT_IGNORE) && instrument >= 0 && !message.overflow;
      if (instrument >= 0) by_instrument[instrument].push_back(message);
      writer_cache.delete();
    endfunction

    // FEED DECODE

    function string message_name(int channel, longint unsigned session, longint unsigned seq);
      return $sformatf("%0d/%016h/%0d", channel, session, seq);
    endfunction

    function int session_index(int channel, longint unsigned session);
      foreach (sessions[channel][i]) if (sessions[channel][i] == session) return i;
      sessions[channel].push_back(session);
      return sessions[channel].size() - 1;
    endfunction

    function longint unsigned scaled_price(longint unsigned encoded, int scale, ref bit overflow);
      longint unsigned value = encoded;
      for (int i = 0; i < scale; i++) begin
        if (value >= PRICE_LIMIT) overflow = 1;
        value = value * 10;
      end
      if (value >= PRICE_LIMIT) overflow = 1;
      return value;
    endfunction

    // Message bytes as field extraction sees them: the field window, then zeros
    function void field_window(const ref byte unsigned raw[], ref byte unsigned fields[]);
      fields = new[256 + 8];
      foreach (fields[i]) fields[i] = i < WINDOW_BYTES && i < raw.size() ? raw[i] : 8'h00;
    endfunction

    function void decode_message(tb_message message, layout_t layout, int venue, bit ticker);
      longint unsigned encoded;
      byte unsigned fields[];
      field_window(message.raw, fields);
      message.code = int'(fields[layout.type_offset]);
      message.action = type_action[layout.number][message.code];
      message.key = field_value(fields, 0, layout.key_offset, layout.key_bytes, layout.little);
      message.venue = venue;
      message.instrument = -1;
      if (ticker) begin
        longint unsigned text = field_value(fields, 0, layout.key_offset, 8, 0);
        if (ticker_instrument.exists($sformatf("%016h", text)))
          message.instrument = ticker_instrument[$sformatf("%016h", text)];
        foreach (span_key[s])
        if (span_key[s] == text && span_channel[s] == message.channel &&
            message.seq >= span_first[s] && message.seq < span_end[s])
          message.instrument = span_instrument[s];
      end else if (message.key < longint'(INSTRUMENTS) && map_instrument.exists(
              longint'(venue) << 32 | longint'(message.key)
          )) begin
        message.instrument = map_instrument[longint'(venue)<<32|longint'(message.key)];
      end
      message.ask_side = int'(fields[layout.side_offset]) != layout.bid_code;
      message.halted =
          field_value(fields, 0, layout.halt_offset, layout.halt_bytes, layout.little) != 0;
      message.overflow = 0;
      encoded = field_value(fields, 0, layout.bid_price_offset, layout.bid_price_bytes,
                            layout.little);
      message.bid_price = scaled_price(encoded, layout.scale, message.overflow);
      encoded =
          field_value(fields, 0, layout.bid_size_offset, layout.bid_size_bytes, layout.little);
      message.bid_size = encoded > SIZE_MAX ? SIZE_MAX : encoded;
      if (message.action == int'(ACT_QUOTE2)) begin
        encoded = field_value(fields, 0, layout.ask_price_offset, layout.ask_price_bytes,
                              layout.little);
        message.ask_price = scaled_price(encoded, layout.scale, message.overflow);
        encoded = field_value(fields, 0, layout.ask_size_offset, layout.ask_size_bytes,
                              layout.little);
        message.ask_size = encoded > SIZE_MAX ? SIZE_MAX : encoded;
      end
      if (message.action != int'(ACT_QUOTE2) && message.action != int'(ACT_QUOTE1))
        message.overflow = 0;
      message.effect = message.action != int'(ACT_IGNORE) && message.instrument >= 0 &&
          !message.overflow;
    endfunction

    // Parses a UDP payload by the channel's template; returns the messages it carries
    function bit parse_payload(int channel, input byte unsigned data[], input int base,
                               input int bytes, output longint unsigned session,
                               output longint unsigned seq, output int count, output int offsets[$],
                               output int lengths[$], input int template_id = -1);
      layout_t layout = layouts[template_id < 0 ? channels[channel].template_id : template_id];
      int position;
      offsets.delete();
      lengths.delete();
      if (bytes < layout.header) return 0;
      seq = field_value(data, base, layout.seq_offset, layout.seq_bytes, layout.little);
      count = int'(field_value(data, base, layout.count_offset, layout.count_bytes, layout.little));
      session = layout.session_bytes == 0 ? 0 :
          field_value(data, base, layout.session_offset, layout.session_bytes, layout.little);
      position = layout.header;
      for (int k = 0; k < count; k++) begin
        int length;
        if (position + layout.length_offset + layout.length_bytes > bytes) return 0;
        length = message_length(data, base + position, layout);
        if (length == 0 || length < layout.length_offset + layout.length_bytes ||
            position + length > bytes)
          return 0;
        offsets.push_back(base + position);
        lengths.push_back(length);
        position += length;
      end
      return 1;
    endfunction

    function tb_message find_or_add(int channel, longint unsigned session, longint unsigned seq,
                                    input byte unsigned data[], input int offset, input int length,
                                    input channel_info_t info);
      string name = message_name(channel, session, seq);
      tb_message message;
      if (messages.exists(name)) begin
        message = messages[name];
        if (message.raw.size() != length) fail({"copies differ for ", name});
        return message;
      end
      message = new();
      message.channel = channel;
      message.session = session;
      message.session_index = session_index(channel, session);
      message.seq = seq;
      message.raw = new[length];
      foreach (message.raw[i]) message.raw[i] = data[offset+i];
      decode_message(message, layouts[info.template_id], info.venue, info.ticker);
      message.every = info.every;
      messages[name] = message;
      message_list.push_back(message);
      if (message.instrument >= 0) by_instrument[message.instrument].push_back(message);
      return message;
    endfunction

    function void build_feed();
      messages.delete();
      message_list.delete();
      by_instrument.delete();
      writer_cache.delete();
      session_header.delete();
      foreach (sessions[i]) sessions[i].delete();
      for (int port = 0; port <= ARCHIVE; port++) begin
        foreach (port_frames[port][index]) begin
          tb_frame frame = port_frames[port][index];
          channel_info_t info;
          parse_headers(frame);
          frame.channel = -1;
          if (!frame.udp_ok) continue;
          for (int channel = 0; channel < MAX_CASE_CHANNELS; channel++) begin
            if (!channels[channel].used) continue;
            for (int line = 0; line < 2; line++) begin
              if (channels[channel].address[line] == frame.address &&
                  channels[channel].udp_port[line] == frame.udp_port) begin
                frame.channel = channel;
                frame.line = line;
              end
            end
          end
          if (frame.channel < 0) continue;
          info = info_at_ns(frame.channel, frame.time_ns);
          frame.malformed = !parse_payload(
              frame.channel,
              frame.data,
              frame.payload_offset,
              frame.payload_bytes,
              frame.session,
              frame.seq,
              frame.count,
              frame.message_offset,
              frame.message_bytes,
              info.template_id
          );
          // A malformed packet still delivers the messages before the first bad one
          if (frame.malformed && frame.message_offset.size() == 0) continue;
          begin
            int index_of_session = session_index(frame.channel, frame.session);
            string name = $sformatf("%0d/%0d", frame.channel, index_of_session);
            if (!session_header.exists(name)) begin
              session_header[name] = new[layouts[channels[frame.channel].template_id].header];
              foreach (session_header[name][i])
              session_header[name][i] = frame.data[frame.payload_offset+i];
            end
          end
          foreach (frame.message_offset[k]) begin
            void'(find_or_add(
                frame.channel,
                frame.session,
                frame.seq + k,
                frame.data,
                frame.message_offset[k],
                frame.message_bytes[k],
                info
            ));
          end
        end
      end
    endfunction

    // Payload of a retransmitted packet covering [lo, hi) of a session
    function void replay_payload(int channel, int index_of_session, longint unsigned lo,
                                 longint unsigned hi, ref byte unsigned payload[$]);
      layout_t layout = layouts[channels[channel].template_id];
      string name = $sformatf("%0d/%0d", channel, index_of_session);
      byte unsigned header[];
      payload.delete();
      header = session_header[name];
      for (int i = 0; i < layout.seq_bytes; i++) begin
        int shift = layout.little ? 8 * i : 8 * (layout.seq_bytes - 1 - i);
        header[layout.seq_offset+i] = 8'(lo >> shift);
      end
      for (int i = 0; i < layout.count_bytes; i++) begin
        int shift = layout.little ? 8 * i : 8 * (layout.count_bytes - 1 - i);
        header[layout.count_offset+i] = 8'((hi - lo) >> shift);
      end
      foreach (header[i]) payload.push_back(header[i]);
      for (longint unsigned seq = lo; seq < hi; seq++) begin
        string key = message_name(channel, sessions[channel][index_of_session], seq);
        if (!messages.exists(key)) begin
          fail({"replay of a sequence the feed never carried: ", key});
          continue;
        end
        foreach (messages[key].raw[i]) payload.push_back(messages[key].raw[i]);
      end
    endfunction

    // BOOK MODEL

    function entry_model_t initial_entry();
      entry_model_t entry;
      entry.bid = '{price: 0, size: 0, stale: 1, generation: 0, replayed: 0};
      entry.ask = entry.bid;
      entry.halted = 0;
      entry.channel = -1;
      entry.writers = 0;
      entry.valid = 1;
      entry.trigger = null;
      return entry;
    endfunction

    function void write_side(ref side_model_t side, input longint unsigned price,
                             input longint unsigned size, input int generation, input bit replayed);
      side.price = price;
      side.size = size;
      side.stale = 0;
      side.generation = generation;
      side.replayed = replayed;
    endfunction

    // Slot of a channel's epoch state in an entry candidate
    function int writer_slot(ref entry_model_t entry, input int channel);
      for (int slot = 0; slot < entry.writers; slot++)
      if (entry.writer_channel[slot] == channel) return slot;
      if (entry.writers == ENTRY_WRITERS) return ENTRY_WRITERS - 1;
      entry.writer_channel[entry.writers] = channel;
      entry.writer_generation[entry.writers] = 0;
      entry.writer_merge[entry.writers] = 0;
      entry.writers++;
      return entry.writers - 1;
    endfunction

    // A replayed write is refused on a side that live traffic refreshed in this epoch
    function bit replay_may_write(side_model_t side, int generation);
      return !(!side.stale && side.generation == generation && !side.replayed);
    endfunction

    function void apply_message(ref entry_model_t entry, input tb_message message,
                                input bit replayed);
      bit write_bid = 0;
      bit write_ask = 0;
      int slot = writer_slot(entry, message.channel);
      int generation = entry.writer_generation[slot];
      case (message.action)
        int'(ACT_QUOTE2), int'(ACT_HALT): begin
          write_bid = 1;
          write_ask = 1;
        end
        int'(ACT_QUOTE1), int'(ACT_CLEAR): begin
          write_bid = !message.ask_side;
          write_ask = message.ask_side;
        end
        default: ;
      endcase
      if (replayed) begin
        // The sides carry the epoch of the entry's channel, merge-stale or not
        int owner_generation = entry.channel < 0 ? generation :
            entry.writer_generation[writer_slot(entry, entry.channel)];
        bit bid_ok = !write_bid || replay_may_write(entry.bid, owner_generation);
        bit ask_ok = !write_ask || replay_may_write(entry.ask, owner_generation);
        // A refused message is still taken, so it becomes the trigger
        if (!bid_ok || !ask_ok || (!write_bid && !write_ask)) begin
          entry.trigger = message;
          return;
        end
      end

      // A write from another channel leaves the side it did not write stale
      if (entry.channel >= 0 && entry.channel != message.channel) begin
        if (!write_bid) entry.bid.stale = 1;
        if (!write_ask) entry.ask.stale = 1;
      end
      entry.channel = message.channel;

      case (message.action)
        int'(ACT_QUOTE2): begin
          if (write_bid)
            write_side(entry.bid, message.bid_price, message.bid_size, generation, replayed);
          if (write_ask)
            write_side(entry.ask, message.ask_price, message.ask_size, generation, replayed);
          entry.halted = 0;
        end
        int'(ACT_QUOTE1): begin
          if (write_bid)
            write_side(entry.bid, message.bid_price, message.bid_size, generation, replayed);
          if (write_ask)
            write_side(entry.ask, message.bid_price, message.bid_size, generation, replayed);
          entry.halted = 0;
        end
        int'(ACT_CLEAR): begin
          if (write_bid) write_side(entry.bid, 0, 0, generation, replayed);
          if (write_ask) write_side(entry.ask, 0, 0, generation, replayed);
          entry.halted = 0;
        end
        int'(ACT_HALT): begin
          write_side(entry.bid, 0, 0, generation, replayed);
          write_side(entry.ask, 0, 0, generation, replayed);
          entry.halted = message.halted;
        end
        default: ;
      endcase
      entry.trigger = message;
    endfunction

    function void apply_op(ref entry_model_t entry, input tb_op op);
      case (op.kind)
        OP_FLIP: begin
          int slot = writer_slot(entry, op.channel);
          entry.writer_generation[slot]++;
          entry.writer_merge[slot] = 0;
        end
        OP_MERGE: entry.writer_merge[writer_slot(entry, op.channel)] = 1;
        OP_REUSE: ;
        OP_LIVE:  apply_message(entry, op.message, 0);
        OP_REPLAY: begin
          int slot = writer_slot(entry, op.channel);
          if (entry.writer_merge[slot] || op.generation != entry.writer_generation[slot]) begin
            // The book drops it, so a record naming it is a fault
            if (op.exact()) entry.valid = 0;
          end else begin
            apply_message(entry, op.message, 1);
          end
        end
        default:  ;
      endcase
    endfunction

    function bit side_live(side_model_t side, entry_model_t entry);
      for (int slot = 0; slot < entry.writers; slot++) begin
        if (entry.writer_channel[slot] == entry.channel)
          return !side.stale && side.generation == entry.writer_generation[slot] &&
              !entry.writer_merge[slot];
      end
      return 0;
    endfunction

    // CANDIDATE STATES OF ONE VENUE ENTRY AT ONE RECORD

    int writer_cache[int][$];  // channels that write an instrument's entry at a venue

    function void writers_of(int instrument, int venue, output int writers[$]);
      int key = instrument * MAX_VENUES + venue;
      if (!writer_cache.exists(key)) begin
        int found[$];
        if (by_instrument.exists(instrument)) begin
          foreach (by_instrument[instrument][i]) begin
            tb_message message = by_instrument[instrument][i];
            if (message.venue != venue || !message.effect) continue;
            if (!(message.channel inside {found})) found.push_back(message.channel);
          end
        end
        writer_cache[key] = found;
      end
      writers = writer_cache[key];
    endfunction

    // Stable insertion by first possible position
    function void insert_by_position(ref tb_op list[$], input tb_op op);
      int at = list.size();
      while (at > 0 && list[at-1].position_min > op.position_min) at--;
      list.insert(at, op);
    endfunction

    // Bounds on how many anchors (applied live and replayed operations) precede a floating one
    function void slot_bounds(const ref tb_op anchors[$], input tb_op floating, output int low,
                              output int high);
      low  = 0;
      high = anchors.size();
      foreach (anchors[k]) begin
        tb_op anchor = anchors[k];
        bit   must_precede = anchor.position_max < floating.position_min;
        bit   must_follow = anchor.exact() && floating.position_max <= anchor.position_min;
        if (anchor.kind == OP_LIVE && anchor.channel == floating.channel) begin
          // A resumed session runs on both sides of the token that ended it
          if (floating.old_session_index >= 0 &&
              anchor.session_index == floating.old_session_index &&
              anchor.session_index != floating.session_index) begin
            if (anchor.message.seq < longint'(floating.old_end)) must_precede = 1;
          end else begin
            if (anchor.session_index < floating.session_index) must_precede = 1;
            if (anchor.session_index > floating.session_index && floating.before_seq >= 0)
              must_follow = 1;
          end
          if (anchor.session_index == floating.session_index) begin
            if (floating.after_seq >= 0 && anchor.message.seq < longint'(floating.after_seq))
              must_precede = 1;
            if (floating.before_seq >= 0 && anchor.message.seq >= longint'(floating.before_seq))
              must_follow = 1;
          end
        end
        if (must_precede && k + 1 > low) low = k + 1;
        if (must_follow && k < high) high = k;
      end
    endfunction

    function entry_model_t simulate(const ref tb_op anchors[$], const ref tb_op floating[$],
                                    input int floats, const ref int slot[$]);
      entry_model_t entry = initial_entry();
      int next_float = 0;
      for (int k = 0; k <= anchors.size(); k++) begin
        while (next_float < floats && slot[next_float] == k) begin
          apply_op(entry, floating[next_float]);
          next_float++;
        end
        if (k < anchors.size()) apply_op(entry, anchors[k]);
      end
      return entry;
    endfunction

    // Every state the entry can hold at a record, given what is known of the operation order
    function void candidates_for(int instrument, int venue, int index,
                                 output entry_model_t candidates[$], output bit overflowed);
      int writers[$];
      tb_op live[$];
      tb_op floating[$];
      tb_op replay_sure[$];
      tb_op replay_maybe[$];
      int live_min = 0;
      int live_max = 0;
      int float_min = 0;
      int float_max = 0;
      candidates.delete();
      writers_of(instrument, venue, writers);
      overflowed = writers.size() > ENTRY_WRITERS;
      if (writers.size() == 0) begin
        candidates.push_back(initial_entry());
        return;
      end
      foreach (writers[w]) begin
        int channel = writers[w];
        if (live_ops[channel].exists(instrument))
          foreach (live_ops[channel][instrument][k])
          insert_by_position(live, live_ops[channel][instrument][k]);
        foreach (floating_ops[channel][f]) insert_by_position(floating, floating_ops[channel][f]);
        if (replay_ops[channel].exists(instrument)) begin
          foreach (replay_ops[channel][instrument][r]) begin
            tb_op op = replay_ops[channel][instrument][r];
            if (op.position_max <= index) replay_sure.push_back(op);
            else if (op.position_min <= index) replay_maybe.push_back(op);
          end
        end
      end
      foreach (live[k]) begin
        if (live[k].position_max <= index) live_min = k + 1;
        if (live[k].position_min <= index) live_max = k + 1;
      end
      foreach (floating[f]) begin
        if (floating[f].position_max <= index) float_min = f + 1;
        if (floating[f].position_min <= index) float_max = f + 1;
      end
      if (live_max < live_min) live_max = live_min;
      if (float_max < float_min) float_max = float_min;

      for (int applied = live_min; applied <= live_max; applied++) begin
        for (int variant = 0; variant < (replay_maybe.size() > 0 ? 2 : 1); variant++) begin
          tb_op anchors[$];
          tb_op extra  [$] = replay_sure;
          for (int k = 0; k < applied; k++) anchors.push_back(live[k]);
          if (variant == 1) foreach (replay_maybe[r]) extra.push_back(replay_maybe[r]);
          foreach (extra[r]) begin
            int at = anchors.size();
            foreach (anchors[k]) begin
              if (anchors[k].position_min > extra[r].position_min) begin
                at = k;
                break;
              end
            end
            anchors.insert(at, extra[r]);
          end
          for (int floats = float_min; floats <= float_max; floats++) begin
            int low[$];
            int high[$];
            int slot[$];
            bit more = 1;
            for (int f = 0; f < floats; f++) begin
              int bound_low, bound_high;
              slot_bounds(anchors, floating[f], bound_low, bound_high);
              if (bound_high < bound_low) bound_high = bound_low;
              low.push_back(bound_low);
              high.push_back(bound_high);
              slot.push_back(0);
            end

            // Odometer over monotone placements
            for (int f = 0; f < floats; f++) begin
              slot[f] = f > 0 && slot[f-1] > low[f] ? slot[f-1] : low[f];
              if (slot[f] > high[f]) more = 0;
            end
            while (more) begin
              entry_model_t entry = simulate(anchors, floating, floats, slot);
              if (entry.valid) candidates.push_back(entry);
              if (candidates.size() >= CANDIDATE_LIMIT) begin
                overflowed = 1;
                return;
              end
              more = 0;
              for (int f = floats - 1; f >= 0 && !more; f--) begin
                if (slot[f] < high[f]) begin
                  bit fits = 1;
                  slot[f]++;
                  for (int g = f + 1; g < floats; g++) begin
                    slot[g] = slot[g-1] > low[g] ? slot[g-1] : low[g];
                    if (slot[g] > high[g]) fits = 0;
                  end
                  more = fits;
                  if (!fits) begin
                    // Later operations cannot follow this one; try the next earlier slot
                    for (int g = f + 1; g < floats; g++) slot[g] = high[g];
                  end
                end
              end
            end
          end
        end
      end
    endfunction

    // CONSOLIDATED VIEW

    function view_t view_of(entry_model_t entries[MAX_VENUES]);
      view_t view = '0;
      for (int venue = 0; venue < VENUES; venue++) begin
        entry_model_t entry = entries[venue];
        bit live_bid = side_live(entry.bid, entry);
        bit live_ask = side_live(entry.ask, entry);
        view.stale_venues[venue] = !(live_bid && live_ask);
        if (entry.halted) continue;
        if (live_bid && entry.bid.size != 0) begin
          if (!view.bid_valid || entry.bid.price > view.bid_price) begin
            view.bid_valid = 1;
            view.bid_price = price_t'(entry.bid.price);
            view.bid_size = sum_t'(entry.bid.size);
            view.bid_venues = '0;
            view.bid_venues[venue] = 1;
          end else if (entry.bid.price == view.bid_price) begin
            view.bid_size += sum_t'(entry.bid.size);
            view.bid_venues[venue] = 1;
          end
        end
        if (live_ask && entry.ask.size != 0) begin
          if (!view.ask_valid || entry.ask.price < view.ask_price) begin
            view.ask_valid = 1;
            view.ask_price = price_t'(entry.ask.price);
            view.ask_size = sum_t'(entry.ask.size);
            view.ask_venues = '0;
            view.ask_venues[venue] = 1;
          end else if (entry.ask.price == view.ask_price) begin
            view.ask_size += sum_t'(entry.ask.size);
            view.ask_venues[venue] = 1;
          end
        end
      end
      view.locked  = view.bid_valid && view.ask_valid && view.bid_price == view.ask_price;
      view.crossed = view.bid_valid && view.ask_valid && view.bid_price > view.ask_price;
      return view;
    endfunction

    function bit view_matches(view_t view, record_t record);
      if (record.bid_valid != view.bid_valid || record.ask_valid != view.ask_valid) return 0;
      if (view.bid_valid && (record.bid_price != view.bid_price || record.bid_size != view.bid_size ||
                             record.bid_venues != view.bid_venues))
        return 0;
      if (view.ask_valid && (record.ask_price != view.ask_price || record.ask_size != view.ask_size ||
                             record.ask_venues != view.ask_venues))
        return 0;
      if (!view.bid_valid && record.bid_venues != 0) return 0;
      if (!view.ask_valid && record.ask_venues != 0) return 0;
      for (int venue = 0; venue < VENUES; venue++)
      if (record.stale_venues[venue] != view.stale_venues[venue]) return 0;
      if (record.locked != view.locked || record.crossed != view.crossed) return 0;
      return 1;
    endfunction

    function string view_text(view_t view);
      return $sformatf(
          "bid %0d:%0d x%0d v%02h ask %0d:%0d x%0d v%02h stale %02h l%0d c%0d",
          view.bid_valid,
          view.bid_price,
          view.bid_size,
          view.bid_venues,
          view.ask_valid,
          view.ask_price,
          view.ask_size,
          view.ask_venues,
          view.stale_venues,
          view.locked,
          view.crossed
      );
    endfunction

    function string record_text(record_t record);
      return $sformatf(
          "inst %0d ch %0d seq %0d reason %0d bid %0d:%0d x%0d v%02h ask %0d:%0d x%0d v%02h stale %02h l%0d c%0d",
          record.instrument,
          record.channel,
          record.seq,
          record.reason,
          record.bid_valid,
          record.bid_price,
          record.bid_size,
          record.bid_venues,
          record.ask_valid,
          record.ask_price,
          record.ask_size,
          record.ask_venues,
          record.stale_venues,
          record.locked,
          record.crossed
      );
    endfunction

    // Keeps one candidate per state the view can tell apart
    function void distinct_states(ref entry_model_t candidates[$]);
      entry_model_t kept[$];
      foreach (candidates[i]) begin
        bit seen = 0;
        foreach (kept[k]) begin
          if (same_view(kept[k], candidates[i])) begin
            seen = 1;
            break;
          end
        end
        if (!seen) kept.push_back(candidates[i]);
      end
      candidates = kept;
    endfunction

    function bit same_view(entry_model_t a, entry_model_t b);
      bit live_bid = side_live(a.bid, a);
      bit live_ask = side_live(a.ask, a);
      if (live_bid != side_live(b.bid, b) || live_ask != side_live(b.ask, b)) return 0;
      if (a.halted != b.halted) return 0;
      if (live_bid && (a.bid.price != b.bid.price || a.bid.size != b.bid.size)) return 0;
      if (live_ask && (a.ask.price != b.ask.price || a.ask.size != b.ask.size)) return 0;
      return 1;
    endfunction

    // Whether one venue's state agrees with the record on its own: its stale bit, and its sides
    // either at the best price with the venue in the mask or not reaching the best price
    function bit venue_agrees(entry_model_t entry, int venue, record_t record);
      bit live_bid = side_live(entry.bid, entry);
      bit live_ask = side_live(entry.ask, entry);
      bit bid_counts = !entry.halted && live_bid && entry.bid.size != 0;
      bit ask_counts = !entry.halted && live_ask && entry.ask.size != 0;
      if (record.stale_venues[venue] != !(live_bid && live_ask)) return 0;
      if (record.bid_venues[venue]) begin
        if (!bid_counts || entry.bid.price != longint'(record.bid_price)) return 0;
      end else if (bid_counts && (!record.bid_valid || entry.bid.price >= longint'(record.bid_price))) begin
        return 0;
      end
      if (record.ask_venues[venue]) begin
        if (!ask_counts || entry.ask.price != longint'(record.ask_price)) return 0;
      end else if (ask_counts && (!record.ask_valid || entry.ask.price <= longint'(record.ask_price))) begin
        return 0;
      end
      return 1;
    endfunction

    // Searches the candidate states of every venue for a choice that gives the record. Venues are
    // filtered one by one, and only the sizes at best tie them together.
    function int check_view(int index, record_t record, output view_t first_view);
      entry_model_t candidates[MAX_VENUES][$];
      entry_model_t agreeing[MAX_VENUES][$];
      entry_model_t chosen[MAX_VENUES];
      bit overflowed = 0;
      bit choices = 0;
      bit found = 0;
      longint combinations = 1;
      int in_mask[$];
      for (int venue = 0; venue < VENUES; venue++) begin
        bit venue_overflow;
        candidates_for(int'(record.instrument), venue, index, candidates[venue], venue_overflow);
        distinct_states(candidates[venue]);
        overflowed |= venue_overflow;
        if (candidates[venue].size() > 1) choices = 1;
        chosen[venue] = candidates[venue].size() > 0 ? candidates[venue][0] : initial_entry();
        foreach (candidates[venue][k])
        if (venue_agrees(candidates[venue][k], venue, record))
          agreeing[venue].push_back(candidates[venue][k]);
      end
      first_view = view_of(chosen);

      // Fields that follow from the record alone
      if (!record.bid_valid && (record.bid_venues != 0 || record.bid_size != 0 || record.bid_price != 0))
        return 0;
      if (!record.ask_valid && (record.ask_venues != 0 || record.ask_size != 0 || record.ask_price != 0))
        return 0;
      if (record.bid_valid && record.bid_venues == 0) return 0;
      if (record.ask_valid && record.ask_venues == 0) return 0;
      if (record.locked != (record.bid_valid && record.ask_valid && record.bid_price == record.ask_price))
        return 0;
      if (record.crossed != (record.bid_valid && record.ask_valid && record.bid_price > record.ask_price))
        return 0;
      for (int venue = VENUES; venue < MAX_VENUES; venue++)
      if (record.stale_venues[venue] || record.bid_venues[venue] || record.ask_venues[venue])
        return 0;

      for (int venue = 0; venue < VENUES; venue++) begin
        if (debug && agreeing[venue].size() == 0) begin
          $display("record %0d venue %0d: none of %0d states agrees", index, venue,
                   candidates[venue].size());
          foreach (candidates[venue][k])
          $display(
              "  state %0d: channel %0d bid %0d x%0d live %0d ask %0d x%0d live %0d halted %0d",
              k,
              candidates[venue][k].channel,
              candidates[venue][k].bid.price,
              candidates[venue][k].bid.size,
              side_live(
                  candidates[venue][k].bid, candidates[venue][k]
              ),
              candidates[venue][k].ask.price,
              candidates[venue][k].ask.size,
              side_live(
                  candidates[venue][k].ask, candidates[venue][k]
              ),
              candidates[venue][k].halted
          );
        end
        if (agreeing[venue].size() == 0) return overflowed ? 2 : 0;
        if (record.bid_venues[venue] || record.ask_venues[venue]) begin
          in_mask.push_back(venue);
          combinations *= agreeing[venue].size();
        end
      end
      if (combinations > COMBINATION_LIMIT) return 2;

      // Sizes at best
      for (longint combination = 0; combination < combinations && !found; combination++) begin
        longint rest = combination;
        longint unsigned bid_sum = 0;
        longint unsigned ask_sum = 0;
        foreach (in_mask[m]) begin
          entry_model_t entry = agreeing[in_mask[m]][rest%agreeing[in_mask[m]].size()];
          rest /= agreeing[in_mask[m]].size();
          if (record.bid_venues[in_mask[m]]) bid_sum += entry.bid.size;
          if (record.ask_venues[in_mask[m]]) ask_sum += entry.ask.size;
        end
        if (sum_t'(bid_sum) == record.bid_size && sum_t'(ask_sum) == record.ask_size) found = 1;
      end
      if (!found) return overflowed ? 2 : 0;
      return overflowed ? 3 : (choices ? 4 : 1);
    endfunction

    // FINAL VIEW OF AN INSTRUMENT, EVERY OPERATION APPLIED

    function view_t final_view(int instrument, output bit ambiguous);
      entry_model_t chosen[MAX_VENUES];
      ambiguous = 0;
      for (int venue = 0; venue < VENUES; venue++) begin
        entry_model_t candidates[$];
        bit overflowed;
        candidates_for(instrument, venue, records.size() + 1, candidates, overflowed);
        if (candidates.size() != 1 || overflowed) ambiguous = 1;
        chosen[venue] = candidates.size() > 0 ? candidates[0] : initial_entry();
      end
      return view_of(chosen);
    endfunction

    // RECORD TO MESSAGE

    function tb_message message_of_record(record_t record, bit replayed, longint valid_cycle);
      tb_message best = null;
      int channel = int'(record.channel);
      if (channel >= MAX_CASE_CHANNELS || !channels[channel].used) return null;
      foreach (sessions[channel][i]) begin
        string name = message_name(channel, sessions[channel][i], record.seq);
        tb_message message;
        bit eligible;
        if (!messages.exists(name)) continue;
        message = messages[name];
        eligible = replayed ? message.replay_cycle >= 0 && message.replay_cycle <= valid_cycle :
            message.offered && message.ingress <= valid_cycle;
        // A record comes only from a message that reaches the book with this instrument
        if (!message.effect || message.instrument != int'(record.instrument)) eligible = 0;
        if (!eligible) continue;
        if (message.live_records + message.replay_records == 0 &&
            stamp_fits(message, record.stamp, replayed, valid_cycle))
          return message;
        if (best == null || best.live_records + best.replay_records > 0) best = message;
      end
      return best;
    endfunction

    // Sessions can repeat a sequence number, so the record's stamp picks among the copies
    function bit stamp_fits(tb_message message, longint unsigned stamp, bit replayed,
                            longint valid_cycle);
      if (replayed) return replay_stamp_seen(message, stamp, valid_cycle);
      foreach (message.frame_starts[k])
      if (stamp >= ptp_at(message.frame_starts[k]) &&
          stamp <= ptp_at(message.frame_starts[k] + STAMP_LAST_CYCLE))
        return 1;
      return 0;
    endfunction

    // DELIVERIES IN AN ERA

    function bit line_admitted(int channel, int line);
      if (!channels[channel].enable) return 0;
      case (channels[channel].mode)
        int'(ARB_A_ONLY): return line == 0;
        int'(ARB_B_ONLY): return line == 1;
        3: return 0;
        default: return 1;
      endcase
    endfunction

    function void set_mode(int channel, longint cycle, bit enable, int mode);
      mode_cycle[channel].push_back(cycle);
      mode_enable[channel].push_back(enable);
      mode_value[channel].push_back(mode);
    endfunction

    // Admission under the mode in force when the frame started
    function bit line_admitted_at(int channel, int line, longint cycle);
      int latest = -1;
      foreach (mode_cycle[channel][k]) if (mode_cycle[channel][k] <= cycle) latest = k;
      if (latest < 0) return line_admitted(channel, line);
      if (!mode_enable[channel][latest]) return 0;
      case (mode_value[channel][latest])
        int'(ARB_A_ONLY): return line == 0;
        int'(ARB_B_ONLY): return line == 1;
        int'(ARB_FIRST): return 1;
        default: return 0;
      endcase
    endfunction

    longint unsigned session_base[string];
    longint unsigned session_first_end[string];  // end of the packet that started the session
    longint unsigned session_end[string];
    longint          session_first_cycle[string];

    function void gather_deliveries(longint era_start, longint era_end);
      session_base.delete();
      session_first_end.delete();
      session_end.delete();
      session_first_cycle.delete();
      foreach (message_list[i]) begin
        message_list[i].offered = 0;
        message_list[i].ingress = -1;
        message_list[i].first_in_packet = 0;
        message_list[i].ingress_header = -1;
        message_list[i].first_header = -1;
        message_list[i].frame_starts.delete();
        message_list[i].live_records   = 0;
        message_list[i].replay_records = 0;
        message_list[i].live_record    = -1;
        message_list[i].replay_cycle   = -1;
        message_list[i].replay_cycles.delete();
        message_list[i].replay_stamps.delete();
      end
      for (int port = 0; port < 4; port++) begin
        foreach (port_frames[port][index]) begin
          tb_frame frame = port_frames[port][index];
          int cut;
          int header;
          bit complete;
          string session_name;
          if (!frame.started || frame.beats_sent == 0) continue;
          if (frame.beat_cycle[0] < era_start || frame.beat_cycle[0] >= era_end) continue;
          if (frame.channel < 0) continue;
          if (!line_admitted_at(frame.channel, frame.line, frame.beat_cycle[0])) continue;
          complete = frame_clean(frame, era_end) && !frame.malformed;
          cut = frame.beats();
          if (frame.reset_cut) cut = frame.beats_sent - 1;
          if (frame.cut_beat >= 0) cut = frame.cut_beat;
          for (int beat = 0; beat < frame.beats_sent; beat++)
          if (frame.beat_cycle[beat] >= era_end && beat < cut) cut = beat;
          session_name =
              $sformatf("%0d/%0d", frame.channel, session_index(frame.channel, frame.session));
          if (complete) begin
            longint unsigned last = frame.seq + frame.count;
            longint done_cycle = frame.beat_cycle[frame.beats()-1];
            if (!session_first_cycle.exists(
                    session_name
                ) || done_cycle < session_first_cycle[session_name]) begin
              session_first_cycle[session_name] = done_cycle;
              session_base[session_name] = frame.seq;
              session_first_end[session_name] = last;
            end
            if (!session_end.exists(session_name) || last > session_end[session_name])
              session_end[session_name] = last;
          end
          header = (frame.payload_offset + layouts[channels[frame.channel].template_id].count_offset +
                    layouts[channels[frame.channel].template_id].count_bytes - 1) / 8;
          foreach (frame.message_offset[k]) begin
            tb_message message = messages[message_name(frame.channel, frame.session, frame.seq+k)];
            int last_beat = (frame.message_offset[k] + frame.message_bytes[k] - 1) / 8;
            if (header < frame.beats_sent && header < cut && frame.beat_cycle[header] < era_end &&
                (message.first_header < 0 || frame.beat_cycle[header] < message.first_header))
              message.first_header = frame.beat_cycle[header];
            if (last_beat >= cut || last_beat >= frame.beats_sent) continue;
            message.offered = 1;
            message.frame_starts.push_back(frame.beat_cycle[0]);
            if (message.ingress < 0 || frame.beat_cycle[last_beat] < message.ingress) begin
              message.ingress = frame.beat_cycle[last_beat];
              message.ingress_header = frame.beat_cycle[header];
              message.first_in_packet = k == 0;
            end
          end
        end
      end
      if (first_start_cut_through) first_packets_start(era_start, era_end);
      foreach (replays[r]) begin
        int channel = replays[r].channel;
        longint unsigned session, seq;
        int count;
        int offsets[$];
        int lengths[$];
        if (replays[r].last_cycle < era_start || replays[r].last_cycle >= era_end) continue;
        // A truncated or malformed replay still delivers the messages ahead of the fault
        void'(parse_payload(
            channel,
            replays[r].payload,
            0,
            replays[r].payload.size(),
            session,
            seq,
            count,
            offsets,
            lengths
        ));
        foreach (offsets[k]) begin
          string name = message_name(channel, session, seq + k);
          if (messages.exists(name)) begin
            tb_message message = messages[name];
            // Replay is cut-through, so a record can leave before the packet's last beat
            if (message.replay_cycle < 0 || replays[r].first_cycle < message.replay_cycle) begin
              message.replay_cycle = replays[r].first_cycle;
              message.replay_stamp = ptp_at(replays[r].first_cycle);
            end
            message.replay_cycles.push_back(replays[r].first_cycle);
            message.replay_stamps.push_back(ptp_at(replays[r].first_cycle));
          end
        end
      end
    endfunction

    // A channel's first packet starts its session cut-through. When it aborts after its first
    // message was delivered, the session stays and starts at the packet's first sequence. When it
    // delivers nothing and no other header of its session comes before the abort is reported,
    // the start is undone and the next packet starts the session.
    localparam longint REPORT_CYCLES = 16;

    function bit frame_delivers_first(tb_frame frame);
      int cut = frame.beats();
      if (frame.message_offset.size() == 0) return 0;
      if (frame.reset_cut) cut = frame.beats_sent - 1;
      if (frame.cut_beat >= 0) cut = frame.cut_beat;
      return (frame.message_offset[0] + frame.message_bytes[0] - 1) / 8 < cut &&
          (frame.message_offset[0] + frame.message_bytes[0] - 1) / 8 < frame.beats_sent;
    endfunction

    // A frame sent whole without an abort mark before the era ends
    function bit frame_clean(tb_frame frame, longint era_end);
      return frame.finished && !frame.reset_cut && frame.cut_beat < 0 &&
          frame.beat_cycle[frame.beats()-1] < era_end;
    endfunction

    function longint header_word_cycle(tb_frame frame);
      layout_t layout = layouts[channels[frame.channel].template_id];
      int beat = (frame.payload_offset + layout.count_offset + layout.count_bytes - 1) / 8;
      return beat < frame.beats_sent ? frame.beat_cycle[beat] : -1;
    endfunction

    function void first_packets_start(longint era_start, longint era_end);
      tb_frame ordered[int][$];
      for (int port = 0; port < 4; port++) begin
        foreach (port_frames[port][index]) begin
          tb_frame frame = port_frames[port][index];
          if (!frame.started || frame.beats_sent == 0 || frame.channel < 0) continue;
          if (frame.beat_cycle[0] < era_start || frame.beat_cycle[0] >= era_end) continue;
          if (!line_admitted_at(frame.channel, frame.line, frame.beat_cycle[0])) continue;
          ordered[frame.channel].push_back(frame);
        end
      end
      foreach (ordered[channel]) begin
        tb_frame start = null;
        ordered[channel].sort() with (item.beat_cycle[0]);
        foreach (ordered[channel][f]) begin
          tb_frame frame = ordered[channel][f];
          longint report;
          bit undone = 1;
          if (frame.count == 0) break;
          if (frame_delivers_first(frame)) begin
            start = frame;
            break;
          end
          report = frame.beat_cycle[frame.beats_sent-1] + REPORT_CYCLES;
          foreach (ordered[channel][g]) begin
            tb_frame other = ordered[channel][g];
            longint header = header_word_cycle(other);
            if (g != f && other.session == frame.session && header >= 0 && header < report)
              undone = 0;
          end
          if (!undone) begin
            start = frame;
            break;
          end
        end
        if (start != null) begin
          string name = $sformatf("%0d/%0d", channel, session_index(channel, start.session));
          session_base[name] = start.seq;
          session_first_end[name] = start.seq + start.count;
          if (!session_end.exists(name) || session_end[name] < start.seq + start.count)
            session_end[name] = start.seq + start.count;
        end
      end
    endfunction

    // POSITIONS

    // Index of the first record accepted after a cycle
    function int first_record_after(longint cycle);
      int low = 0;
      int high = records.size();
      while (low < high) begin
        int middle = (low + high) / 2;
        if (records[middle].accept_cycle > cycle) high = middle;
        else low = middle + 1;
      end
      return low;
    endfunction

    function int first_record_valid_at(longint cycle);
      foreach (records[i]) if (records[i].valid_cycle >= cycle) return i;
      return records.size();
    endfunction

    function bit in_declared(int channel, int index_of_session, longint unsigned seq);
      foreach (ranges[r]) begin
        if (ranges[r].channel == channel && ranges[r].session_index == index_of_session &&
            seq >= ranges[r].lo && seq < ranges[r].hi)
          return 1;
      end
      return 0;
    endfunction

    // EVENTS

    function string event_text(event_t event_beat);
      return $sformatf(
          "kind %0d ch %0d lo %0d hi %0d session %0h epoch %0d flags %02h",
          event_beat.kind,
          event_beat.channel,
          event_beat.lo,
          event_beat.hi,
          event_beat.session,
          event_beat.epoch,
          event_beat.flags
      );
    endfunction

    int token_generation[MAX_CASE_CHANNELS];  // epoch flips the events have shown
    bit follow_pending[MAX_CASE_CHANNELS];
    tb_op follow_op[MAX_CASE_CHANNELS];
    tb_op last_flip[MAX_CASE_CHANNELS];
    tb_op last_token;  // the token add_token made last

    // Event flags: cause, outcome, late and at-cap
    function int event_cause(event_t event_beat);
      return int'(event_beat.flags[6:4]);
    endfunction

    function int event_outcome(event_t event_beat);
      return int'(event_beat.flags[3:2]);
    endfunction

    function bit event_late(event_t event_beat);
      return event_beat.flags[1];
    endfunction

    // Adds the token an event reports; the follow-up flip of a merged pass is placed by the epochs
    function void add_token(int channel, int event_index, event_t event_beat, int index_of_session,
                            longint after_seq, longint before_seq);
      tb_op token = new();
      int   outcome = event_outcome(event_beat);
      token.channel = channel;
      token.session_index = index_of_session;
      token.after_seq = int'(after_seq);
      token.before_seq = int'(before_seq);
      token.position_min = 0;
      token.position_max = first_record_after(events[event_index].accept_cycle);
      last_token = token;
      event_notes[event_index].outcome = outcome;
      if (follow_pending[channel] &&
          (outcome == int'(OUTCOME_FLIP) || int'(event_beat.epoch) != token_generation[channel] % 2)) begin
        if (follow_op[channel].position_max > token.position_max)
          follow_op[channel].position_max = token.position_max;
        follow_pending[channel] = 0;
        last_flip[channel] = follow_op[channel];
        token_generation[channel]++;
      end
      case (outcome)
        int'(OUTCOME_FLIP): begin
          token.kind = OP_FLIP;
          token_generation[channel]++;
          last_flip[channel] = token;
          floating_ops[channel].push_back(token);
        end
        int'(OUTCOME_MERGE): begin
          token.kind = OP_MERGE;
          floating_ops[channel].push_back(token);
          if (follow_pending[channel]) begin
            // The epoch has not flipped yet, so the end of the pass comes after this token
            foreach (floating_ops[channel][k]) begin
              if (floating_ops[channel][k] == follow_op[channel]) begin
                floating_ops[channel].delete(k);
                break;
              end
            end
            floating_ops[channel].push_back(follow_op[channel]);
          end else begin
            // The flip at the end of the pass, no earlier than one full walk after the pass began
            tb_op follow = new();
            follow.kind = OP_FLIP;
            follow.channel = channel;
            follow.session_index = index_of_session;
            follow.pass_flip = last_flip[channel];
            follow.position_min = 0;
            follow.position_max = records.size() + 1;
            floating_ops[channel].push_back(follow);
            follow_op[channel] = follow;
            follow_pending[channel] = 1;
          end
        end
        int'(OUTCOME_REUSE): ;
        default: fail({"event with an unknown outcome: ", event_text(event_beat)});
      endcase
      if (!follow_pending[channel] && int'(event_beat.epoch) != token_generation[channel] % 2)
        fail($sformatf(
             "event epoch %0d does not follow the outcomes reported so far: %s",
             event_beat.epoch,
             event_text(
                 event_beat
             )
             ));
    endfunction

    longint unsigned reported_end[string];  // end reported for an ended session

    function void process_events();
      longint unsigned session_named[int];  // last session each channel's session event named
      reported_end.delete();
      ranges.delete();
      event_notes.delete();
      foreach (floating_ops[c]) begin
        floating_ops[c].delete();
        token_generation[c] = 0;
        follow_pending[c] = 0;
        follow_op[c] = null;
        last_flip[c] = null;
      end
      foreach (events[i]) begin
        event_t event_beat = event_t'(events[i].data);
        int channel = int'(event_beat.channel);
        int index_of_session;
        event_note_t note;
        note.kind = int'(event_beat.kind);
        note.channel = channel;
        note.lo = longint'(event_beat.lo);
        note.hi = longint'(event_beat.hi);
        note.outcome = -1;
        note.accept_cycle = events[i].accept_cycle;
        event_notes.push_back(note);
        if (debug)
          $display(
              "event %0d at %0d (record %0d): %s outcome %0d",
              i,
              events[i].accept_cycle,
              first_record_after(
                  events[i].accept_cycle
              ),
              event_text(
                  event_beat
              ),
              event_outcome(
                  event_beat
              )
          );
        if (channel >= MAX_CASE_CHANNELS || !channels[channel].used) begin
          fail({"event for an unused channel: ", event_text(event_beat)});
          continue;
        end
        index_of_session = session_index(channel, event_beat.session);
        case (event_beat.kind)
          EVENT_DECLARED: begin
            range_t range;
            bit shares_token = 0;
            events_declared++;
            if (event_beat.lo >= event_beat.hi)
              fail({"empty declared range: ", event_text(event_beat)});
            foreach (ranges[r]) begin
              if (ranges[r].channel == channel && ranges[r].session_index == index_of_session &&
                  event_beat.lo < ranges[r].hi && ranges[r].lo < event_beat.hi)
                fail({"declared range overlaps an earlier one: ", event_text(event_beat)});
            end
            // A late abort declared at once shares the token of its EVENT_LATE_ABORT
            if (event_late(
                    event_beat
                ) && i > 0 && event_notes[i-1].kind == int'(EVENT_LATE_ABORT) && event_notes[
                    i-1].channel == channel && event_notes[i-1].lo == longint'(event_beat.lo))
              shares_token = 1;
            if (shares_token) event_notes[i].outcome = event_notes[i-1].outcome;
            else
              add_token(channel, i, event_beat, index_of_session, longint'(event_beat.lo),
                        event_late(event_beat) ? -1 : longint'(event_beat.hi));
            range.channel = channel;
            range.session_index = index_of_session;
            range.lo = longint'(event_beat.lo);
            range.hi = longint'(event_beat.hi);
            range.generation = event_notes[i].outcome == int'(OUTCOME_MERGE) ? -1 :
                token_generation[channel];
            range.requested = 0;
            range.closed = 0;
            range.session_range = 0;
            range.close_cycle = -1;
            range.open_cycle = events[i].valid_cycle;

            // A reused epoch extends the open record that ends where the range starts
            if (event_notes[i].outcome == int'(OUTCOME_REUSE) &&
                info_at_cycle(channel, events[i].accept_cycle).replay) begin
              foreach (ranges[r]) begin
                if (ranges[r].channel == channel && !ranges[r].closed && !ranges[r].session_range &&
                    ranges[r].requested && ranges[r].session_index == index_of_session &&
                    ranges[r].generation == range.generation && ranges[r].hi == range.lo) begin
                  ranges[r].hi = range.hi;
                  range.closed = 1;
                  break;
                end
              end
            end
            if (!range.closed) ranges.push_back(range);
          end
          EVENT_REQUEST: begin
            // The first request names the whole record. After a replay packet was cut short at k,
            // or a reused epoch extended the record from k, it asks for [k, hi) of the record.
            bit found = 0;
            events_request++;
            if (!info_at_cycle(channel, events[i].accept_cycle).replay)
              fail({"request with replay off: ", event_text(event_beat)});
            foreach (ranges[r]) begin
              if (ranges[r].channel != channel || ranges[r].closed || ranges[r].session_range ||
                  ranges[r].session_index != index_of_session || event_beat.hi != ranges[r].hi)
                continue;
              if (ranges[r].requested ? event_beat.lo < ranges[r].lo || event_beat.lo >= ranges[r].hi :
                  event_beat.lo != ranges[r].lo)
                continue;
              ranges[r].requested = 1;
              found = 1;
              if (ranges[r].generation % 2 != int'(event_beat.epoch))
                fail({"request epoch differs from its token's: ", event_text(event_beat)});
              break;
            end
            if (!found) fail({"request without a declared range: ", event_text(event_beat)});
          end
          EVENT_RECOVERED: begin
            bit found = 0;
            events_recovered++;
            foreach (ranges[r]) begin
              if (ranges[r].channel == channel && !ranges[r].closed && ranges[r].requested &&
                  event_beat.lo == ranges[r].lo && event_beat.hi == ranges[r].hi) begin
                ranges[r].closed = 1;
                ranges[r].close_cycle = events[i].accept_cycle;
                found = 1;
                break;
              end
            end
            if (!found) fail({"recovered without an open record: ", event_text(event_beat)});
          end
          EVENT_ABANDONED: begin
            bit found = 0;
            int cause = event_cause(event_beat);
            events_abandoned++;
            if (cause == CAUSE_REPLAY_CUT) begin
              // The cut part [k, e) of a replay packet that later packets of its record passed.
              // The record stays open.
              foreach (ranges[r]) begin
                if (ranges[r].channel == channel && !ranges[r].closed && ranges[r].requested &&
                    !ranges[r].session_range && ranges[r].session_index == index_of_session &&
                    event_beat.lo >= ranges[r].lo && event_beat.hi <= ranges[r].hi &&
                    event_beat.lo < event_beat.hi)
                  found = 1;
              end
              if (!found) fail({"replay cut outside an open record: ", event_text(event_beat)});
            end else if (cause == CAUSE_OLD_SESSION) begin
              // A reported range of its own, belonging to the old session it names
              range_t range;
              if (event_beat.lo >= event_beat.hi)
                fail({"empty old-session range: ", event_text(event_beat)});
              foreach (ranges[r]) begin
                if (ranges[r].channel == channel && ranges[r].session_index == index_of_session &&
                    event_beat.lo < ranges[r].hi && ranges[r].lo < event_beat.hi)
                  fail({"old-session range overlaps a reported one: ", event_text(event_beat)});
              end
              range.channel = channel;
              range.session_index = index_of_session;
              range.lo = longint'(event_beat.lo);
              range.hi = longint'(event_beat.hi);
              range.generation = -1;
              range.requested = 0;
              range.closed = 1;
              range.session_range = 1;
              range.close_cycle = events[i].accept_cycle;
              range.open_cycle = events[i].valid_cycle;
              ranges.push_back(range);
              begin
                string name = $sformatf("%0d/%0d", channel, index_of_session);
                if (!reported_end.exists(name) || event_beat.hi > reported_end[name])
                  reported_end[name] = event_beat.hi;
              end
            end else begin
              foreach (ranges[r]) begin
                if (ranges[r].channel == channel && !ranges[r].closed && !ranges[r].session_range &&
                    event_beat.lo == ranges[r].lo && event_beat.hi == ranges[r].hi) begin
                  ranges[r].closed = 1;
                  ranges[r].close_cycle = events[i].accept_cycle;
                  found = 1;
                  if (info_at_cycle(channel, events[i].accept_cycle).replay ?
                      cause == CAUSE_REPLAY_OFF :
                      !(cause == CAUSE_REPLAY_OFF || cause == CAUSE_MERGED))
                    fail({
                         "abandon cause does not match the replay setting: ", event_text(event_beat)
                         });
                  if (cause == CAUSE_TIMEOUT && channels[channel].timeout == 0)
                    fail({"timeout abandon with the timeout disabled: ", event_text(event_beat)});
                  break;
                end
              end
              if (!found) fail({"abandon without an open range: ", event_text(event_beat)});
            end
          end
          EVENT_LATE_ABORT: begin
            // The rest of the packet follows the token unless it was declared at once, when later
            // packets were already admitted ahead of it
            bit declared_at_once = 0;
            events_late_abort++;
            if (event_beat.lo > event_beat.hi)
              fail({"late abort range reversed: ", event_text(event_beat)});
            for (int later = i + 1; later < events.size() && later <= i + 4; later++) begin
              event_t next_beat = event_t'(events[later].data);
              if (next_beat.kind == EVENT_DECLARED && next_beat.channel == event_beat.channel &&
                  next_beat.lo == event_beat.lo && event_late(
                      next_beat
                  ))
                declared_at_once = 1;
            end
            add_token(channel, i, event_beat, index_of_session, longint'(event_beat.lo),
                      declared_at_once ? -1 : longint'(event_beat.lo));
          end
          EVENT_SESSION: begin
            // Earlier sessions precede the token and the new one follows it. A session that was
            // ended before resumes from the end reported for it.
            string name = $sformatf("%0d/%0d", channel, index_of_session);
            longint unsigned first = session_base.exists(name) ? session_base[name] : 0;
            if (reported_end.exists(name)) first = reported_end[name];
            events_session++;
            if (event_beat.lo != event_beat.hi)
              fail({"session event with a range: ", event_text(event_beat)});
            else if ((session_base.exists(name) || reported_end.exists(name)) &&
                     event_beat.lo != first)
              fail($sformatf(
                   "session event does not give the first sequence %0d: %s",
                   first,
                   event_text(
                       event_beat
                   )
                   ));
            last_token = null;
            add_token(channel, i, event_beat, index_of_session, longint'(event_beat.lo),
                      longint'(event_beat.lo));
            if (last_token != null && i + 1 < events.size()) begin
              event_t end_beat = event_t'(events[i+1].data);
              if (end_beat.kind == EVENT_SESSION_END && end_beat.channel == event_beat.channel) begin
                last_token.old_session_index = session_index(channel, end_beat.session);
                last_token.old_end = int'(end_beat.lo);
              end
            end

            // A change from an older session is a two-beat event
            begin
              bit second_beat = 0;
              if (i + 1 < events.size()) begin
                event_t next_beat = event_t'(events[i+1].data);
                second_beat = next_beat.kind == EVENT_SESSION_END && next_beat.channel == event_beat.channel;
                if (second_beat && session_named.exists(channel) &&
                    next_beat.session != session_named[channel])
                  fail({"session end does not name the old session: ", event_text(next_beat)});
              end
              if (session_named.exists(channel) && !second_beat)
                fail({"session change without its session end beat: ", event_text(event_beat)});
              session_named[channel] = event_beat.session;
            end
          end
          EVENT_SESSION_END: begin
            // Second beat of a session change: the old session and its end
            string name = $sformatf("%0d/%0d", channel, index_of_session);
            event_t first_beat = i > 0 ? event_t'(events[i-1].data) : '0;
            if (i == 0 || first_beat.kind != EVENT_SESSION || int'(first_beat.channel) != channel ||
                first_beat.session == event_beat.session)
              fail({"session end not right after its session event: ", event_text(event_beat)});
            if (event_beat.lo != event_beat.hi)
              fail({"session end with a range: ", event_text(event_beat)});
            else if (session_end.exists(name) &&
                     (event_beat.lo > session_end[name] || event_beat.lo < session_base[name]))
              fail({"session end outside the old session's sequences: ", event_text(event_beat)});
            if (!reported_end.exists(name) || event_beat.lo > reported_end[name])
              reported_end[name] = event_beat.lo;
          end
          default: fail({"unknown event kind: ", event_text(event_beat)});
        endcase
      end
    endfunction

    // SESSION RULES
    // A packet of the previous session with a count, on the line that started the current
    // session and with s at or below the previous session's reported end, resumes it: at its
    // header when the previous session never took hold, and at its clean last beat when it did.
    // A live packet is decided some cycles after its header word, and can first wait for one
    // frame of the other line, so a packet within DECISION_SLACK of a session change is not
    // judged against either side of it.
    localparam longint DECISION_SLACK = 400;
    localparam longint EVENT_SLACK = 10000;  // a decision to its session event on the stream

    // Cycle from which a packet of the previous session can resume it
    function longint resume_cycle(tb_frame frame, bit held);
      return held ? frame.beat_cycle[frame.beats()-1] : header_word_cycle(frame);
    endfunction

    // Packets with a count that the channel decided in the era
    function void decided_frames(int channel, output tb_frame frames[$]);
      frames.delete();
      for (int port = 0; port < 4; port++) begin
        foreach (port_frames[port][index]) begin
          tb_frame frame = port_frames[port][index];
          if (frame.channel != channel || !frame.started || frame.beats_sent == 0) continue;
          if (frame.count == 0 || header_word_cycle(frame) < 0) continue;
          if (frame.beat_cycle[0] < era_first || frame.beat_cycle[0] >= era_last) continue;
          if (!line_admitted_at(channel, frame.line, frame.beat_cycle[0])) continue;
          frames.push_back(frame);
        end
      end
    endfunction

    function void session_steps(int channel, output session_step_t steps[$]);
      steps.delete();
      foreach (events[i]) begin
        event_t beat = event_t'(events[i].data);
        session_step_t step;
        if (int'(beat.channel) != channel || beat.kind != EVENT_SESSION) continue;
        step.session_index = session_index(channel, beat.session);
        step.first = beat.lo;
        step.old_index = -1;
        step.old_end = 0;
        step.old_held = 0;
        step.resume = 0;
        step.line = -1;
        step.earliest = era_first;
        step.accept_cycle = events[i].accept_cycle;
        if (i + 1 < events.size()) begin
          event_t end_beat = event_t'(events[i+1].data);
          if (end_beat.kind == EVENT_SESSION_END && int'(end_beat.channel) == channel) begin
            step.old_index = session_index(channel, end_beat.session);
            step.old_end = end_beat.lo;
          end
        end

        // A restart in the same session keeps the previous session as it was
        if (step.old_index == step.session_index) step.old_index = -1;
        if (steps.size() > 0 && step.old_index >= 0) begin
          step.old_held = steps[steps.size()-1].session_index == step.old_index;
          step.resume = step.old_held && steps[steps.size()-1].old_index == step.session_index;
        end
        steps.push_back(step);
      end
    endfunction

    // First live record of a session's sequences in [lo, hi), or the end of time
    function longint first_record_of(int channel, int index_of_session, longint unsigned lo,
                                     longint unsigned hi);
      longint first = 64'h7FFF_FFFF_FFFF_FFFF;
      for (longint unsigned seq = lo; seq < hi; seq++) begin
        string name = message_name(channel, sessions[channel][index_of_session], seq);
        if (!messages.exists(name) || messages[name].live_record < 0) continue;
        if (records[messages[name].live_record].valid_cycle < first)
          first = records[messages[name].live_record].valid_cycle;
      end
      return first;
    endfunction

    // Packets that may have caused session event k, and the line and cycle of the earliest
    function void step_causes(int channel, const ref tb_frame frames[$],
                              ref session_step_t steps[$], input int k);
      session_step_t previous;
      tb_frame causes[$];
      longint decided[$];
      bit held = 0;
      int first = -1;
      if (k > 0) previous = steps[k-1];
      if (steps[k].resume) held = previous.old_held;
      foreach (frames[f]) begin
        tb_frame frame = frames[f];
        longint at;
        if (session_index(channel, frame.session) != steps[k].session_index) continue;
        if (steps[k].resume) begin
          if (frame.seq > steps[k].first || (previous.line >= 0 && frame.line != previous.line))
            continue;
          if (held && !frame_clean(frame, era_last)) continue;
          at = resume_cycle(frame, held);

          // Messages kept from a held resume reach decode only after its last beat
          if (held && at >= first_record_of(channel, steps[k].session_index, steps[k].first,
                                            frame.seq + longint'(frame.count)))
            continue;
        end else begin
          if (frame.seq != steps[k].first) continue;
          at = header_word_cycle(frame);
        end
        if (at >= steps[k].accept_cycle) continue;
        if (k > 0 && at + DECISION_SLACK <= previous.earliest) continue;
        causes.push_back(frame);
        decided.push_back(at);
      end
      if (causes.size() == 0) begin
        if (steps[k].resume)
          fail($sformatf(
               "channel %0d resumed session %0h at %0d with no packet that may resume it",
               channel,
               sessions[channel][steps[k].session_index],
               steps[k].first
               ));
        if (k > 0) steps[k].earliest = previous.earliest;
        return;
      end
      foreach (causes[c]) if (first < 0 || decided[c] < decided[first]) first = c;
      steps[k].earliest = decided[first];
      steps[k].line = causes[first].line;

      // Either line may have started it when the other line's copy was close behind
      foreach (causes[c]) begin
        if (causes[c].line == causes[first].line) continue;
        if (decided[c] < decided[first] + DECISION_SLACK || !frame_clean(causes[first], era_last))
          steps[k].line = -1;
      end
    endfunction

    // Every packet that the rule makes resume the previous session must be followed by its resume
    function void check_session_rules();
      for (int channel = 0; channel < MAX_CASE_CHANNELS; channel++) begin
        session_step_t steps[$];
        tb_frame frames[$];
        if (!channels[channel].used) continue;
        session_steps(channel, steps);
        if (steps.size() == 0) continue;
        decided_frames(channel, frames);
        foreach (steps[k]) step_causes(channel, frames, steps, k);
        foreach (steps[k]) begin
          longint next_change = k + 1 < steps.size() ? steps[k+1].earliest : era_last - EVENT_SLACK;
          bit held = steps[k].old_held;
          if (steps[k].old_index < 0 || steps[k].line < 0) continue;
          foreach (frames[f]) begin
            tb_frame frame = frames[f];
            longint at;
            if (session_index(channel, frame.session) != steps[k].old_index) continue;
            if (frame.line != steps[k].line || frame.seq > steps[k].old_end) continue;
            if (held && (!frame_clean(frame, era_last) || frame.malformed)) continue;
            at = resume_cycle(frame, held);
            if (at <= steps[k].accept_cycle || at + DECISION_SLACK >= next_change) continue;
            fail($sformatf(
                 "channel %0d [%0d, %0d) of session %0h on line %0d did not resume it from %0d",
                 channel,
                 frame.seq,
                 frame.seq + longint'(frame.count),
                 frame.session,
                 frame.line,
                 steps[k].old_end
                 ));
          end
        end
      end
    endfunction

    // LIVE AND REPLAY OPERATIONS

    function void build_operations();
      foreach (live_ops[c]) live_ops[c].delete();
      foreach (replay_ops[c]) replay_ops[c].delete();
      exact_ops.delete();
      foreach (message_list[i]) begin
        tb_message message = message_list[i];
        string session_name = $sformatf("%0d/%0d", message.channel, message.session_index);
        tb_op op;
        if (!message.effect) continue;
        if (message.live_records == 0) begin
          if (!message.offered) continue;
          if (!session_base.exists(session_name)) continue;
          if (message.seq < session_base[session_name] || message.seq >= session_end[session_name])
            continue;
          if (in_declared(message.channel, message.session_index, message.seq)) continue;
        end
        if (message.live_record >= 0) begin
          op = record_op[message.live_record];
        end else begin
          op = new();
          op.kind = OP_LIVE;
          op.channel = message.channel;
          op.message = message;
          op.session_index = message.session_index;
          op.position_min = message.ingress >= 0 ? first_record_after(message.ingress) : 0;
          op.position_max = records.size() + 1;
        end
        live_ops[message.channel][message.instrument].push_back(op);
      end

      // Stream order, then positions: exact from records, bounded by neighbours otherwise
      foreach (live_ops[c]) begin
        foreach (live_ops[c][instrument]) begin
          live_ops[c][instrument].sort() with ({item.session_index, item.message.seq});
        end
      end
      foreach (record_op[i]) begin
        if (record_op[i] != null) begin
          record_op[i].position_min = i;
          record_op[i].position_max = i;
        end
      end
      if (debug)
        foreach (session_base[name])
        $display(
            "session %s: base %0d first end %0d end %0d",
            name,
            session_base[name],
            session_first_end[name],
            session_end[name]
        );
      foreach (live_ops[c]) begin
        foreach (live_ops[c][instrument]) begin
          int size = live_ops[c][instrument].size();
          for (int k = 1; k < size; k++) begin
            if (live_ops[c][instrument][k].position_min < live_ops[c][instrument][k-1].position_min)
              live_ops[c][instrument][k].position_min = live_ops[c][instrument][k-1].position_min;
          end
          for (int k = size - 2; k >= 0; k--) begin
            if (live_ops[c][instrument][k].position_max > live_ops[c][instrument][k+1].position_max)
              live_ops[c][instrument][k].position_max = live_ops[c][instrument][k+1].position_max;
          end
        end
      end

      // Tokens follow the last live record before them
      foreach (floating_ops[c]) begin
        foreach (floating_ops[c][f]) begin
          tb_op token = floating_ops[c][f];
          foreach (live_ops[c][instrument]) begin
            foreach (live_ops[c][instrument][k]) begin
              tb_op op = live_ops[c][instrument][k];
              if (!op.exact()) continue;
              if (token.after_seq >= 0 && op.session_index == token.session_index &&
                  op.message.seq < longint'(token.after_seq) && op.position_min + 1 > token.position_min)
                token.position_min = op.position_min + 1;
              if (token.before_seq >= 0 && op.session_index == token.session_index &&
                  op.message.seq >= longint'(token.before_seq) && op.position_min < token.position_max)
                token.position_max = op.position_min;
            end
          end
          if (f > 0 && floating_ops[c][f-1].position_min > token.position_min)
            token.position_min = floating_ops[c][f-1].position_min;
          if (token.pass_flip != null) begin
            // A pass walks every instrument, one step per idle book slot at most every two cycles
            longint flip_cycle = token.pass_flip.position_min > 0 ?
                records[token.pass_flip.position_min-1].valid_cycle : 0;
            int earliest = first_record_valid_at(flip_cycle + PASS_CYCLES_MIN);
            if (earliest > token.position_min) token.position_min = earliest;
          end
          if (token.position_max < token.position_min) token.position_max = token.position_min;
        end
      end

      foreach (record_op[i]) begin
        if (record_op[i] != null)
          exact_ops[record_op[i].message.instrument].push_back(record_op[i]);
      end
    endfunction

    // Replayed messages, each with the generation of the gap record it belongs to
    function void build_replays(longint era_start, longint era_end);
      foreach (replays[r]) begin
        int channel = replays[r].channel;
        longint unsigned session, seq;
        int count;
        int offsets[$];
        int lengths[$];
        if (replays[r].last_cycle < era_start || replays[r].last_cycle >= era_end) continue;
        void'(parse_payload(
            channel,
            replays[r].payload,
            0,
            replays[r].payload.size(),
            session,
            seq,
            count,
            offsets,
            lengths
        ));
        foreach (offsets[k]) begin
          string name = message_name(channel, session, seq + k);
          tb_message message;
          tb_op op;
          int generation = -2;
          if (!messages.exists(name)) continue;
          message = messages[name];
          if (!message.effect) continue;
          foreach (ranges[g]) begin
            if (ranges[g].channel == channel && ranges[g].session_index == message.session_index &&
                message.seq >= ranges[g].lo && message.seq < ranges[g].hi)
              generation = ranges[g].generation;
          end
          op = new();
          op.kind = OP_REPLAY;
          op.channel = channel;
          op.message = message;
          op.session_index = message.session_index;
          op.generation = generation;
          op.position_min = first_record_after(replays[r].first_cycle);
          op.position_max = records.size() + 1;
          replay_ops[channel][message.instrument].push_back(op);
        end
      end
      // A record names the latest presentation before it
      foreach (record_op[i]) begin
        tb_op named = record_op[i];
        tb_op best = null;
        if (named == null || named.kind != OP_REPLAY) continue;
        if (!replay_ops[named.channel].exists(named.message.instrument)) continue;
        foreach (replay_ops[named.channel][named.message.instrument][k]) begin
          tb_op op = replay_ops[named.channel][named.message.instrument][k];
          if (op.message == named.message && op.position_min <= i && !op.exact()) best = op;
        end
        if (best != null) begin
          best.position_min = i;
          best.position_max = i;
          record_op[i] = best;
        end else begin
          named.position_min = i;
          named.position_max = i;
          named.generation   = -2;
          replay_ops[named.channel][named.message.instrument].push_back(named);
        end
      end
    endfunction

    // ERA CHECK

    function void clear_results();
      errors = 0;
      records_checked = 0;
      records_ambiguous = 0;
      records_skipped = 0;
      events_declared = 0;
      events_request = 0;
      events_recovered = 0;
      events_abandoned = 0;
      events_late_abort = 0;
      events_session = 0;
      sequences_applied = 0;
      sequences_missing = 0;
    endfunction

    // Checks every record and event accepted in [era_start, era_end) against the feed delivered then
    function void check_era(const ref stream_beat_t all_records[$],
                            const ref stream_beat_t all_events[$], input longint era_start,
                            input longint era_end, input bit check_views = 1,
                            input bit completeness = 1);
      records.delete();
      events.delete();
      record_fields.delete();
      record_op.delete();
      record_trigger.delete();
      foreach (all_records[i]) begin
        if (all_records[i].accept_cycle >= era_start && all_records[i].accept_cycle < era_end)
          records.push_back(all_records[i]);
      end
      foreach (all_events[i]) begin
        if (all_events[i].accept_cycle >= era_start && all_events[i].accept_cycle < era_end)
          events.push_back(all_events[i]);
      end
      era_first = era_start;
      era_last  = era_end;
      gather_deliveries(era_start, era_end);

      // Records to the messages they name
      foreach (records[i]) begin
        record_t record = record_t'(records[i].data);
        tb_op op = null;
        tb_message trigger = null;
        record_fields.push_back(record);
        if (record.reason == REASON_UPDATE || record.reason == REASON_REPLAY) begin
          bit replayed = record.reason == REASON_REPLAY;
          tb_message message = message_of_record(record, replayed, records[i].valid_cycle);
          if (message == null) begin
            fail($sformatf(
                 "record %0d names a sequence that was not delivered: %s", i, record_text(record)));
          end else begin
            if (message.live_records + message.replay_records > 0)
              fail($sformatf(
                   "record %0d applies a sequence a second time: %s", i, record_text(record)));
            if (!message.effect)
              fail($sformatf(
                   "record %0d for a message that must not reach the book: %s",
                   i,
                   record_text(
                       record
                   )
                   ));
            if (message.instrument != int'(record.instrument))
              fail($sformatf(
                   "record %0d instrument differs from its message (%0d): %s",
                   i,
                   message.instrument,
                   record_text(
                       record
                   )
                   ));
            if (replayed) message.replay_records++;
            else message.live_records++;
            if (!replayed && message.live_record < 0) message.live_record = i;
            op = new();
            op.kind = replayed ? OP_REPLAY : OP_LIVE;
            op.channel = message.channel;
            op.message = message;
            op.session_index = message.session_index;
            trigger = message;
          end
        end
        record_op.push_back(op);
        record_trigger.push_back(trigger);
      end

      process_events();
      check_session_rules();

      // Live records of one channel and instrument leave in sequence order
      begin
        longint unsigned last_seq[string];
        foreach (records[i]) begin
          tb_op op = record_op[i];
          string key;
          if (op == null || op.kind != OP_LIVE) continue;
          key = $sformatf("%0d/%0d/%0d", op.channel, op.session_index, op.message.instrument);
          if (last_seq.exists(key) && op.message.seq <= last_seq[key])
            fail($sformatf(
                 "record %0d applies sequence %0d of channel %0d after %0d", i, op.message.seq,
                 op.channel, last_seq[key]));
          last_seq[key] = op.message.seq;
        end
      end

      // Live sequences never inside a declared range
      foreach (message_list[m]) begin
        tb_message message = message_list[m];
        if (message.live_records > 0 && in_declared(
                message.channel, message.session_index, message.seq
            ))
          fail($sformatf(
               "channel %0d sequence %0d applied and also declared", message.channel, message.seq));
        if (message.replay_records > 0 && !in_declared(
                message.channel, message.session_index, message.seq
            ))
          fail($sformatf(
               "channel %0d sequence %0d replayed outside a declared range",
               message.channel,
               message.seq
               ));
        if (message.live_records + message.replay_records > 0) sequences_applied++;
      end

      // Records of a channel from before its gap leave ahead of the gap event
      foreach (events[e]) begin
        event_t event_beat = event_t'(events[e].data);
        if (event_beat.kind != EVENT_DECLARED) continue;
        for (int i = first_record_after(events[e].accept_cycle); i < records.size(); i++) begin
          if (record_op[i] != null && record_op[i].kind == OP_LIVE &&
              record_op[i].channel == int'(event_beat.channel) &&
              record_op[i].message.session_index ==
                  session_index(
                  int'(event_beat.channel), event_beat.session
              ) && record_op[i].message.seq < event_beat.lo)
            fail($sformatf(
                 "record %0d of sequence %0d left after the gap event %s",
                 i,
                 record_op[i].message.seq,
                 event_text(
                     event_beat
                 )
                 ));
        end
      end

      build_operations();
      build_replays(era_start, era_end);
      if (completeness) check_completeness();
      if (check_views) check_records();
    endfunction

    // Every sequence below the last delivered one is applied or in exactly one declared range
    function void check_completeness();
      foreach (session_base[name]) begin
        int channel, index_of_session;
        void'($sscanf(name, "%d/%d", channel, index_of_session));
        for (longint unsigned seq = session_base[name]; seq < session_end[name]; seq++) begin
          string key = message_name(channel, sessions[channel][index_of_session], seq);
          tb_message message = messages.exists(key) ? messages[key] : null;
          int covering = 0;
          foreach (ranges[r]) begin
            if (ranges[r].channel == channel && ranges[r].session_index == index_of_session &&
                seq >= ranges[r].lo && seq < ranges[r].hi)
              covering++;
          end
          if (covering > 1)
            fail($sformatf(
                 "channel %0d sequence %0d lies in %0d declared ranges", channel, seq, covering));
          if (covering > 0) continue;
          if (message == null) begin
            sequences_missing++;
            fail($sformatf(
                 "channel %0d sequence %0d never delivered and never declared", channel, seq));
            continue;
          end
          if (!message.effect || message.live_records > 0 || message.replay_records > 0) continue;
          if (!message.every || conflated_after(message)) continue;
          sequences_missing++;
          fail($sformatf("channel %0d sequence %0d neither applied nor declared", channel, seq));
        end
      end
    endfunction

    function bit conflated_after(tb_message message);
      foreach (record_fields[i]) begin
        if (int'(record_fields[i].instrument) == message.instrument &&
            (record_fields[i].reason == REASON_CONFLATED || record_fields[i].reason == REASON_SWEEP) &&
            records[i].valid_cycle >= message.ingress)
          return 1;
      end
      return 0;
    endfunction

    function void check_records();
      foreach (records[i]) begin
        record_t record = record_fields[i];
        view_t view;
        int result;
        if (int'(record.instrument) >= INSTRUMENTS) begin
          fail($sformatf(
               "record %0d for an instrument outside the build: %s", i, record_text(record)));
          continue;
        end
        if (!by_instrument.exists(int'(record.instrument))) begin
          // A sweep over entries no channel wrote still reissues them
          entry_model_t blank[MAX_VENUES];
          foreach (blank[v]) blank[v] = initial_entry();
          view = view_of(blank);
          if (record.reason == REASON_UPDATE || record.reason == REASON_REPLAY || !view_matches(
                  view, record
              ))
            fail($sformatf(
                 "record %0d for an instrument no message touched: %s", i, record_text(record)));
          else records_checked++;
          continue;
        end
        result = check_view(i, record, view);
        case (result)
          0:
          fail($sformatf(
               "record %0d differs from the model: %s, model %s",
               i,
               record_text(
                   record
               ),
               view_text(
                   view
               )
               ));
          1: records_checked++;
          2: records_skipped++;
          default: records_ambiguous++;
        endcase
        check_trigger(i, record);
      end
    endfunction

    function void check_trigger(int index, record_t record);
      tb_message trigger = null;
      string name;
      int channel = int'(record.channel);
      if (record.reason == REASON_UPDATE || record.reason == REASON_REPLAY) begin
        trigger = record_trigger[index];
      end else begin
        // The latest message applied to the instrument, among those the position allows
        if (channel < MAX_CASE_CHANNELS && channels[channel].used) begin
          foreach (sessions[channel][s]) begin
            name = message_name(channel, sessions[channel][s], record.seq);
            if (messages.exists(name) && messages[name].instrument == int'(record.instrument))
              trigger = messages[name];
          end
        end
        if (trigger == null) begin
          // Before its first message an instrument carries the cleared trigger
          bit touched = 0;
          if (exact_ops.exists(int'(record.instrument)))
            foreach (exact_ops[int'(record.instrument)][k])
            if (exact_ops[int'(record.instrument)][k].position_min <= index) touched = 1;
          if (touched || record.seq != 0 || record.channel != 0 || record.stamp != 0)
            fail($sformatf(
                 "record %0d names a trigger that never touched the instrument: %s",
                 index,
                 record_text(
                     record
                 )
                 ));
          return;
        end
        if (exact_ops.exists(int'(record.instrument))) begin
          tb_op latest = null;
          foreach (exact_ops[int'(record.instrument)][k]) begin
            if (exact_ops[int'(record.instrument)][k].position_min <= index)
              latest = exact_ops[int'(record.instrument)][k];
          end
          if (latest != null && latest.message != trigger && latest.message.channel == channel &&
              latest.message.seq > trigger.seq && latest.message.session_index == trigger.session_index)
            fail($sformatf(
                 "record %0d names trigger %0d but %0d was applied later: %s",
                 index,
                 trigger.seq,
                 latest.message.seq,
                 record_text(
                     record
                 )
                 ));
        end
      end
      if (trigger == null) return;
      if (record.reason == REASON_REPLAY || trigger.replay_records > 0) begin
        if (record.reason == REASON_REPLAY &&
            !replay_stamp_seen(trigger, record.stamp, records[index].valid_cycle))
          fail($sformatf(
               "record %0d stamp %0d is not the replay packet's (%0d): %s",
               index,
               record.stamp,
               trigger.replay_stamp,
               record_text(
                   record
               )
               ));
        return;
      end
      if (trigger.frame_starts.size() > 0) begin
        bit stamp_ok = 0;
        foreach (trigger.frame_starts[k]) begin
          if (record.stamp >= ptp_at(
                  trigger.frame_starts[k]
              ) && record.stamp <= ptp_at(
                  trigger.frame_starts[k] + STAMP_LAST_CYCLE
              ))
            stamp_ok = 1;
        end
        if (!stamp_ok && record.reason inside {REASON_SWEEP, REASON_CONFLATED})
          stamp_ok = stored_stamp_possible(record, records[index].valid_cycle);
        if (!stamp_ok)
          fail($sformatf(
               "record %0d stamp %0d is not the ingress time of its frame (%0d): %s",
               index,
               record.stamp,
               ptp_at(
                   trigger.frame_starts[0]
               ),
               record_text(
                   record
               )
               ));
      end
    endfunction

    // A SWEEP or CONFLATED record carries the stored trigger. A record names no session, so any
    // message of the channel with its sequence and instrument may be the trigger, and a replayed
    // message taken without a record of its own still leaves its replay stamp there.
    function bit stored_stamp_possible(record_t record, longint valid_cycle);
      int channel = int'(record.channel);
      if (channel >= MAX_CASE_CHANNELS || !channels[channel].used) return 0;
      foreach (sessions[channel][s]) begin
        string name = message_name(channel, sessions[channel][s], record.seq);
        tb_message message;
        if (!messages.exists(name)) continue;
        message = messages[name];
        if (message.instrument != int'(record.instrument)) continue;
        if (replay_stamp_seen(message, record.stamp, valid_cycle)) return 1;
        foreach (message.frame_starts[k])
        if (record.stamp >= ptp_at(message.frame_starts[k]) &&
            record.stamp <= ptp_at(message.frame_starts[k] + STAMP_LAST_CYCLE))
          return 1;
      end
      return 0;
    endfunction

    // A replayed message carries the stamp of a packet that delivered it before its record
    function bit replay_stamp_seen(tb_message message, longint unsigned stamp, longint valid_cycle);
      foreach (message.replay_stamps[k])
      if (message.replay_stamps[k] == stamp && message.replay_cycles[k] <= valid_cycle) return 1;
      return 0;
    endfunction

    // Last record of every touched instrument against the view with everything applied
    function int check_final_views(bit require_all = 1);
      int last_record[int];
      int mismatched = 0;
      foreach (record_fields[i]) last_record[int'(record_fields[i].instrument)] = i;
      foreach (by_instrument[instrument]) begin
        bit touched = 0;
        bit ambiguous;
        view_t view;
        foreach (by_instrument[instrument][k]) begin
          if (by_instrument[instrument][k].live_records + by_instrument[instrument][k].replay_records > 0)
            touched = 1;
        end
        if (!touched) continue;
        view = final_view(instrument, ambiguous);
        if (!last_record.exists(instrument)) begin
          mismatched++;
          fail($sformatf("instrument %0d has no record", instrument));
          continue;
        end
        if (ambiguous) continue;
        if (!view_matches(view, record_fields[last_record[instrument]])) begin
          mismatched++;
          fail($sformatf(
               "last view of instrument %0d never delivered: last %s, model %s",
               instrument,
               record_text(
                   record_fields[last_record[instrument]]
               ),
               view_text(
                   view
               )
               ));
        end
      end
      return mismatched;
    endfunction

    // Sequences the channel's STAT_CHAN_MESSAGES must show, skipped ones included. Replayed
    // messages in flight when a flip or merge reaches the book may be dropped by the epoch check,
    // so the count is a range that is exact when no such token meets a replay.
    function void expected_applied(int channel, output longint lowest, output longint highest);
      longint certain, possible;
      lowest = 0;
      foreach (session_base[name]) begin
        int name_channel, index_of_session;
        void'($sscanf(name, "%d/%d", name_channel, index_of_session));
        if (name_channel != channel) continue;
        for (longint unsigned seq = session_base[name]; seq < session_end[name]; seq++)
        if (!in_declared(channel, index_of_session, seq)) lowest++;
      end
      replay_taken(channel, certain, possible);
      highest = lowest + possible;
      lowest += certain;
    endfunction

    // Replayed messages the book takes, by the admission rule: a packet of the record's session
    // with s <= f < e delivers [f, min(e, hi)) up to its first undelivered message, and the
    // frontier moves to the end of what it delivered
    function void replay_taken(int channel, output longint certain, output longint possible);
      localparam longint BOOK_SLACK = 6000;  // replay packet end to its last message in the book
      longint unsigned frontier[int];
      certain  = 0;
      possible = 0;
      foreach (ranges[g]) frontier[g] = ranges[g].lo;
      foreach (replays[r]) begin
        longint unsigned session, seq;
        int count, index_of_session, record = -1;
        int offsets[$];
        int lengths[$];
        bit whole;
        longint unsigned stop, delivered_end;
        longint taken;
        bit exposed = 0;
        if (replays[r].channel != channel || replays[r].first_cycle < 0) continue;
        if (replays[r].last_cycle < era_first || replays[r].last_cycle >= era_last) continue;
        // A packet that arrives while replay is off is dropped whole
        if (!info_at_cycle(channel, replays[r].first_cycle).replay) continue;
        whole = parse_payload(channel, replays[r].payload, 0, replays[r].payload.size(), session,
                              seq, count, offsets, lengths);
        if (replays[r].payload.size() < layouts[channels[channel].template_id].header) continue;
        index_of_session = session_index(channel, session);
        foreach (ranges[g]) begin
          if (ranges[g].channel != channel || ranges[g].session_range || !ranges[g].requested ||
              ranges[g].session_index != index_of_session)
            continue;
          if (ranges[g].close_cycle >= 0 && replays[r].first_cycle >= ranges[g].close_cycle)
            continue;
          if (seq <= frontier[g] && frontier[g] < seq + longint'(count)) record = g;
        end
        if (record < 0) continue;
        stop = seq + count < ranges[record].hi ? seq + count : ranges[record].hi;
        delivered_end = seq + offsets.size();
        if (whole || delivered_end >= stop) delivered_end = stop;
        if (delivered_end < frontier[record]) delivered_end = frontier[record];
        taken = longint'(delivered_end - frontier[record]);
        frontier[record] = delivered_end;

        // A cut packet that later packets of the record passed keeps the frontier at its end
        if (delivered_end < stop && replay_cut_reported(channel, delivered_end, stop))
          frontier[record] = stop;

        // A flip or merge of the channel while the packet's messages are on their way
        foreach (events[e]) begin
          event_t beat = event_t'(events[e].data);
          if (int'(beat.channel) != channel) continue;
          if (!(beat.kind inside {EVENT_DECLARED, EVENT_LATE_ABORT, EVENT_SESSION})) continue;
          if (!(event_outcome(beat) inside {int'(OUTCOME_FLIP), int'(OUTCOME_MERGE)})) continue;
          if (events[e].accept_cycle > replays[r].first_cycle &&
              events[e].accept_cycle <= replays[r].last_cycle + BOOK_SLACK)
            exposed = 1;
        end
        possible += taken;
        if (!exposed) certain += taken;
      end
    endfunction

    function bit replay_cut_reported(int channel, longint unsigned lo, longint unsigned hi);
      foreach (events[e]) begin
        event_t beat = event_t'(events[e].data);
        if (int'(beat.channel) == channel && beat.kind == EVENT_ABANDONED &&
            event_cause(beat) == CAUSE_REPLAY_CUT && beat.lo == lo && beat.hi == hi)
          return 1;
      end
      return 0;
    endfunction

    function int declared_count(int channel);
      int count = 0;
      foreach (event_notes[e])
      if (event_notes[e].channel == channel && event_notes[e].kind == int'(EVENT_DECLARED)) count++;
      return count;
    endfunction

    function int event_count(int kind, int channel = -1);
      int count = 0;
      foreach (event_notes[e])
      if (event_notes[e].kind == kind && (channel < 0 || event_notes[e].channel == channel))
        count++;
      return count;
    endfunction

    // LATENCY
    // From the edge writing a message's last word to the first edge with its record valid, rounded
    // up. Messages held in the ahead buffer during a hole are outside the target: those that
    // waited for an earlier sequence delivered after them, and those that arrived beyond a range
    // before its declaration. Replayed messages have no live record here.

    function bit held_by_hole(tb_message message);
      foreach (ranges[r]) begin
        if (ranges[r].session_range || ranges[r].channel != message.channel ||
            ranges[r].session_index != message.session_index)
          continue;
        if (ranges[r].hi <= longint'(message.seq) && message.ingress < ranges[r].open_cycle)
          return 1;
      end

      // A late abort reopens [k, e) as a hole until the other line fills it. The cut copy, whose
      // last word the ingress may name, never delivered those messages, and later ones waited.
      foreach (event_notes[e]) begin
        longint filled = event_notes[e].accept_cycle;
        string name = message_name(message.channel, message.session, event_notes[e].lo);
        if (event_notes[e].kind != int'(EVENT_LATE_ABORT) || event_notes[e].channel != message.channel)
          continue;
        if (messages.exists(name) && messages[name].live_record >= 0 &&
            records[messages[name].live_record].valid_cycle > filled)
          filled = records[messages[name].live_record].valid_cycle;
        if (longint'(message.seq) >= event_notes[e].lo && message.ingress < filled) return 1;
      end
      return 0;
    endfunction

    tb_message over_target[$];  // measured messages above 40 cycles, for the report
    int over_latency[$];
    tb_message measured[$];  // every measured message, for the stage trace
    int measured_latency[$];
    int waited_latency[$];  // live messages of packets decided while an earlier one was owed

    // A packet waits for earlier sequences of its channel when its header word comes while one
    // of them is still owed: no frame covering it had been decided (a hole), or it arrived more
    // than the latency target earlier and is not applied yet (a release, a packet stored behind a
    // deferred item or a token). A declared sequence is owed until its declaration.
    localparam longint DECISION_TIE = 4;  // headers this close may be decided in either order
    localparam int OWED_SCAN = 1024;

    function bit decided_while_owed(const ref tb_message ordered[$], input int base,
                                    input int position, input longint header);
      for (int earlier = position - 1; earlier >= base && earlier >= position - OWED_SCAN;
           earlier--) begin
        tb_message message = ordered[earlier];
        longint covered = message.first_header;
        longint done = -1;
        foreach (ranges[r]) begin
          if (ranges[r].session_range || ranges[r].channel != message.channel ||
              ranges[r].session_index != message.session_index ||
              longint'(message.seq) < ranges[r].lo || longint'(message.seq) >= ranges[r].hi)
            continue;
          if (covered < 0 || ranges[r].open_cycle < covered) covered = ranges[r].open_cycle;
          done = ranges[r].open_cycle;
        end
        if (message.live_record >= 0) done = records[message.live_record].valid_cycle;
        if (covered < 0 || covered > header - DECISION_TIE) return 1;
        if (message.ingress >= 0 && message.ingress < header - 40 && done > header) return 1;
      end
      return 0;
    endfunction

    function void latencies(ref int all[$], ref int first[$]);
      tb_message ordered[string][$];
      all.delete();
      first.delete();
      over_target.delete();
      over_latency.delete();
      measured.delete();
      measured_latency.delete();
      foreach (message_list[m]) begin
        string name = $sformatf("%0d/%0d", message_list[m].channel, message_list[m].session_index);
        ordered[name].push_back(message_list[m]);
      end
      waited_latency.delete();
      foreach (ordered[name]) begin
        longint latest = -1;
        ordered[name].sort() with (item.seq);
        foreach (ordered[name][k]) begin
          ordered[name][k].latest_before = latest;
          if (ordered[name][k].ingress > latest) latest = ordered[name][k].ingress;
        end
      end

      // Packets of each channel decided while an earlier sequence was owed, by header word
      foreach (ordered[name]) begin
        bit waited[longint];
        tb_message list[$] = ordered[name];
        int base = 0;
        foreach (list[k]) begin
          if (session_base.exists(name) && list[k].seq < session_base[name]) base = k + 1;
        end
        foreach (list[k]) begin
          longint header = list[k].ingress_header;
          list[k].decided_owed = 0;
          if (header < 0 || k < base) continue;
          if (!waited.exists(header)) waited[header] = decided_while_owed(list, base, k, header);
          list[k].decided_owed = waited[header];
        end
      end
      foreach (records[i]) begin
        tb_op op = record_op[i];
        tb_message message;
        string name;
        if (op == null || op.kind != OP_LIVE) continue;
        message = op.message;
        name = $sformatf("%0d/%0d", message.channel, message.session_index);
        if (!message.every || message.ingress < 0) continue;
        if (message.latest_before > message.ingress || held_by_hole(message)) continue;
        if (message.decided_owed) begin
          waited_latency.push_back(int'(records[i].valid_cycle - message.ingress + 1));
          continue;
        end
        all.push_back(int'(records[i].valid_cycle - message.ingress + 1));
        measured.push_back(message);
        measured_latency.push_back(int'(records[i].valid_cycle - message.ingress + 1));
        if (records[i].valid_cycle - message.ingress + 1 > 40) begin
          over_target.push_back(message);
          over_latency.push_back(int'(records[i].valid_cycle - message.ingress + 1));
        end
        if (message.first_in_packet)
          first.push_back(int'(records[i].valid_cycle - message.ingress + 1));
      end
    endfunction

    // Messages of the packet that started each session
    function void start_latencies(ref int all[$], ref int first[$]);
      all.delete();
      first.delete();
      foreach (records[i]) begin
        tb_op op = record_op[i];
        tb_message message;
        string name;
        if (op == null || op.kind != OP_LIVE) continue;
        message = op.message;
        name = $sformatf("%0d/%0d", message.channel, message.session_index);
        if (!message.every || message.ingress < 0 || !session_first_end.exists(name)) continue;
        if (message.seq < session_base[name] || message.seq >= session_first_end[name]) continue;
        all.push_back(int'(records[i].valid_cycle - message.ingress + 1));
        if (message.first_in_packet)
          first.push_back(int'(records[i].valid_cycle - message.ingress + 1));
      end
    endfunction

    // Every declared range is closed once by the end of the era
    function int open_ranges();
      int open = 0;
      foreach (ranges[r]) if (!ranges[r].closed) open++;
      return open;
    endfunction

    function void summary(string title);
      $display(
          "%s: records %0d (exact %0d, with choices %0d, skipped %0d), events %0d, applied %0d",
          title, records.size(), records_checked, records_ambiguous, records_skipped,
          events.size(), sequences_applied);
      $display(
          "%s: declared %0d request %0d recovered %0d abandoned %0d late abort %0d session %0d",
          title, events_declared, events_request, events_recovered, events_abandoned,
          events_late_abort, events_session);
    endfunction

  endclass

endpackage
