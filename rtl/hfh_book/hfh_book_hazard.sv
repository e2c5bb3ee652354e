// In-flight entries keyed by instrument, forwarded in place of a bank read that is out of date.
module hfh_book_hazard #(
    localparam int unsigned VENUES  = hfh_book_pkg::VENUES,
    localparam int unsigned QUOTE_W = $bits(hfh_book_pkg::quote_t)
) (
    input logic clk,
    input logic rst_n,
    input logic read_cycle,

    // Venue entries: an operation is looked up in its read cycle against the row merged just before
    input  logic                                    read_valid,
    input  hfh_pkg::inst_t                          read_instrument,
    input  logic                                    merge_valid,
    input  hfh_pkg::inst_t                          merge_instrument,
    input  logic                       [VENUES-1:0] merge_write_mask,
    input  hfh_book_pkg::venue_state_t [VENUES-1:0] merge_states,
    input  logic                       [VENUES-1:0] merge_write_bid,
    input  logic                       [VENUES-1:0] merge_write_ask,
    input  hfh_book_pkg::quote_t                    merge_bid,
    input  hfh_book_pkg::quote_t                    merge_ask,
    input  hfh_book_pkg::venue_row_t                bank_entries,
    output hfh_book_pkg::venue_state_t [VENUES-1:0] states,
    output logic                       [VENUES-1:0] bid_nonzero,
    output logic                       [VENUES-1:0] ask_nonzero,
    output logic                                    venue_forward,
    output logic                       [VENUES-1:0] venue_write_mask,
    output hfh_pkg::inst_t                          venue_write_instrument,
    output hfh_book_pkg::venue_row_t                venue_write_entries,

    // Consolidated entry: looked up in its read cycle against the entry of the result just before
    input  logic                     cons_read_valid,
    input  hfh_pkg::inst_t           cons_read_instrument,
    input  logic                     result_valid,
    input  logic                     result_write,
    input  hfh_pkg::inst_t           result_instrument,
    input  hfh_book_pkg::cons_word_t result_entry,
    input  hfh_book_pkg::cons_word_t bank_cons,
    output hfh_book_pkg::cons_word_t cons,
    output logic                     cons_write,
    output hfh_pkg::inst_t           cons_write_instrument,
    output hfh_book_pkg::cons_word_t cons_write_entry
);

  logic              venue_held;
  logic [VENUES-1:0] venue_pending_mask;  // banks to write in the next write cycle but one
  logic              cons_held;
  logic              cons_pending;
  logic              cons_forward;

  // VENUE ENTRIES
  // A row merged in one write cycle is written in the next one, after the following operation
  // has read the banks. So only the operation one slot ahead can be missing from a read, and
  // its whole row is forwarded, written venues or not.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      venue_held         <= 1'b0;
      venue_forward      <= 1'b0;
      venue_pending_mask <= '0;
      venue_write_mask   <= '0;
    end else begin
      venue_held         <= merge_valid;
      venue_pending_mask <= merge_valid ? merge_write_mask : '0;
      venue_write_mask   <= venue_pending_mask;
      if (read_cycle) begin
        venue_forward <= read_valid && venue_held && (read_instrument == venue_write_instrument);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (merge_valid) begin
      venue_write_instrument <= merge_instrument;
    end
  end

  // Only the state fields pass through the merge. A price and size is either replaced whole or
  // kept, so the register takes the new value, the bank output or its own value through one
  // three-way select, and a forwarded quote never leaves the register.
  for (genvar venue = 0; venue < VENUES; venue++) begin : g_venue
    hfh_pkg::venue_entry_t      bank;
    hfh_pkg::venue_entry_t      held;
    hfh_book_pkg::venue_state_t state_q;
    hfh_book_pkg::quote_t       bid_q;
    hfh_book_pkg::quote_t       ask_q;
    hfh_book_pkg::quote_t       bank_bid;
    hfh_book_pkg::quote_t       bank_ask;
    logic                       keep_bid;
    logic                       new_bid;
    logic                       read_bid;
    logic                       keep_ask;
    logic                       new_ask;
    logic                       read_ask;

    assign bank = bank_entries[venue];
    assign bank_bid = '{price: bank.bid.price, size: bank.bid.size};
    assign bank_ask = '{price: bank.ask.price, size: bank.ask.size};

    assign keep_bid = !merge_valid || (venue_forward && !merge_write_bid[venue]);
    assign new_bid = merge_valid && merge_write_bid[venue];
    assign read_bid = merge_valid && !venue_forward && !merge_write_bid[venue];
    assign keep_ask = !merge_valid || (venue_forward && !merge_write_ask[venue]);
    assign new_ask = merge_valid && merge_write_ask[venue];
    assign read_ask = merge_valid && !venue_forward && !merge_write_ask[venue];

    always_ff @(posedge clk) begin
      bid_q <= ({QUOTE_W{keep_bid}} & bid_q) | ({QUOTE_W{new_bid}} & merge_bid) |
          ({QUOTE_W{read_bid}} & bank_bid);
      ask_q <= ({QUOTE_W{keep_ask}} & ask_q) | ({QUOTE_W{new_ask}} & merge_ask) |
          ({QUOTE_W{read_ask}} & bank_ask);
      if (merge_valid) begin
        state_q <= merge_states[venue];
      end
    end

    assign held = hfh_book_pkg::entry_of(bid_q, ask_q, state_q);
    assign venue_write_entries[venue] = held;

    // Forwarded fields the merge reads
    assign states[venue] = venue_forward ? state_q : hfh_book_pkg::state_of(bank);
    assign bid_nonzero[venue] = venue_forward ? (bid_q.size != '0) : (bank.bid.size != '0);
    assign ask_nonzero[venue] = venue_forward ? (ask_q.size != '0) : (bank.ask.size != '0);
  end

  // CONSOLIDATED ENTRY
  // Same scheme, one slot later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cons_held    <= 1'b0;
      cons_pending <= 1'b0;
      cons_forward <= 1'b0;
      cons_write   <= 1'b0;
    end else begin
      cons_held    <= result_valid;
      cons_pending <= result_valid && result_write;
      cons_write   <= cons_pending;
      if (read_cycle) begin
        cons_forward <= cons_read_valid && cons_held &&
            (cons_read_instrument == cons_write_instrument);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (result_valid) begin
      cons_write_instrument <= result_instrument;
      cons_write_entry      <= result_entry;
    end
  end

  assign cons = cons_forward ? cons_write_entry : bank_cons;

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_valid && venue_forward |-> venue_write_instrument == merge_instrument)
  else $error("hfh_book_hazard: venue entries forwarded for another instrument");
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && cons_forward |-> cons_write_instrument == result_instrument)
  else $error("hfh_book_hazard: consolidated entry forwarded for another instrument");
  assert property (@(posedge clk) disable iff (!rst_n) !(merge_valid && venue_held))
  else $error("hfh_book_hazard: merges in consecutive cycles");
  assert property (@(posedge clk) disable iff (!rst_n) !(result_valid && cons_held))
  else $error("hfh_book_hazard: results in consecutive cycles");
`endif

endmodule
