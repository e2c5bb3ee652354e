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

  // Message fields of a template
  typedef enum logic [2:0] {
    FIELD_TYPE,
    FIELD_KEY,
    FIELD_SIDE,
    FIELD_BID_PRICE,
    FIELD_BID_SIZE,
    FIELD_ASK_PRICE,
    FIELD_ASK_SIZE,
    FIELD_HALT
  } field_e;

  // Framing fields belong to hfh_split
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic hfh_pkg::field_t template_field(input hfh_pkg::template_t layout,
                                                     input field_e which);
    unique case (which)
      FIELD_TYPE: return layout.msg_type;
      FIELD_KEY: return layout.key;
      FIELD_SIDE: return layout.side;
      FIELD_BID_PRICE: return layout.bid_price;
      FIELD_BID_SIZE: return layout.bid_size;
      FIELD_ASK_PRICE: return layout.ask_price;
      FIELD_ASK_SIZE: return layout.ask_size;
      default: return layout.halt;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
