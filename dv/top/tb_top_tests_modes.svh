// RUN-TIME MODES, TEMPLATES, KEYS AND TABLES

// Issue and completion cycles of the last table command
longint command_issued;
longint command_done;

// Table command with its address and data words, polled until BUSY clears
task automatic timed_command(host_op_e op, logic [23:0] address, logic [31:0] data0,
                             logic [31:0] data1, logic [31:0] data2, output host_status_e result);
  logic [31:0] status;
  int polls = 0;
  reg_write(REG_TABLE_ADDR, 32'(address));
  reg_write(REG_TABLE_DATA0, data0);
  reg_write(REG_TABLE_DATA1, data1);
  reg_write(REG_TABLE_DATA2, data2);
  command_issued = core_cycle;
  reg_write(REG_TABLE_CMD, 32'(op));
  do begin
    reg_read(REG_TABLE_STATUS, status);
    polls++;
  end while (status[0] && polls < 100000);
  command_done = core_cycle;
  if (status[0]) error($sformatf("table command %s never finished", op.name()));
  result = host_status_e'(status[2:1]);
endtask

task automatic release_held(int port, int index);
  case (port)
    0: g_mac[0].mac.release_frame(index);
    1: g_mac[1].mac.release_frame(index);
    2: g_mac[2].mac.release_frame(index);
    default: g_mac[3].mac.release_frame(index);
  endcase
endtask

// Waits until every frame of the port before a held one has left, then for its messages to settle
task automatic wait_before_hold(int port, int index);
  if (index > 0) while (!port_frames[port][index-1].finished) wait_cycles(10);
  wait_cycles(300);
endtask

// Messages delivered on a channel that the book must skip, as the model decodes them
function automatic int skipped_messages(int channel);
  int count = 0;
  foreach (model.message_list[m]) begin
    tb_message message = model.message_list[m];
    if (message.channel == channel && message.offered && !message.effect) count++;
  end
  return count;
endfunction

task automatic expect_channel_counter(int channel, int index, longint unsigned expected,
                                      string name);
  longint unsigned value;
  channel_counter(channel, index, value);
  if (value != expected)
    error($sformatf("channel %0d %s is %0d, expected %0d", channel, name, value, expected));
endtask

task automatic expect_port_counter(int port, int index, longint unsigned expected, string name);
  longint unsigned value;
  port_counter(port, index, value);
  if (value != expected)
    error($sformatf("port %0d %s is %0d, expected %0d", port, name, value, expected));
endtask

// ARBITRATION MODES

// Channels 12 to 15 change mode between two phases of their traffic, while the fixed-mode
// channels 0 to 11 keep running
task automatic test_arb_modes();
  localparam int FIRST_CHANGED = 12;
  localparam int IDLE_CHANNEL = 16;  // mode 3, neither line
  localparam int LAST_CHANNEL = 17;  // disabled
  int new_mode[4] = '{int'(ARB_A_ONLY), int'(ARB_B_ONLY), int'(ARB_FIRST), int'(ARB_FIRST)};
  int disabled_channel[MAX_CASE_CHANNELS];
  int disabled_port[PORTS];
  logic [31:0] irq_status;
  watchdog_limit = 700_000;
  bring_up(case_directory, "arb_modes");
  record_sink.set_ready(80);
  event_sink.set_ready(75);
  start_macs();

  // Mode change in the quiet stretch of each channel
  for (int channel = FIRST_CHANGED; channel < FIRST_CHANGED + 4; channel++) begin
    int last_a = marked_frame(2, "before_change", channel);
    int last_b = marked_frame(3, "before_change", channel);
    channel_info_t info = model.channels[channel];
    logic [31:0] readback;
    while (!(port_frames[2][last_a].finished && port_frames[3][last_b].finished)) wait_cycles(20);
    wait_cycles(300);
    info.enable = 0;
    model.set_mode(channel, core_cycle, 0, info.mode);
    reg_write(channel_register(channel, CHAN_CFG), channel_config_word(info));
    info.mode = new_mode[channel-FIRST_CHANGED];
    reg_write(channel_register(channel, CHAN_CFG), channel_config_word(info));
    info.enable = 1;
    reg_write(channel_register(channel, CHAN_CFG), channel_config_word(info));
    model.set_mode(channel, core_cycle + 1, 1, info.mode);
    reg_read(channel_register(channel, CHAN_CFG), readback);
    if (readback != channel_config_word(info))
      error($sformatf("channel %0d CHAN_CFG reads %08h after writing %08h", channel, readback,
                      channel_config_word(info)));
    for (int port = 2; port < 4; port++)
    foreach (port_frames[port][index])
    if (index > (port == 2 ? last_a : last_b) && port_frames[port][index].channel == channel &&
        port_frames[port][index].started)
      error($sformatf("channel %0d sent a frame before its mode change finished", channel));
  end

  wait_traffic_done(400_000);
  record_sink.set_ready(100);
  event_sink.set_ready(100);
  wait_passes_done();
  wait_quiet(3000);
  check_model(era_start, core_cycle + 1);

  // One gap on every channel whose admitted line lost a packet
  expect_events(EVENT_DECLARED, 12, "declared");
  expect_events(EVENT_ABANDONED, 12, "abandoned");
  expect_events(EVENT_REQUEST, 0, "request");
  for (int channel = 0; channel <= LAST_CHANNEL; channel++) begin
    int expected = channel >= 4 && channel < IDLE_CHANNEL;
    if (model.event_count(EVENT_DECLARED, channel) != expected)
      error($sformatf("channel %0d declared %0d gaps, expected %0d", channel,
                      model.event_count(EVENT_DECLARED, channel), expected));
  end

  // Frames of a disabled channel or of a line its mode does not admit
  foreach (disabled_channel[c]) disabled_channel[c] = 0;
  foreach (disabled_port[p]) disabled_port[p] = 0;
  for (int port = 0; port < PORTS; port++) begin
    foreach (port_frames[port][index]) begin
      tb_frame frame = port_frames[port][index];
      if (frame.channel < 0 || !frame.finished) continue;
      if (!model.line_admitted_at(frame.channel, frame.line, frame.beat_cycle[0])) begin
        disabled_channel[frame.channel]++;
        disabled_port[port]++;
      end
    end
  end
  for (int channel = 0; channel <= LAST_CHANNEL; channel++)
  expect_channel_counter(channel, STAT_CHAN_DISABLED, disabled_channel[channel],
                         "STAT_CHAN_DISABLED");

  // next ends at the last sequence an admitted line carried, and channels 16 and 17 never start
  for (int channel = 0; channel <= LAST_CHANNEL; channel++) begin
    longint unsigned expected = 0;
    logic [31:0] low, high, state;
    for (int port = 0; port < PORTS; port++)
    foreach (port_frames[port][index]) begin
      tb_frame frame = port_frames[port][index];
      if (frame.channel == channel && frame.finished &&
          model.line_admitted_at(channel, frame.line, frame.beat_cycle[0]) &&
          frame.seq + longint'(frame.count) > expected)
        expected = frame.seq + longint'(frame.count);
    end
    reg_read(channel_register(channel, CHAN_NEXT_LO), low);
    reg_read(channel_register(channel, CHAN_NEXT_HI), high);
    reg_read(channel_register(channel, CHAN_STATE), state);
    if ({high, low} != expected)
      error($sformatf("channel %0d CHAN_NEXT reads %0d, expected %0d", channel, {high, low},
                      expected));
    if (state[4] != (channel < IDLE_CHANNEL))
      error($sformatf("channel %0d CHAN_STATE.STARTED is %0d", channel, state[4]));
  end
  for (int port = 0; port < PORTS; port++)
  expect_port_counter(port, STAT_PORT_DISABLED, disabled_port[port], "STAT_PORT_DISABLED");
  reg_read(REG_IRQ_STATUS, irq_status);
  if (!irq_status[IRQ_DROP] && disabled_port.sum() > 0)
    error("IRQ_DROP not set after frames of lines not admitted");
  figure = $sformatf("%0d records, %0d frames of lines not admitted", record_sink.beats.size(),
                     disabled_port[0] + disabled_port[1] + disabled_port[2] + disabled_port[3]);
endtask

// TEMPLATES

task automatic type_read(int template_id, int code, int expected);
  host_status_e result;
  logic [31:0] data0;
  timed_command(HOST_TYPE_READ, {13'd0, 3'(template_id), 8'(code)}, 0, 0, 0, result);
  reg_read(REG_TABLE_DATA0, data0);
  if (result != HOST_OK || int'(data0[2:0]) != expected)
    error($sformatf("type read of %0d/%0d answered %s with action %0d, expected %0d",
                    template_id, code, result.name(), data0[2:0], expected));
endtask

task automatic test_templates();
  int overflows = 0;
  int saturated = 0;
  int halts = 0;
  watchdog_limit = 500_000;
  bring_up(case_directory, "templates");

  // Locate 7 of venue 6 loses its valid bit, so its messages are skipped
  begin
    host_status_e result;
    logic [31:0] data0;
    timed_command(HOST_MAP_WRITE, {8'd0, 3'd6, 13'd7}, 32'd7, 0, 0, result);
    timed_command(HOST_MAP_READ, {8'd0, 3'd6, 13'd7}, 0, 0, 0, result);
    reg_read(REG_TABLE_DATA0, data0);
    if (result != HOST_OK || data0[13:0] != 14'd7)
      error($sformatf("map read answered %s with %08h", result.name(), data0));
    model.map_instrument.delete(longint'(6) << 32 | 7);
    model.build_feed();
  end
  record_sink.set_ready(85);
  event_sink.set_ready(80);
  start_macs();
  wait_traffic_done(300_000);
  record_sink.set_ready(100);
  event_sink.set_ready(100);
  wait_passes_done();
  wait_quiet(3000);
  check_model(era_start, core_cycle + 1);
  expect_events(EVENT_DECLARED, 0, "declared");

  // Template words read back as written
  foreach (model.layouts[t]) begin
    logic [191:0] words;
    if (!model.layouts[t].used) continue;
    words = 192'(template_of(model.layouts[t]));
    for (int w = 0; w < 6; w++) begin
      logic [31:0] value;
      reg_read(TMPL_BASE + 20'(TMPL_STRIDE * t + 4 * w), value);
      if (value != words[32*w+:32])
        error($sformatf("template %0d word %0d reads %08h, written %08h", t, w, value,
                        words[32*w+:32]));
    end
  end

  // Type table read-back, a code without an entry, and an action code past 4 refused
  foreach (model.type_template[i]) begin
    int template_id = model.type_template[i];
    int code = model.type_code[i];
    type_read(template_id, code, model.type_action[template_id][code]);
  end
  type_read(2, int'("Q"), int'(ACT_IGNORE));
  begin
    host_status_e result;
    timed_command(HOST_TYPE_WRITE, {13'd0, 3'd2, 8'd1}, 32'd5, 0, 0, result);
    if (result != HOST_ERROR)
      error($sformatf("type write of action 5 answered %s, not ERROR", result.name()));
    type_read(2, 1, int'(ACT_QUOTE2));
  end

  // Skipped messages: ignored types, unmapped keys and prices past 36 bits
  for (int channel = 0; channel < 7; channel++)
  expect_channel_counter(channel, STAT_CHAN_SKIPPED, skipped_messages(channel),
                         "STAT_CHAN_SKIPPED");
  foreach (model.message_list[m]) begin
    tb_message message = model.message_list[m];
    if (message.overflow) overflows++;
    if (message.bid_size == SIZE_MAX || message.ask_size == SIZE_MAX) saturated++;
    if (message.action == int'(ACT_HALT) && message.halted) halts++;
  end
  if (overflows < 2 || saturated == 0 || halts == 0)
    error($sformatf("the feed lacks its corner cases: %0d overflows, %0d saturated, %0d halts",
                    overflows, saturated, halts));
  figure = $sformatf("%0d records over 4 templates, %0d price overflows skipped",
                     record_sink.beats.size(), overflows);
endtask

// INSTRUMENT KEYS

// Tickers of the case that the test inserts and deletes itself
task automatic span_command(int span, host_op_e op);
  host_status_e result;
  longint unsigned key = model.span_key[span];
  timed_command(op, 0, key[31:0], key[63:32], 32'(model.span_instrument[span]), result);
  if (result != HOST_OK)
    error($sformatf("%s of ticker %016h answered %s", op.name(), key, result.name()));
endtask

// Ticker channels and locate channels run while the table fills to FULL with keys no message
// uses, and two tickers of channel 7 are inserted and deleted at held frames.
task automatic test_ticker_keys();
  localparam int GUARANTEED = 9216;
  localparam longint unsigned FIRST_SEQ = 1001;  // first sequence of every channel of the case
  longint unsigned inserted[$];
  longint unsigned refused;
  host_status_e result;
  int insert_frame;
  int delete_frame;
  bit inserted_late = 0;
  bit deleted_gone = 0;
  bit full = 0;
  int attempts = 0;
  int lost = 0;
  watchdog_limit = 3_000_000;
  bring_up(case_directory, "ticker_keys");
  insert_frame = marked_frame(3, "insert", 7);
  delete_frame = marked_frame(3, "delete", 7);
  foreach (model.span_key[s])
  if (model.span_first[s] <= FIRST_SEQ) span_command(s, HOST_TICKER_INSERT);
  record_sink.set_ready(85);
  event_sink.set_ready(80);
  start_macs();

  // Fill with random keys; the held frames are served between inserts
  while (!full || !inserted_late || !deleted_gone) begin
    if (!inserted_late && port_frames[3][insert_frame-1].finished) begin
      wait_before_hold(3, insert_frame);
      foreach (model.span_key[s])
      if (model.span_first[s] > FIRST_SEQ) span_command(s, HOST_TICKER_INSERT);
      release_held(3, insert_frame);
      inserted_late = 1;
    end
    if (!deleted_gone && port_frames[3][delete_frame-1].finished) begin
      wait_before_hold(3, delete_frame);
      foreach (model.span_key[s])
      if (model.span_first[s] <= FIRST_SEQ) span_command(s, HOST_TICKER_DELETE);
      release_held(3, delete_frame);
      deleted_gone = 1;
    end
    if (!full && attempts % 8 == 7) begin
      // An insert of a key in use updates it in place while its messages are looked up
      int pick = (attempts / 8) % model.ticker_key.size();
      longint unsigned key = model.ticker_key[pick];
      timed_command(HOST_TICKER_INSERT, 0, key[31:0], key[63:32], 32'(model.ticker_target[pick]),
                    result);
      attempts++;
      if (result != HOST_OK)
        error($sformatf("update of ticker %016h in use answered %s", key, result.name()));
    end else if (!full) begin
      longint unsigned key = {8'h52, 24'($urandom), 32'($urandom)};
      timed_command(HOST_TICKER_INSERT, 0, key[31:0], key[63:32], 32'($urandom_range(8191)),
                    result);
      attempts++;
      if (result == HOST_OK) begin
        inserted.push_back(key);
      end else if (result == HOST_FULL) begin
        full = 1;
        refused = key;
        if (inserted.size() < GUARANTEED)
          error($sformatf("ticker insert answered FULL after %0d keys", inserted.size()));
      end else begin
        error($sformatf("ticker insert %0d answered %s", attempts, result.name()));
      end
    end else begin
      wait_cycles(50);
    end
  end
  note($sformatf("ticker table full after %0d keys", inserted.size()));

  // Full table: an existing key is updated, a new one refused
  timed_command(HOST_TICKER_INSERT, 0, inserted[0][31:0], inserted[0][63:32], 32'd77, result);
  if (result != HOST_OK) error($sformatf("update of a present ticker answered %s", result.name()));
  timed_command(HOST_TICKER_INSERT, 0, refused[31:0], refused[63:32], 32'd78, result);
  if (result != HOST_FULL)
    error($sformatf("insert into the full table answered %s, not FULL", result.name()));
  timed_command(HOST_TICKER_DELETE, 0, refused[31:0], refused[63:32], 0, result);
  if (result != HOST_NOT_FOUND)
    error($sformatf("delete of a refused ticker answered %s", result.name()));

  wait_traffic_done(2_000_000);

  // Every key that answered OK is still present, stash entries included
  foreach (inserted[k]) begin
    timed_command(HOST_TICKER_DELETE, 0, inserted[k][31:0], inserted[k][63:32], 0, result);
    if (result != HOST_OK && lost++ == 0)
      error($sformatf("delete of inserted ticker %0d (%016h) answered %s", k, inserted[k],
                      result.name()));
  end
  if (lost > 0) error($sformatf("%0d of %0d inserted tickers were lost", lost, inserted.size()));

  record_sink.set_ready(100);
  event_sink.set_ready(100);
  wait_passes_done();
  wait_quiet(3000);
  check_model(era_start, core_cycle + 1);
  expect_events(EVENT_DECLARED, 0, "declared");
  for (int channel = 0; channel < 8; channel++)
  expect_channel_counter(channel, STAT_CHAN_SKIPPED, skipped_messages(channel),
                         "STAT_CHAN_SKIPPED");
  figure = $sformatf("FULL after %0d random tickers, %0d records", inserted.size(),
                     record_sink.beats.size());
endtask

// OUTPUT MODES

function automatic bit same_record_view(record_t a, record_t b);
  return a.bid_valid == b.bid_valid && a.ask_valid == b.ask_valid && a.bid_price == b.bid_price &&
      a.ask_price == b.ask_price && a.bid_size == b.bid_size && a.ask_size == b.ask_size &&
      a.bid_venues == b.bid_venues && a.ask_venues == b.ask_venues &&
      a.stale_venues == b.stale_venues && a.locked == b.locked && a.crossed == b.crossed;
endfunction

// Operations that must send a record: every message of an every-change channel, and each
// message of a consolidated channel that changes its instrument's view. Every instrument of the
// case has one writer, so its operations follow its channel's sequence order.
function automatic longint record_worthy(int channel);
  longint count = 0;
  tb_message ordered[int][$];
  foreach (model.message_list[m]) begin
    tb_message message = model.message_list[m];
    if (message.channel == channel && message.offered && message.effect)
      ordered[message.instrument].push_back(message);
  end
  foreach (ordered[instrument]) begin
    entry_model_t entries[MAX_VENUES];
    view_t previous_view;
    ordered[instrument].sort() with (item.seq);
    foreach (entries[v]) entries[v] = model.initial_entry();
    previous_view = model.view_of(entries);
    foreach (ordered[instrument][k]) begin
      tb_message message = ordered[instrument][k];
      view_t next_view;
      model.apply_message(entries[message.venue], message, 0);
      next_view = model.view_of(entries);
      if (model.channels[channel].every || k == 0 || next_view != previous_view) count++;
      previous_view = next_view;
    end
  end
  return count;
endfunction

task automatic test_output_modes();
  longint unsigned conflated_start, conflated_end;
  longint base_cycle;
  longint worthy = 0;
  int updates = 0;
  int reissues = 0;
  int sweeps = 0;
  int suppressed = 0;
  int last_record[int];
  watchdog_limit = 1_500_000;
  bring_up(case_directory, "output_modes");
  record_sink.set_ready(100);
  event_sink.set_ready(80);
  start_macs();

  // Conflation is counted from a quiet point after the warm-up pass, which takes 8,192 book
  // slots of two cycles. The wait is timed so that the count does not rely on CHAN_STATE.
  wait_cycles(30000);
  read_counter(STAT_CONFLATED, conflated_start);
  base_cycle = core_cycle;
  for (int port = 0; port < PORTS; port++)
  foreach (port_frames[port][index])
  if (port_frames[port][index].count > 0 && port_frames[port][index].started)
    error("quotes arrived before the conflation count was taken");
  record_sink.set_stretches(5000, 1500, 85);

  wait_traffic_done(1_000_000, 200);
  record_sink.set_ready(100);
  event_sink.set_ready(100);
  wait_quiet(5000);
  check_model(era_start, core_cycle + 1);
  expect_events(EVENT_DECLARED, 0, "declared");
  read_counter(STAT_CONFLATED, conflated_end);

  for (int channel = 0; channel < 8; channel++) worthy += record_worthy(channel);
  foreach (record_sink.beats[i]) begin
    record_t record = record_t'(record_sink.beats[i].data);
    int instrument = int'(record.instrument);
    if (record_sink.beats[i].accept_cycle < base_cycle) continue;
    case (record.reason)
      REASON_UPDATE: updates++;
      REASON_CONFLATED: reissues++;
      REASON_SWEEP: sweeps++;
      default: ;
    endcase
    if (record.reason == REASON_UPDATE && !model.channels[int'(record.channel)].every &&
        last_record.exists(instrument)) begin
      record_t previous = record_t'(record_sink.beats[last_record[instrument]].data);
      if (same_record_view(record, previous) && suppressed++ == 0)
        error($sformatf("consolidated channel %0d sent an unchanged view: %s", record.channel,
                        model.record_text(record)));
    end
    last_record[instrument] = i;
  end
  if (suppressed > 0) error($sformatf("%0d unchanged views sent in consolidated mode", suppressed));
  if (sweeps > 0) error($sformatf("%0d sweep records after the warm-up pass", sweeps));
  if (reissues == 0) error("the sink stalls caused no reissue");
  if (conflated_end - conflated_start != longint'(worthy - updates))
    error($sformatf(
          "STAT_CONFLATED grew by %0d, expected %0d (%0d operations to send, %0d sent)",
          conflated_end - conflated_start, worthy - updates, worthy, updates));
  figure = $sformatf("%0d updates, %0d conflated, %0d reissues", updates,
                     conflated_end - conflated_start, reissues);
endtask

// HEADER ERRORS

// Header drops and misses on ports 2 and 3; the two frames that end inside their UDP payload,
// one inside message 0 and one before the packet header's fields, are sent only by
// top_truncated_frame
task automatic test_header_errors(bit truncated);
  int drops[PORTS];
  int misses[PORTS];
  logic [31:0] irq_status;
  int short_frame;
  watchdog_limit = 500_000;
  bring_up(case_directory, "header_errors");
  if (!truncated) begin
    for (int value = 2; value >= 1; value--) begin
      short_frame = marked_frame(2, "truncated", value);
      port_frames[2].delete(short_frame);
    end
  end
  record_sink.set_ready(80);
  event_sink.set_ready(80);
  start_macs();
  wait_traffic_done(300_000);
  record_sink.set_ready(100);
  event_sink.set_ready(100);
  wait_passes_done();
  wait_quiet(3000);
  check_model(era_start, core_cycle + 1);
  expect_events(EVENT_DECLARED, 0, "declared");
  expect_events(EVENT_LATE_ABORT, 0, "late abort");

  for (int port = 0; port < PORTS; port++) begin
    drops[port]  = 0;
    misses[port] = 0;
    foreach (port_frames[port][index]) begin
      int value;
      tb_frame frame = port_frames[port][index];
      if (frame.has_mark("drop", value)) begin
        drops[port]++;
        if (frame.udp_ok) error($sformatf("the model accepts dropped frame %0d of port %0d",
                                          index, port));
      end
      if (frame.has_mark("miss", value)) misses[port]++;
    end
    expect_port_counter(port, STAT_PORT_FRAMES, port_frames[port].size(), "STAT_PORT_FRAMES");
    expect_port_counter(port, STAT_PORT_HDR_DROP, drops[port], "STAT_PORT_HDR_DROP");
    expect_port_counter(port, STAT_PORT_MISS, misses[port], "STAT_PORT_MISS");
    expect_port_counter(port, STAT_PORT_DISABLED, 0, "STAT_PORT_DISABLED");
  end
  for (int channel = 0; channel < 4; channel++)
  expect_channel_counter(channel, STAT_CHAN_MALFORMED, truncated && channel inside {1, 2},
                         "STAT_CHAN_MALFORMED");
  reg_read(REG_IRQ_STATUS, irq_status);
  if (!irq_status[IRQ_DROP]) error("IRQ_DROP not set after header drops");
  figure = $sformatf("%0d header drops and %0d misses counted", drops[2] + drops[3],
                     misses[3]);
endtask

// MATCH TABLE AND BOOK READ WINDOW

localparam int MATCH_SLOTS = 2 * MATCH_ROWS + MATCH_STASH;

logic [47:0] slot_key [MATCH_SLOTS];
bit          slot_used[MATCH_SLOTS];

// Slot a new key takes, or -1 for FULL, from the placement rule
function automatic int place_key(logic [47:0] key);
  int rows[2];
  int free[2];
  int row;
  foreach (rows[half]) begin
    rows[half] = match_row(key, half);
    free[half] = int'(!slot_used[2*rows[half]]) + int'(!slot_used[2*rows[half]+1]);
  end
  if (free[0] == 0 && free[1] == 0) begin
    for (int entry = 0; entry < MATCH_STASH; entry++)
    if (!slot_used[2*MATCH_ROWS+entry]) return 2 * MATCH_ROWS + entry;
    return -1;
  end
  row = free[0] >= free[1] ? rows[0] : rows[1];
  return slot_used[2*row] ? 2 * row + 1 : 2 * row;
endfunction

function automatic int find_key(logic [47:0] key);
  foreach (slot_used[slot]) if (slot_used[slot] && slot_key[slot] == key) return slot;
  return -1;
endfunction

function automatic logic [47:0] line_key(int channel, int line);
  return {model.channels[channel].address[line], 16'(model.channels[channel].udp_port[line])};
endfunction

// Match table as the case programmed it, in the order of the programming
function automatic void match_table_programmed();
  foreach (slot_used[slot]) slot_used[slot] = 0;
  for (int channel = 0; channel < MAX_CASE_CHANNELS; channel++) begin
    if (!model.channels[channel].used) continue;
    for (int line = 0; line < 2; line++) begin
      int slot = place_key(line_key(channel, line));
      if (slot >= 0) begin
        slot_used[slot] = 1;
        slot_key[slot]  = line_key(channel, line);
      end
    end
  end
endfunction

task automatic match_command(host_op_e op, logic [47:0] key, int channel, int line);
  host_status_e result;
  logic [31:0] reply;
  int slot = op == HOST_MATCH_INSERT ? (find_key(key) >= 0 ? find_key(key) : place_key(key)) :
      find_key(key);
  host_status_e expected = op == HOST_MATCH_INSERT ? (slot < 0 ? HOST_FULL : HOST_OK) :
      (slot < 0 ? HOST_NOT_FOUND : HOST_OK);
  timed_command(op, 0, {key[31:16], key[15:0]}, {9'd0, line[0], 6'(channel), key[47:32]}, 0,
                result);
  reg_read(REG_TABLE_DATA0, reply);
  if (result != expected || (expected == HOST_OK && int'(reply[8:0]) != slot))
    error($sformatf("%s of %012h answered %s in slot %0d, expected %s in slot %0d", op.name(),
                    key, result.name(), reply[8:0], expected.name(), slot));
  if (expected == HOST_OK) begin
    slot_used[slot] = op == HOST_MATCH_INSERT;
    slot_key[slot]  = key;
  end
endtask

task automatic expect_slot(int slot, logic [47:0] key, int channel, int line, bit used);
  host_status_e result;
  logic [31:0] data0, data1;
  timed_command(HOST_MATCH_READ, 24'(slot), 0, 0, 0, result);
  reg_read(REG_TABLE_DATA0, data0);
  reg_read(REG_TABLE_DATA1, data1);
  if (data1[23] != used || (used && ({data1[15:0], data0} != key || data1[21:16] != channel ||
                                     data1[22] != line[0])))
    error($sformatf("slot %0d reads %08h %08h (%s), expected key %012h channel %0d line %0d%s",
                    slot, data1, data0, result.name(), key, channel, line, used ? "" :
                    " empty"));
endtask

// Line A of channel 2 loses its key and line B of channel 3 gets its key back at held frames,
// and the table is filled to FULL and emptied again while traffic runs
task automatic test_match_live();
  int delete_frame, insert_frame;
  int deleted_slot;
  int misses[PORTS];
  longint delete_cycle, insert_cycle;
  logic [47:0] extra[$];
  longint unsigned full_start, full_end;
  watchdog_limit = 700_000;
  bring_up(case_directory, "match_book");
  delete_frame = marked_frame(2, "delete", 2);
  insert_frame = marked_frame(3, "insert", 3);
  match_table_programmed();
  match_command(HOST_MATCH_DELETE, line_key(3, 1), 3, 1);
  read_counter(STAT_MATCH_FULL, full_start);
  record_sink.set_ready(80);
  event_sink.set_ready(80);
  start_macs();

  wait_before_hold(2, delete_frame);
  deleted_slot = find_key(line_key(2, 0));
  match_command(HOST_MATCH_DELETE, line_key(2, 0), 2, 0);
  delete_cycle = core_cycle;
  release_held(2, delete_frame);
  wait_before_hold(3, insert_frame);
  match_command(HOST_MATCH_INSERT, line_key(3, 1), 3, 1);
  insert_cycle = core_cycle;
  release_held(3, insert_frame);

  // An insert of a present key updates it in its slot
  match_command(HOST_MATCH_INSERT, line_key(0, 0), 0, 0);

  // Keys of no channel until the placement rule runs out of slots, then one refused
  for (int n = 0; n < MATCH_SLOTS; n++) begin
    logic [47:0] key = {8'd239, 8'd9, 16'(n), 16'(50000 + n)};
    bit last = place_key(key) < 0;
    match_command(HOST_MATCH_INSERT, key, 40, n % 2);
    if (last) break;
    extra.push_back(key);
  end
  expect_slot(find_key(line_key(3, 1)), line_key(3, 1), 3, 1, 1);
  foreach (extra[k]) match_command(HOST_MATCH_DELETE, extra[k], 40, k % 2);
  if (!slot_used[deleted_slot]) expect_slot(deleted_slot, 0, 0, 0, 0);
  match_command(HOST_MATCH_DELETE, line_key(2, 0), 2, 0);

  wait_traffic_done(400_000);
  record_sink.set_ready(100);
  event_sink.set_ready(100);
  wait_passes_done();
  wait_quiet(3000);

  // Frames after the delete and before the insert miss the table
  foreach (misses[p]) misses[p] = 0;
  for (int port = 2; port < 4; port++) begin
    foreach (port_frames[port][index]) begin
      tb_frame frame = port_frames[port][index];
      if ((port == 2 && frame.channel == 2 && frame.line == 0 && index >= delete_frame) ||
          (port == 3 && frame.channel == 3 && frame.line == 1 && index < insert_frame)) begin
        frame.channel = -1;
        misses[port]++;
      end
    end
  end
  check_model(era_start, core_cycle + 1);
  expect_events(EVENT_DECLARED, 0, "declared");
  for (int port = 0; port < PORTS; port++)
  expect_port_counter(port, STAT_PORT_MISS, misses[port], "STAT_PORT_MISS");
  read_counter(STAT_MATCH_FULL, full_end);
  if (full_end - full_start != 1)
    error($sformatf("STAT_MATCH_FULL grew by %0d, expected 1", full_end - full_start));
  figure = $sformatf("%0d extra keys to FULL, %0d frames missed", extra.size(),
                     misses[2] + misses[3]);
endtask

typedef struct {
  int instrument;
  int venue;
  longint issued;
  longint done;
  book_read_rsp_t response;
} book_read_t;

function automatic bit side_matches(side_t side, side_model_t expected);
  return side.price == price_t'(expected.price) && side.size == size_t'(expected.size) &&
      side.state.stale == expected.stale && side.state.tag == expected.generation[0] &&
      side.state.replayed == expected.replayed;
endfunction

function automatic bit entry_matches(book_read_rsp_t response, entry_model_t expected);
  bit live_bid = model.side_live(expected.bid, expected);
  bit live_ask = model.side_live(expected.ask, expected);
  if (response.live_bid != live_bid || response.live_ask != live_ask) return 0;
  if (expected.channel < 0)
    return response.entry.bid.price == 0 && response.entry.bid.size == 0 &&
        response.entry.ask.price == 0 && response.entry.ask.size == 0 &&
        response.entry.bid.state.stale && response.entry.ask.state.stale &&
        !response.entry.halted;
  return side_matches(response.entry.bid, expected.bid) &&
      side_matches(response.entry.ask, expected.ask) && response.entry.halted == expected.halted &&
      int'(response.entry.channel) == expected.channel;
endfunction

function automatic bit consolidated_matches(cons_entry_t cons, record_t record);
  return !cons.dirty && cons.view.bid_valid == record.bid_valid &&
      cons.view.ask_valid == record.ask_valid && cons.view.bid_price == record.bid_price &&
      cons.view.ask_price == record.ask_price && cons.view.bid_size == record.bid_size &&
      cons.view.ask_size == record.ask_size && cons.view.bid_venues == record.bid_venues &&
      cons.view.ask_venues == record.ask_venues &&
      cons.view.stale_venues == record.stale_venues && cons.view.locked == record.locked &&
      cons.view.crossed == record.crossed && int'(cons.trigger.channel) == int'(record.channel) &&
      cons.trigger.seq == record.seq && cons.trigger.stamp == record.stamp;
endfunction

// A read lies between the last record of its instrument offered before the command and the
// first one whose message arrived after BUSY cleared
function automatic bit read_explained(book_read_t read, output int low, output int high);
  bit found = 0;
  low  = -1;
  high = -1;
  foreach (model.records[k]) begin
    if (int'(model.record_fields[k].instrument) != read.instrument) continue;
    if (model.records[k].valid_cycle < read.issued) low = k;
  end
  foreach (model.records[k]) begin
    tb_op op = model.record_op[k];
    entry_model_t candidates[$];
    bit overflowed;
    if (int'(model.record_fields[k].instrument) != read.instrument || k < low) continue;
    if (op != null ? op.message.ingress >= read.done : model.records[k].valid_cycle >= read.done)
      continue;
    high = k;
    if (!consolidated_matches(read.response.cons, model.record_fields[k])) continue;
    model.candidates_for(read.instrument, read.venue, k, candidates, overflowed);
    foreach (candidates[c]) if (entry_matches(read.response, candidates[c])) found = 1;
  end
  return found;
endfunction

task automatic test_book_window();
  book_read_t reads[$];
  int wrong = 0;
  watchdog_limit = 600_000;
  bring_up(case_directory, "match_book");
  release_held(2, marked_frame(2, "delete", 2));
  release_held(3, marked_frame(3, "insert", 3));
  record_sink.set_ready(90);
  event_sink.set_ready(85);
  start_macs();

  // Reads start once every instrument has records and stop with the traffic
  wait_cycles(32000);
  while (!macs_done()) begin
    book_read_t read;
    host_status_e result;
    logic [31:0] words[16];
    read.instrument = $urandom_range(7);
    read.venue = $urandom_range(VENUES - 1);
    timed_command(HOST_BOOK_READ, {7'd0, 1'($urandom), 3'(read.venue), 13'(read.instrument)}, 0,
                  0, 0, result);
    read.issued = command_issued;
    read.done = command_done;
    if (result != HOST_OK) error($sformatf("book read answered %s", result.name()));
    foreach (words[w]) reg_read(BOOK_WINDOW_BASE + 20'(4 * w), words[w]);
    read.response = book_read_rsp_t'({words[13][17:0], words[12], words[11], words[10], words[9],
                                      words[8], words[7], words[6], words[5], words[4], words[3],
                                      words[2], words[1], words[0]});
    if (words[13][31:18] != 0 || words[14] != 0 || words[15] != 0)
      error("book window bits above 433 are not zero");
    reads.push_back(read);
    wait_cycles($urandom_range(300, 900));
  end

  wait_traffic_done(400_000);
  record_sink.set_ready(100);
  event_sink.set_ready(100);
  wait_passes_done();
  wait_quiet(3000);
  check_model(era_start, core_cycle + 1);
  expect_events(EVENT_DECLARED, 0, "declared");
  if (count_reason(REASON_CONFLATED) > 0)
    error("records were conflated, so the reads cannot be placed between records");
  foreach (reads[r]) begin
    int low, high;
    if (!read_explained(reads[r], low, high) && wrong++ < 5)
      error($sformatf(
            "book read %0d of instrument %0d venue %0d (cycles %0d to %0d) matches no state between records %0d and %0d: venue bid %0d x%0d ask %0d x%0d live %0d%0d, consolidated bid %0d x%0d ask %0d x%0d trigger %0d/%0d",
            r, reads[r].instrument, reads[r].venue, reads[r].issued, reads[r].done, low, high,
            reads[r].response.entry.bid.price, reads[r].response.entry.bid.size,
            reads[r].response.entry.ask.price, reads[r].response.entry.ask.size,
            reads[r].response.live_bid, reads[r].response.live_ask,
            reads[r].response.cons.view.bid_price, reads[r].response.cons.view.bid_size,
            reads[r].response.cons.view.ask_price, reads[r].response.cons.view.ask_size,
            reads[r].response.cons.trigger.channel, reads[r].response.cons.trigger.seq));
  end
  if (wrong > 0) error($sformatf("%0d of %0d book reads match no state", wrong, reads.size()));
  if (reads.size() < 20) error($sformatf("only %0d book reads during the traffic", reads.size()));
  figure = $sformatf("%0d book reads placed between records", reads.size());
endtask

// TEST SELECTION

function automatic bit modes_test_exists(string name);
  return name inside {"top_arb_modes", "top_templates", "top_ticker_keys", "top_output_modes"};
endfunction

function automatic bit modes_late_test_exists(string name);
  return name inside {"top_header_errors", "top_truncated_frame", "top_match_live",
                      "top_book_window"};
endfunction

task automatic run_modes_test(string name);
  case (name)
    "top_arb_modes": test_arb_modes();
    "top_templates": test_templates();
    "top_ticker_keys": test_ticker_keys();
    default: test_output_modes();
  endcase
endtask

task automatic run_modes_late_test(string name);
  case (name)
    "top_header_errors": test_header_errors(0);
    "top_truncated_frame": test_header_errors(1);
    "top_match_live": test_match_live();
    "top_book_window": test_book_window();
    default: ;
  endcase
endtask
