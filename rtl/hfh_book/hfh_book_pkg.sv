// Types shared by the book pipeline.
package hfh_book_pkg;

  localparam int unsigned VENUES = hfh_pkg::MAX_VENUES;
  localparam int unsigned NODE_SUM_W = hfh_pkg::SIZE_W + $clog2(VENUES);  // sum of every venue

  typedef enum logic [2:0] {
    OP_UPDATE  = 3'd0,  // message from hfh_sym, IGNORE included
    OP_TOKEN   = 3'd1,
    OP_REISSUE = 3'd2,
    OP_READ    = 3'd3,
    OP_SWEEP   = 3'd4,
    OP_INIT    = 3'd5
  } op_kind_e;

  // Venue entries of one instrument, venue 0 in the low word
  typedef hfh_pkg::venue_entry_t [VENUES-1:0] venue_row_t;

  // Price and size of one side, which the merge only overwrites
  typedef struct packed {
    hfh_pkg::price_t price;
    hfh_pkg::size_t  size;
  } quote_t;

  // Every other field of a venue entry, which the merge reads and decides on
  typedef struct packed {
    hfh_pkg::side_state_t bid;
    hfh_pkg::side_state_t ask;
    logic                 halted;
    hfh_pkg::chan_t       channel;
  } venue_state_t;

  // Best price on one side with its summed size and venue mask
  typedef struct packed {
    logic                  valid;
    hfh_pkg::price_t       price;
    logic [NODE_SUM_W-1:0] size;
    logic [VENUES-1:0]     venues;
  } node_t;

  // Operation as granted, held for the read and merge cycles
  typedef struct packed {
    op_kind_e                         kind;
    hfh_pkg::inst_t                   instrument;
    hfh_pkg::book_upd_t               update;
    logic [hfh_pkg::MAX_CHANNELS-1:0] sweep_channels;
    hfh_pkg::venue_t                  read_venue;
    logic                             every_change;
  } op_t;

  // Consolidated bank entry without the trigger, which has a bank of its own
  typedef struct packed {
    hfh_pkg::view_t view;
    logic           dirty;
  } cons_state_t;

  // The same as stored, sizes cut to the width of a sum of every venue
  typedef struct packed {
    logic                           bid_valid;
    logic                           ask_valid;
    hfh_pkg::price_t                bid_price;
    hfh_pkg::price_t                ask_price;
    logic [NODE_SUM_W-1:0]          bid_size;
    logic [NODE_SUM_W-1:0]          ask_size;
    logic [hfh_pkg::MAX_VENUES-1:0] bid_venues;
    logic [hfh_pkg::MAX_VENUES-1:0] ask_venues;
    logic [hfh_pkg::MAX_VENUES-1:0] stale_venues;
    logic                           locked;
    logic                           crossed;
    logic                           dirty;
  } cons_word_t;

  function automatic cons_word_t cons_pack(input cons_state_t entry);
    return
    '{
        bid_valid: entry.view.bid_valid,
        ask_valid: entry.view.ask_valid,
        bid_price: entry.view.bid_price,
        ask_price: entry.view.ask_price,
        bid_size: entry.view.bid_size[NODE_SUM_W-1:0],
        ask_size: entry.view.ask_size[NODE_SUM_W-1:0],
        bid_venues: entry.view.bid_venues,
        ask_venues: entry.view.ask_venues,
        stale_venues: entry.view.stale_venues,
        locked: entry.view.locked,
        crossed: entry.view.crossed,
        dirty: entry.dirty
    }
    ;
  endfunction

  function automatic cons_state_t cons_unpack(input cons_word_t word);
    return
    '{
        view: '{
            bid_valid: word.bid_valid,
            ask_valid: word.ask_valid,
            bid_price: word.bid_price,
            ask_price: word.ask_price,
            bid_size: hfh_pkg::sum_t'(word.bid_size),
            ask_size: hfh_pkg::sum_t'(word.ask_size),
            bid_venues: word.bid_venues,
            ask_venues: word.ask_venues,
            stale_venues: word.stale_venues,
            locked: word.locked,
            crossed: word.crossed
        },
        dirty: word.dirty
    }
    ;
  endfunction

  // Operation after the merge, carried to the record decision
  typedef struct packed {
    op_kind_e          kind;
    hfh_pkg::inst_t    instrument;
    hfh_pkg::chan_t    channel;
    hfh_pkg::origin_e  origin;
    hfh_pkg::token_e   token_kind;
    hfh_pkg::venue_t   read_venue;
    hfh_pkg::outcome_e outcome;
    logic              epoch;           // E[c] as a token left it
    logic              has_instrument;
    logic              every_change;
    logic              applied;         // message taken and not IGNORE
    logic              side_changed;    // sweep marked a side stale
    logic [VENUES-1:0] stale_venues;
  } late_op_t;

  // Tokens and IGNORE messages name no instrument and skip the banks
  function automatic logic has_instrument(input op_kind_e kind, input hfh_pkg::action_e action);
    return !(kind == OP_TOKEN || (kind == OP_UPDATE && action == hfh_pkg::ACT_IGNORE));
  endfunction

  function automatic venue_state_t state_of(input hfh_pkg::venue_entry_t entry);
    return
    '{bid: entry.bid.state, ask: entry.ask.state, halted: entry.halted, channel: entry.channel}
    ;
  endfunction

  function automatic hfh_pkg::venue_entry_t entry_of(input quote_t bid, input quote_t ask,
                                                     input venue_state_t state);
    return
    '{
        bid: '{price: bid.price, size: bid.size, state: state.bid},
        ask: '{price: ask.price, size: ask.size, state: state.ask},
        halted: state.halted,
        channel: state.channel
    }
    ;
  endfunction

  // Entry written by the initialization walk, every side stale and empty
  function automatic hfh_pkg::venue_entry_t reset_entry();
    hfh_pkg::venue_entry_t entry;
    entry = '0;
    entry.bid.state.stale = 1'b1;
    entry.ask.state.stale = 1'b1;
    return entry;
  endfunction

endpackage
