// Book hazard forwarding checked against an unpipelined copy of the banks.
module book_hazard_check (
    input logic clk,
    input logic rst_n,

    input logic                                                upd_valid,
    input hfh_pkg::book_upd_t                                  upd,
    input logic                                                reissue_valid,
    input hfh_pkg::inst_t                                      reissue_instrument,
    input logic                                                book_read_valid,
    input hfh_pkg::book_read_req_t                             book_read_req,
    input logic                                                sweep_valid,
    input hfh_pkg::sweep_req_t                                 sweep,
    input logic                                                pass_end_valid,
    input hfh_pkg::chan_t                                      pass_end,
    input logic                                                rec_credit,
    input logic                                                marker_credit
);

  import hfh_pkg::*;

  // Four instruments, two venues, two channels
  localparam hfh_cfg_t CFG = '{
      ports: 4,
      channels: 2,
      venues: 2,
      instruments: 4,
      templates: 8,
      seq_bits: 64,
      buffer_bytes: 16384,
      match_entries: 4,
      ticker_slots: 8,
      stash_entries: 8,
      skid_records: 4
  };
  localparam int INSTRUMENTS = CFG.instruments;

  logic           upd_ready;
  logic           reissue_ready;
  logic           book_read_ready;
  logic           book_read_done;
  book_read_rsp_t book_read_rsp;
  logic           sweep_ready;
  logic           pass_start_valid;
  pass_start_t    pass_start;
  logic           pass_end_ready;
  logic           rec_valid;
  book_rec_t      rec;
  logic           dirty_push_valid;
  inst_t          dirty_push_instrument;
  stat_inc_t      stat_inc;
  logic           init_done;

  hfh_book #(
      .CFG(CFG)
  ) u_book (
      .clk                  (clk),
      .rst_n                (rst_n),
      .upd_valid            (upd_valid),
      .upd_ready            (upd_ready),
      .upd                  (upd),
      .reissue_valid        (reissue_valid),
      .reissue_ready        (reissue_ready),
      .reissue_instrument   (reissue_instrument),
      .book_read_valid      (book_read_valid),
      .book_read_ready      (book_read_ready),
      .book_read_req        (book_read_req),
      .book_read_done       (book_read_done),
      .book_read_rsp        (book_read_rsp),
      .sweep_valid          (sweep_valid),
      .sweep_ready          (sweep_ready),
      .sweep                (sweep),
      .pass_start_valid     (pass_start_valid),
      .pass_start           (pass_start),
      .pass_end_valid       (pass_end_valid),
      .pass_end_ready       (pass_end_ready),
      .pass_end             (pass_end),
      .rec_credit           (rec_credit),
      .marker_credit        (marker_credit),
      .rec_valid            (rec_valid),
      .rec                  (rec),
      .dirty_push_valid     (dirty_push_valid),
      .dirty_push_instrument(dirty_push_instrument),
      .stat_inc             (stat_inc),
      .init_done            (init_done)
  );

  // ENVIRONMENT
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    assume (upd.instrument < inst_t'(INSTRUMENTS));
    assume (reissue_instrument < inst_t'(INSTRUMENTS));
    assume (book_read_req.instrument < inst_t'(INSTRUMENTS));
    assume (book_read_req.venue < venue_t'(CFG.venues));
    assume (sweep.instrument < inst_t'(INSTRUMENTS));
    assume (upd.channel < chan_t'(CFG.channels));
    assume (pass_end < chan_t'(CFG.channels));
    // Forwarding does not look at the data, so four values a field are enough to tell rows apart
    assume (upd.bid_price < price_t'(4) && upd.ask_price < price_t'(4));
    assume (upd.bid_size < size_t'(4) && upd.ask_size < size_t'(4));
    assume (upd.seq < seq_t'(4) && upd.stamp < time_t'(4));
  end

  // UNPIPELINED COPY
  // Each operation leaves its whole row here at once; the next operation of the instrument must
  // see exactly that row, whatever the pipeline had in flight.
  hfh_book_pkg::venue_row_t [INSTRUMENTS-1:0] venue_copy;
  hfh_book_pkg::cons_word_t [INSTRUMENTS-1:0] cons_copy;
  logic                     [INSTRUMENTS-1:0] venue_known;
  logic                     [INSTRUMENTS-1:0] cons_known;
  logic                                       merge_check;
  logic                                       result_check;
  inst_t                                      merge_instrument;
  inst_t                                      result_instrument;

  assign merge_check = u_book.merge_valid;
  assign merge_instrument = u_book.early_op.instrument;
  assign result_check = u_book.result_valid;
  assign result_instrument = u_book.late_op.instrument;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      venue_known <= '0;
      cons_known  <= '0;
    end else begin
      if (merge_check) begin
        venue_known[merge_instrument[1:0]] <= 1'b1;
      end
      if (result_check) begin
        cons_known[result_instrument[1:0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (merge_check) begin
      venue_copy[merge_instrument[1:0]] <= u_book.entries_next;
    end
    if (result_check) begin
      cons_copy[result_instrument[1:0]] <= u_book.cons_next;
    end
  end

  // The venue tasks cut the merge outputs free. They keep the promises of the merge that the
  // hazard path relies on, which the book asserts in simulation: a venue it does not write
  // comes out unchanged, and a quote is replaced only in a venue it writes.
`ifdef BOOK_HAZARD_VENUE_ONLY
  always_comb begin
    for (int venue = 0; venue < CFG.venues; venue++) begin
      if (merge_check && !u_book.write_mask[venue]) begin
        assume (!u_book.write_bid[venue] && !u_book.write_ask[venue]);
        assume (u_book.states_next[venue] == u_book.states[venue]);
      end
    end
  end
`endif

  // The consolidated tasks cut the result free in the same way
`ifdef BOOK_HAZARD_CONS_ONLY
  always_comb begin
    if (result_check && !u_book.result_write) assume (u_book.cons_next == u_book.stored);
  end
`endif

  // PROPERTIES
  // The venue rows are checked on the venues the build has
`ifndef BOOK_HAZARD_CONS_ONLY
  assert property (@(posedge clk) disable iff (!rst_n)
      !(merge_check && venue_known[merge_instrument[1:0]]) ||
      (u_book.merge_entries[1:0] == venue_copy[merge_instrument[1:0]][1:0]));

  // The row register, which is built field by field, holds the merged row after each merge
  hfh_book_pkg::venue_row_t last_next;
  logic                     last_merge;

  always_ff @(posedge clk) begin
    last_next  <= u_book.entries_next;
    last_merge <= merge_check;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      !last_merge || (u_book.venue_write_entries[1:0] == last_next[1:0]));
`endif

`ifndef BOOK_HAZARD_VENUE_ONLY
  assert property (@(posedge clk) disable iff (!rst_n)
      !(result_check && cons_known[result_instrument[1:0]]) ||
      (u_book.stored == cons_copy[result_instrument[1:0]]));
`endif

  // The trigger bank has no forwarding. Each operation must read the trigger it left, which the
  // copy works out at its merge and carries to its result four cycles later.
`ifndef BOOK_HAZARD_VENUE_ONLY
  trigger_t [INSTRUMENTS-1:0] trigger_copy;
  logic     [INSTRUMENTS-1:0] trigger_known;
  logic                       trigger_moves;
  trigger_t                   trigger_after;
  logic                       trigger_after_known;
  trigger_t [            3:0] trigger_expected;
  logic     [            3:0] trigger_expected_known;

  assign trigger_moves = (u_book.early_op.kind == hfh_book_pkg::OP_INIT) ||
      (u_book.early_op.kind == hfh_book_pkg::OP_UPDATE && u_book.taken);

  always_comb begin
    trigger_after = trigger_copy[merge_instrument[1:0]];
    trigger_after_known = trigger_known[merge_instrument[1:0]];
    if (u_book.early_op.kind == hfh_book_pkg::OP_INIT) begin
      trigger_after = '0;
      trigger_after_known = 1'b1;
    end else if (trigger_moves) begin
      trigger_after = '{
          channel: u_book.early_op.update.channel,
          seq: u_book.early_op.update.seq,
          stamp: u_book.early_op.update.stamp
      };
      trigger_after_known = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trigger_known          <= '0;
      trigger_expected_known <= '0;
    end else begin
      if (merge_check) begin
        trigger_known[merge_instrument[1:0]] <= trigger_after_known;
      end
      trigger_expected_known <= {trigger_expected_known[2:0], merge_check && trigger_after_known};
    end
  end

  always_ff @(posedge clk) begin
    if (merge_check) begin
      trigger_copy[merge_instrument[1:0]] <= trigger_after;
    end
    trigger_expected <= {trigger_expected[2:0], trigger_after};
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      !(result_check && trigger_expected_known[3]) || (u_book.trigger_next == trigger_expected[3]));
`endif

  // Reachability of both forwarding paths
  cover property (@(posedge clk) disable iff (!rst_n) u_book.u_hazard.venue_forward);
  cover property (@(posedge clk) disable iff (!rst_n) u_book.u_hazard.cons_forward);

endmodule
