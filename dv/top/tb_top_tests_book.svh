// INSTRUMENT MAP AND BOOK AT FULL RATE

// HITLESS TICKER COMMANDS

typedef struct {
  longint unsigned key;
  int              after;    // instrument once the command is done, -1 when deleted
  longint          issued;   // cycle before the command register write
  longint          done;     // cycle BUSY was read clear
} ticker_change_t;

ticker_change_t ticker_changes[$];
int             ticker_first   [longint unsigned];

function automatic longint unsigned ticker_text(string text);
  longint unsigned key = 0;
  for (int i = 0; i < 8; i++) key = key << 8 | longint'(text[i]);
  return key;
endfunction

// Instruments a key taken between two cycles can map to. A key taken before the command is
// accepted sees the old entry, one taken after BUSY clears the new one, and one in between either.
function automatic void ticker_choices(longint unsigned key, longint lower, longint upper,
                                       ref int allowed[$]);
  int value = ticker_first[key];
  longint from = 0;
  allowed.delete();
  foreach (ticker_changes[i]) begin
    if (ticker_changes[i].key != key) continue;
    if (lower < ticker_changes[i].issued && upper >= from) allowed.push_back(value);
    if (lower <= ticker_changes[i].done && upper >= ticker_changes[i].issued) begin
      allowed.push_back(value);
      allowed.push_back(ticker_changes[i].after);
    end
    value = ticker_changes[i].after;
    from  = ticker_changes[i].done + 1;
  end
  if (upper >= from) allowed.push_back(value);
  allowed = allowed.unique();
endfunction

task automatic test_ticker_hitless();
  localparam int CHANGES = 12;
  localparam int SPACING = 2200;
  localparam longint LOAD_START = 21_700;  // core cycles from the MAC start to the load
  string names[CHANGES] = '{
      "NEWTCK00",
      "MOVETK00",
      "GONETK00",
      "NEWTCK00",
      "MOVETK00",
      "GONETK00",
      "NEWTCK00",
      "MOVETK00",
      "GONETK00",
      "MOVETK00",
      "NEWTCK00",
      "GONETK00"
  };
  int targets[CHANGES] = '{200, 203, -1, -1, 202, 201, 204, -1, 205, 202, -1, 201};
  longint record_cycle[int][int];
  int record_instrument[int][int];
  longint bound[int][int];
  int watched = 0;
  int between = 0;
  int took_new = 0;
  int wrong = 0;
  longint start;
  host_status_e result;
  watchdog_limit = 1_500_000;
  bring_up(case_directory, "ticker_hitless");
  ticker_changes.delete();
  ticker_first.delete();
  ticker_first[ticker_text("NEWTCK00")] = -1;
  ticker_first[ticker_text("GONETK00")] = 201;
  ticker_first[ticker_text("MOVETK00")] = 202;
  record_sink.set_ready(100);
  event_sink.set_ready(100);
  start_macs();
  start = core_cycle + LOAD_START;

  // Commands while every port runs at line rate
  for (int change = 0; change < CHANGES; change++) begin
    longint unsigned key = ticker_text(names[change]);
    ticker_change_t entry;
    while (core_cycle < start + 1500 + SPACING * change) wait_cycles(1);
    if (targets[change] < 0)
      timed_command(HOST_TICKER_DELETE, 0, key[31:0], key[63:32], 0, result);
    else
      timed_command(HOST_TICKER_INSERT, 0, key[31:0], key[63:32], 32'(targets[change]), result);
    if (result != HOST_OK)
      error($sformatf("command %0d on %s answered %s", change, names[change], result.name()));
    if (macs_done()) error($sformatf("command %0d came after the traffic", change));
    entry = '{key: key, after: targets[change], issued: command_issued, done: command_done};
    ticker_changes.push_back(entry);
    note($sformatf("%s to %0d in cycles %0d to %0d", names[change], targets[change],
                   command_issued, command_done));
  end
  wait_traffic_done(600_000);
  wait_quiet(3000);

  // Each live record names its message, and every later record of the channel bounds the cycle
  // in which that message's key was looked up
  foreach (record_sink.beats[i]) begin
    record_t record = record_t'(record_sink.beats[i].data);
    if (record.reason != REASON_UPDATE) continue;
    record_cycle[int'(record.channel)][int'(record.seq)] = record_sink.beats[i].valid_cycle;
    record_instrument[int'(record.channel)][int'(record.seq)] = int'(record.instrument);
  end
  foreach (record_cycle[channel]) begin
    longint earliest = -1;
    int seq;
    if (!record_cycle[channel].last(seq)) continue;
    do begin
      if (earliest < 0 || record_cycle[channel][seq] < earliest)
        earliest = record_cycle[channel][seq];
      bound[channel][seq] = earliest;
    end while (record_cycle[channel].prev(seq));
  end

  // Messages of the changed tickers take the instrument they showed, if the rule allows it
  model.gather_deliveries(era_start, core_cycle + 1);
  foreach (model.message_list[m]) begin
    tb_message message = model.message_list[m];
    longint upper = longint'(1) << 62;
    int seen;
    int allowed[$];
    int later;
    bit effect_possible = message.action != int'(ACT_IGNORE) && !message.overflow;
    if (!ticker_first.exists(message.key) || message.ingress < 0) continue;
    later = int'(message.seq);
    if (bound.exists(message.channel)) begin
      if (bound[message.channel].exists(later)) upper = bound[message.channel][later];
      else if (bound[message.channel].next(later)) upper = bound[message.channel][later];
    end
    ticker_choices(message.key, message.ingress, upper, allowed);
    watched++;
    if (allowed.size() > 1) between++;
    if (!effect_possible) continue;
    seen = record_instrument.exists(message.channel) &&
        record_instrument[message.channel].exists(int'(message.seq)) ?
        record_instrument[message.channel][int'(message.seq)] : -1;
    if (!(seen inside {allowed})) begin
      if (wrong++ < 10)
        error($sformatf(
              "channel %0d seq %0d of %016h (ingress %0d, looked up by %0d) went to %0d, allowed %p",
              message.channel,
              message.seq,
              message.key,
              message.ingress,
              upper,
              seen,
              allowed
              ));
      continue;
    end
    if (allowed.size() > 1 && seen == allowed[$]) took_new++;
    if (seen != message.instrument) model.remap_message(message, seen);
  end
  if (wrong > 0) error($sformatf("%0d messages of changed tickers mapped wrongly", wrong));
  if (between == 0) error("no message of a changed ticker was looked up during a command");

  // Every other message against the model, counters included
  check_model(era_start, core_cycle + 1);
  expect_events(EVENT_DECLARED, 0, "declared");
  for (int channel = 0; channel < 8; channel++)
  expect_channel_counter(channel, STAT_CHAN_SKIPPED, skipped_messages(channel),
                         "STAT_CHAN_SKIPPED");
  figure = $sformatf(
      "%0d commands, %0d messages of changed tickers, %0d during a command (%0d took the new entry)",
      CHANGES,
      watched,
      between,
      took_new
  );
endtask

// BACK-TO-BACK UPDATES ACROSS VENUES

task automatic test_venue_burst();
  int pairs = 0;
  int bid_clear_pairs = 0;
  int ask_clear_pairs = 0;
  int run = 1;
  int longest = 1;
  watchdog_limit = 800_000;
  bring_up(case_directory, "venue_burst");
  record_sink.set_ready(100);
  event_sink.set_ready(100);
  start_macs();
  wait_traffic_done(400_000);
  wait_quiet(3000);
  check_model(era_start, core_cycle + 1);
  expect_events(EVENT_DECLARED, 0, "declared");

  // Updates of one instrument from two venues in adjacent book slots
  for (int i = 1; i < model.records.size(); i++) begin
    record_t record = model.record_fields[i];
    record_t previous = model.record_fields[i-1];
    tb_message trigger = model.record_trigger[i-1];
    bit adjacent = record.reason == REASON_UPDATE && previous.reason == REASON_UPDATE &&
        model.records[i].valid_cycle - model.records[i-1].valid_cycle == 2;
    run = adjacent ? run + 1 : 1;
    if (run > longest) longest = run;
    if (!adjacent || record.instrument != previous.instrument ||
        record.channel == previous.channel)
      continue;
    pairs++;
    if (trigger != null && trigger.action == int'(ACT_CLEAR) && previous.channel == 3)
      bid_clear_pairs++;
    if (trigger != null && trigger.action == int'(ACT_CLEAR) && previous.channel == 5)
      ask_clear_pairs++;
  end
  // A round offers 96 updates in about 135 cycles against 192 cycles of book slots, so once its
  // backlog forms the book must take at least half of them back to back
  if (longest < 48) error($sformatf("the longest run of records two cycles apart is %0d", longest));
  if (bid_clear_pairs == 0 || ask_clear_pairs == 0)
    error($sformatf(
          "no other venue's update directly after a clear of the best bid (%0d) or ask (%0d)",
          bid_clear_pairs,
          ask_clear_pairs
          ));
  figure = $sformatf(
      "%0d adjacent updates of one instrument from two venues, %0d after a best-bid clear, %0d after a best-ask clear, longest full-rate run %0d records",
      pairs,
      bid_clear_pairs,
      ask_clear_pairs,
      longest
  );
endtask

// TEST SELECTION

function automatic bit book_test_exists(string name);
  return name inside {"top_ticker_hitless", "top_venue_burst"};
endfunction

task automatic run_book_test(string name);
  case (name)
    "top_ticker_hitless": test_ticker_hitless();
    "top_venue_burst": test_venue_burst();
    default: begin
      $display("FAIL %s: unknown test", name);
      $fatal(1, "unknown test");
    end
  endcase
endtask
