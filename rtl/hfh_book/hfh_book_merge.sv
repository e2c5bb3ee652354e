// Applies one operation to the eight venue entries of an instrument and checks liveness.
module hfh_book_merge #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    localparam int unsigned CHANNELS = hfh_pkg::MAX_CHANNELS,
    localparam int unsigned VENUES = hfh_book_pkg::VENUES
) (
    input hfh_book_pkg::op_kind_e                  kind,
    // The trigger and key fields of the message are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input hfh_pkg::book_upd_t                      update,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     [CHANNELS-1:0] sweep_channels,
    input hfh_book_pkg::venue_row_t                entries,
    input logic                     [CHANNELS-1:0] epoch,
    input logic                     [CHANNELS-1:0] merge_stale,

    output hfh_book_pkg::venue_row_t              entries_next,
    output logic                     [VENUES-1:0] write_mask,
    output logic                     [VENUES-1:0] live_bid,
    output logic                     [VENUES-1:0] live_ask,
    output logic                     [VENUES-1:0] bid_quoted,
    output logic                     [VENUES-1:0] ask_quoted,
    output logic                     [VENUES-1:0] stale_venues,
    output logic                                  taken,         // message not dropped
    output logic                                  dropped,       // replay failed the epoch check
    output logic                                  side_changed   // sweep marked a side stale
);

  import hfh_pkg::*;

  logic        message;
  logic        replay;
  logic        writer_epoch;
  logic        writer_merge;
  logic        want_bid;
  logic        want_ask;
  logic        halt;
  price_t      bid_price;
  size_t       bid_size;
  price_t      ask_price;
  size_t       ask_size;
  side_state_t written_state;
  logic        init;
  action_e     action;

  // MESSAGE DECODE
  assign message = (kind == hfh_book_pkg::OP_UPDATE);
  assign replay = (update.origin == ORIGIN_REPLAY);
  assign writer_epoch = epoch[update.channel];
  assign writer_merge = merge_stale[update.channel];
  assign dropped = message && replay && (update.epoch != writer_epoch || writer_merge);
  assign taken = message && !dropped;
  assign init = (kind == hfh_book_pkg::OP_INIT);
  assign action = message ? update.action : ACT_IGNORE;
  assign halt = (action == ACT_HALT);

  // Initialization writes both sides through the message path, empty and stale
  assign written_state = init ?
      '{stale: 1'b1, tag: 1'b0, replayed: 1'b0} :
      '{stale: 1'b0, tag: writer_epoch, replayed: replay};

  always_comb begin
    want_bid  = 1'b0;
    want_ask  = 1'b0;
    bid_price = '0;
    bid_size  = '0;
    ask_price = '0;
    ask_size  = '0;
    unique case (action)
      ACT_QUOTE2: begin
        want_bid  = 1'b1;
        want_ask  = 1'b1;
        bid_price = update.bid_price;
        bid_size  = update.bid_size;
        ask_price = update.ask_price;
        ask_size  = update.ask_size;
      end
      ACT_QUOTE1: begin
        want_bid  = (update.side == SIDE_BID);
        want_ask  = (update.side == SIDE_ASK);
        bid_price = update.bid_price;
        bid_size  = update.bid_size;
        ask_price = update.ask_price;
        ask_size  = update.ask_size;
      end
      ACT_CLEAR: begin
        want_bid = (update.side == SIDE_BID);
        want_ask = (update.side == SIDE_ASK);
      end
      ACT_HALT: begin
        want_bid = 1'b1;
        want_ask = 1'b1;
      end
      default: ;
    endcase
  end

  // PER VENUE
  for (genvar venue = 0; venue < VENUES; venue++) begin : g_venue
    venue_entry_t entry;
    venue_entry_t next;
    logic         owner_epoch;
    logic         owner_merge;
    logic         keep_bid;
    logic         keep_ask;
    logic         target;
    logic         refused;
    logic         write_bid;
    logic         write_ask;
    logic         written;
    logic         mark_bid;
    logic         mark_ask;
    logic         sweep_hit;
    logic         next_epoch;
    logic         next_merge;

    assign entry = entries[venue];
    assign owner_epoch = epoch[entry.channel];
    assign owner_merge = merge_stale[entry.channel];

    // A replay leaves a side alone if it is live and was written live in this epoch
    assign keep_bid = !entry.bid.state.stale && entry.bid.state.tag == owner_epoch &&
        !owner_merge && !entry.bid.state.replayed;
    assign keep_ask = !entry.ask.state.stale && entry.ask.state.tag == owner_epoch &&
        !owner_merge && !entry.ask.state.replayed;

    // Message write, a replay all or nothing
    always_comb begin
      target    = taken && (venue < CFG.venues) && (update.venue == venue_t'(venue));
      refused   = replay && ((want_bid && keep_bid) || (want_ask && keep_ask));
      write_bid = (target && want_bid && !refused) || (init && venue < CFG.venues);
      write_ask = (target && want_ask && !refused) || (init && venue < CFG.venues);
      written   = write_bid || write_ask;
    end

    // Sweep marking
    assign sweep_hit = (kind == hfh_book_pkg::OP_SWEEP) && (venue < CFG.venues) &&
        sweep_channels[entry.channel];
    assign mark_bid = sweep_hit && !entry.bid.state.stale && entry.bid.state.tag != owner_epoch;
    assign mark_ask = sweep_hit && !entry.ask.state.stale && entry.ask.state.tag != owner_epoch;

    always_comb begin
      next = entry;

      if (write_bid) begin
        next.bid = '{price: bid_price, size: bid_size, state: written_state};
      end
      if (write_ask) begin
        next.ask = '{price: ask_price, size: ask_size, state: written_state};
      end
      if (written) begin
        next.halted  = halt && update.halted;
        next.channel = init ? '0 : update.channel;
        if (entry.channel != update.channel) begin
          if (!write_bid) next.bid.state.stale = 1'b1;
          if (!write_ask) next.ask.state.stale = 1'b1;
        end
      end

      if (mark_bid) begin
        next.bid.state = '{stale: 1'b1, tag: owner_epoch, replayed: 1'b1};
      end
      if (mark_ask) begin
        next.ask.state = '{stale: 1'b1, tag: owner_epoch, replayed: 1'b1};
      end
    end

    assign entries_next[venue] = next;
    assign write_mask[venue] = (venue < CFG.venues) && (written || mark_bid || mark_ask);

    // Liveness after the operation
    assign next_epoch = written ? writer_epoch : owner_epoch;
    assign next_merge = written ? writer_merge : owner_merge;

    always_comb begin
      live_bid[venue] = (venue < CFG.venues) && !next.bid.state.stale &&
          next.bid.state.tag == next_epoch && !next_merge;
      live_ask[venue] = (venue < CFG.venues) && !next.ask.state.stale &&
          next.ask.state.tag == next_epoch && !next_merge;
      stale_venues[venue] = (venue < CFG.venues) && !(live_bid[venue] && live_ask[venue]);
    end

    // Tree leaves
    assign bid_quoted[venue] = live_bid[venue] && !next.halted && next.bid.size != '0;
    assign ask_quoted[venue] = live_ask[venue] && !next.halted && next.ask.size != '0;
  end

  always_comb begin
    side_changed = 1'b0;
    for (int venue = 0; venue < VENUES; venue++) begin
      side_changed |= (kind == hfh_book_pkg::OP_SWEEP) && write_mask[venue];
    end
  end

endmodule
