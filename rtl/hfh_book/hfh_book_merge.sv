// Applies one operation to the eight venue entries of an instrument and checks liveness.
module hfh_book_merge #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    localparam int unsigned CHANNELS = hfh_pkg::MAX_CHANNELS,
    localparam int unsigned VENUES = hfh_book_pkg::VENUES
) (
    input hfh_book_pkg::op_kind_e                    kind,
    // The trigger and key fields of the message are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input hfh_pkg::book_upd_t                        update,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       [CHANNELS-1:0] sweep_channels,
    input hfh_book_pkg::venue_state_t [  VENUES-1:0] states,
    input logic                       [  VENUES-1:0] bid_nonzero,     // size before the operation
    input logic                       [  VENUES-1:0] ask_nonzero,
    input logic                       [CHANNELS-1:0] epoch,
    input logic                       [CHANNELS-1:0] merge_stale,

    output hfh_book_pkg::venue_state_t [VENUES-1:0] states_next,
    output logic                       [VENUES-1:0] write_bid,     // bid price and size replaced
    output logic                       [VENUES-1:0] write_ask,
    output hfh_book_pkg::quote_t                    bid_new,
    output hfh_book_pkg::quote_t                    ask_new,
    output logic                       [VENUES-1:0] write_mask,
    output logic                       [VENUES-1:0] live_bid,
    output logic                       [VENUES-1:0] live_ask,
    output logic                       [VENUES-1:0] bid_quoted,
    output logic                       [VENUES-1:0] ask_quoted,
    output logic                       [VENUES-1:0] stale_venues,
    output logic                                    taken,         // message not dropped
    output logic                                    dropped,       // replay failed the epoch check
    output logic                                    side_changed   // sweep marked a side stale
);

  import hfh_pkg::*;

  logic                     message;
  logic                     replay;
  logic                     writer_epoch;
  logic                     writer_merge;
  logic                     want_bid;
  logic                     want_ask;
  logic                     halt;
  side_state_t              written_state;
  logic                     init;
  logic                     sweep_step;
  action_e                  action;
  chan_t       [VENUES-1:0] owner_channels;
  logic        [VENUES-1:0] owner_epochs;
  logic        [VENUES-1:0] owner_merges;
  logic        [VENUES-1:0] owner_sweeps;

  // MESSAGE DECODE
  assign message = (kind == hfh_book_pkg::OP_UPDATE);
  assign replay = (update.origin == ORIGIN_REPLAY);
  assign writer_epoch = epoch[update.channel];
  assign writer_merge = merge_stale[update.channel];
  assign dropped = message && replay && (update.epoch != writer_epoch || writer_merge);
  assign taken = message && !dropped;
  assign init = (kind == hfh_book_pkg::OP_INIT);
  assign sweep_step = (kind == hfh_book_pkg::OP_SWEEP);
  assign action = message ? update.action : ACT_IGNORE;
  assign halt = (action == ACT_HALT);

  // Initialization writes both sides through the message path, empty and stale
  assign written_state = init ?
      '{stale: 1'b1, tag: 1'b0, replayed: 1'b0} :
      '{stale: 1'b0, tag: writer_epoch, replayed: replay};

  always_comb begin
    want_bid = 1'b0;
    want_ask = 1'b0;
    bid_new  = '0;
    ask_new  = '0;
    unique case (action)
      ACT_QUOTE2, ACT_QUOTE1: begin
        want_bid = (action == ACT_QUOTE2) || (update.side == SIDE_BID);
        want_ask = (action == ACT_QUOTE2) || (update.side == SIDE_ASK);
        bid_new  = '{price: update.bid_price, size: update.bid_size};
        ask_new  = '{price: update.ask_price, size: update.ask_size};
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

  // OWNER FLAGS
  for (genvar venue = 0; venue < VENUES; venue++) begin : g_channel
    assign owner_channels[venue] = states[venue].channel;
  end

  hfh_book_owner u_owner (
      .channels      (owner_channels),
      .epoch         (epoch),
      .merge_stale   (merge_stale),
      .sweep_channels(sweep_channels),
      .owner_epoch   (owner_epochs),
      .owner_merge   (owner_merges),
      .owner_sweep   (owner_sweeps)
  );

  // PER VENUE
  for (genvar venue = 0; venue < VENUES; venue++) begin : g_venue
    hfh_book_pkg::venue_state_t entry;
    hfh_book_pkg::venue_state_t next;
    logic                       owner_epoch;
    logic                       owner_merge;
    logic                       owner_sweep;
    logic                       keep_bid;
    logic                       keep_ask;
    logic                       target;
    logic                       refused;
    logic                       written;
    logic                       mark_bid;
    logic                       mark_ask;
    logic                       next_epoch;
    logic                       next_merge;
    logic                       bid_sized;
    logic                       ask_sized;

    assign entry = states[venue];

    assign owner_epoch = owner_epochs[venue];
    assign owner_merge = owner_merges[venue];
    assign owner_sweep = owner_sweeps[venue];

    // A replay leaves a side alone if it was written live in the epoch of the entry's channel.
    // Merge-stale is left out on purpose, because the sides such a channel writes are still
    // newer than the replay.
    assign keep_bid = !entry.bid.stale && entry.bid.tag == owner_epoch && !entry.bid.replayed;
    assign keep_ask = !entry.ask.stale && entry.ask.tag == owner_epoch && !entry.ask.replayed;

    // Message write, a replay all or nothing
    always_comb begin
      target           = taken && (venue < CFG.venues) && (update.venue == venue_t'(venue));
      refused          = replay && ((want_bid && keep_bid) || (want_ask && keep_ask));
      write_bid[venue] = (target && want_bid && !refused) || (init && venue < CFG.venues);
      write_ask[venue] = (target && want_ask && !refused) || (init && venue < CFG.venues);
      written          = write_bid[venue] || write_ask[venue];
    end

    // Sweep marking
    assign mark_bid = sweep_step && (venue < CFG.venues) && owner_sweep && !entry.bid.stale &&
        entry.bid.tag != owner_epoch;
    assign mark_ask = sweep_step && (venue < CFG.venues) && owner_sweep && !entry.ask.stale &&
        entry.ask.tag != owner_epoch;

    always_comb begin
      next = entry;

      if (write_bid[venue]) begin
        next.bid = written_state;
      end
      if (write_ask[venue]) begin
        next.ask = written_state;
      end
      if (written) begin
        next.halted  = halt && update.halted;
        next.channel = init ? '0 : update.channel;
        if (entry.channel != update.channel) begin
          if (!write_bid[venue]) next.bid.stale = 1'b1;
          if (!write_ask[venue]) next.ask.stale = 1'b1;
        end
      end

      if (mark_bid) begin
        next.bid = '{stale: 1'b1, tag: owner_epoch, replayed: 1'b1};
      end
      if (mark_ask) begin
        next.ask = '{stale: 1'b1, tag: owner_epoch, replayed: 1'b1};
      end

      // The initialization word is selected last, so that the unknown word a macro returns
      // before its first write never reaches it, also in a four-state netlist simulation
      if (init) begin
        next = '{bid: written_state, ask: written_state, halted: 1'b0, channel: '0};
      end
    end

    assign states_next[venue] = next;
    assign write_mask[venue] = (venue < CFG.venues) && (written || mark_bid || mark_ask);

    // Liveness after the operation
    assign next_epoch = written ? writer_epoch : owner_epoch;
    assign next_merge = written ? writer_merge : owner_merge;

    always_comb begin
      live_bid[venue] = (venue < CFG.venues) && !next.bid.stale && next.bid.tag == next_epoch &&
          !next_merge;
      live_ask[venue] = (venue < CFG.venues) && !next.ask.stale && next.ask.tag == next_epoch &&
          !next_merge;
      stale_venues[venue] = (venue < CFG.venues) && !(live_bid[venue] && live_ask[venue]);
    end

    // Tree leaves
    assign bid_sized = write_bid[venue] ? (bid_new.size != '0) : bid_nonzero[venue];
    assign ask_sized = write_ask[venue] ? (ask_new.size != '0) : ask_nonzero[venue];
    assign bid_quoted[venue] = live_bid[venue] && !next.halted && bid_sized;
    assign ask_quoted[venue] = live_ask[venue] && !next.halted && ask_sized;
  end

  always_comb begin
    side_changed = 1'b0;
    for (int venue = 0; venue < VENUES; venue++) begin
      side_changed |= sweep_step && write_mask[venue];
    end
  end

endmodule
