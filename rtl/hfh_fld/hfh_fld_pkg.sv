// Types shared by the decoder stages.
package hfh_fld_pkg;

  // Message fields that pass the normalizer unchanged
  typedef struct packed {
    logic    token;
    hfh_pkg::token_e  token_kind;
    hfh_pkg::action_e action;
    hfh_pkg::venue_t  venue;
    hfh_pkg::chan_t   channel;
    hfh_pkg::origin_e origin;
    logic    epoch;
    logic    every_change;
    hfh_pkg::seq_t    seq;
    hfh_pkg::time_t   stamp;
  } meta_t;

  // One normalizer slot. A book-bound message takes two, every other message one.
  typedef struct packed {
    logic            first;     // first slot of a book-bound message
    logic            last;
    meta_t           meta;
    logic [2:0]      scale;
    hfh_pkg::price_t price;
    logic            overflow;  // wire value has bits above the price width
    hfh_pkg::size_t  size;
    logic            flag;      // side byte means bid, or halt field is nonzero
  } item_t;

endpackage
