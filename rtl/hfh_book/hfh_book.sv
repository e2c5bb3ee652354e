// Consolidated top-of-book over eight venue banks, one operation every two cycles.
module hfh_book #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    parameter type upd_t = hfh_pkg::book_upd_t,
    parameter type sweep_t = hfh_pkg::sweep_req_t,
    parameter type pass_start_t = hfh_pkg::pass_start_t,
    parameter type read_req_t = hfh_pkg::book_read_req_t,
    parameter type read_rsp_t = hfh_pkg::book_read_rsp_t,
    parameter type rec_t = hfh_pkg::book_rec_t,
    localparam int unsigned CHANNELS = hfh_pkg::MAX_CHANNELS,
    localparam int unsigned VENUES = hfh_book_pkg::VENUES
) (
    input logic clk,
    input logic rst_n,

    // Messages and tokens from hfh_sym
    input  logic upd_valid,
    output logic upd_ready,
    input  upd_t upd,

    // Reissues from hfh_out
    input  logic           reissue_valid,
    output logic           reissue_ready,
    input  hfh_pkg::inst_t reissue_instrument,

    // Book read window from hfh_csr
    input  logic      book_read_valid,
    output logic      book_read_ready,
    input  read_req_t book_read_req,
    output logic      book_read_done,
    output read_rsp_t book_read_rsp,

    // Sweep steps and passes with hfh_sweep
    input  logic           sweep_valid,
    output logic           sweep_ready,
    input  sweep_t         sweep,
    output logic           pass_start_valid,
    output pass_start_t    pass_start,
    input  logic           pass_end_valid,
    output logic           pass_end_ready,
    input  hfh_pkg::chan_t pass_end,

    // Records, markers and dirty instruments to hfh_out
    input  logic           rec_credit,
    input  logic           marker_credit,
    output logic           rec_valid,
    output rec_t           rec,
    output logic           rec_epoch,              // with a marker, E[c] as its token left it
    output logic           dirty_push_valid,
    output hfh_pkg::inst_t dirty_push_instrument,
    output logic           conflate_valid,         // a record was due and is held back

    // Per-channel flags for host reads of CHAN_STATE
    output logic [hfh_pkg::MAX_CHANNELS-1:0] chan_epoch,
    output logic [hfh_pkg::MAX_CHANNELS-1:0] chan_merge_stale,
    output logic [hfh_pkg::MAX_CHANNELS-1:0] chan_fresh,
    output logic [hfh_pkg::MAX_CHANNELS-1:0] chan_sweeping,

    output hfh_pkg::stat_inc_t stat_inc,      // replayed message dropped by the epoch check
    output hfh_pkg::stat_inc_t stat_message,  // message applied, skipped and refused ones included
    output logic               init_done
);

  import hfh_pkg::*;
  import hfh_book_pkg::*;

  localparam int unsigned ADDR_W = (CFG.instruments > 1) ? $clog2(CFG.instruments) : 1;
  localparam inst_t LAST_INSTRUMENT = inst_t'(CFG.instruments - 1);
  localparam int unsigned CONS_W = $bits(cons_word_t);
  localparam int unsigned COLUMN_W = hfh_ram_pkg::MACROS[0].width;
  // The trigger bank is padded to whole macro columns, because the cheapest fit by storage alone
  // puts the last 17 bits in 16 rows of narrow macros
  localparam int unsigned TRIGGER_W = $bits(trigger_t);
  localparam int unsigned TRIGGER_BANK_W = ((TRIGGER_W + COLUMN_W - 1) / COLUMN_W) * COLUMN_W;
  localparam int unsigned MAIN_W = (VENUE_ENTRY_W / COLUMN_W) * COLUMN_W;
  localparam int unsigned SPILL_W = VENUE_ENTRY_W - MAIN_W;  // per venue, in the shared bank
  localparam int unsigned SHARED_W = CFG.venues * SPILL_W;
  localparam int unsigned SHARED_MUX_BITS = 64;  // keeps a 32-row macro stack off the shared bank

  logic                        read_cycle;  // banks are read in this cycle and written in the next
  logic                        write_cycle;
  logic                        read_busy;

  // Grant
  logic                        merge_token;
  logic                        init_last;
  logic                        init_next;
  logic                        read_finish;
  logic                        read_done;  // read result in the record register
  read_rsp_t                   read_rsp;
  logic                        read_busy_next;
  logic                        token_open;  // granted, marker not yet sent
  logic                        token_ok;
  logic                        read_waits;
  logic                        reissue_waits;
  logic                        lower_waits;
  logic                        update_next;
  logic                        take_update;
  logic                        take_read;
  logic                        take_reissue;
  logic                        take_sweep;
  logic                        granted_valid;
  logic                        granted_has_instrument;
  inst_t                       read_instrument;
  op_t                         granted;

  // Read and merge slot
  logic                        early_valid;
  op_t                         early_op;
  logic                        early_has_instrument;
  venue_row_t                  bank_entries;
  logic                        venue_forward;
  venue_row_t                  merge_entries;  // for checking only
  venue_row_t                  entries_next;  // for checking only
  venue_state_t [  VENUES-1:0] states;
  venue_state_t [  VENUES-1:0] states_next;
  logic         [  VENUES-1:0] bid_nonzero;
  logic         [  VENUES-1:0] ask_nonzero;
  logic         [  VENUES-1:0] write_bid;
  logic         [  VENUES-1:0] write_ask;
  quote_t                      bid_new;
  quote_t                      ask_new;
  logic         [  VENUES-1:0] write_mask;
  logic         [  VENUES-1:0] live_bid;
  logic         [  VENUES-1:0] live_ask;
  logic         [  VENUES-1:0] bid_quoted;
  logic         [  VENUES-1:0] ask_quoted;
  logic         [  VENUES-1:0] stale_venues;
  logic                        taken;
  logic                        dropped;
  logic                        side_changed;
  logic                        merge_valid;
  logic                        token_valid;
  logic                        message_valid;
  logic                        pass_end_taken;
  outcome_e                    outcome;
  logic         [CHANNELS-1:0] epoch;
  logic         [CHANNELS-1:0] merge_stale;

  // Venue write slot
  // A reduced build has fewer banks and address bits than these carry
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [  VENUES-1:0] venue_write_mask;
  inst_t                       venue_write_instrument;
  venue_row_t                  venue_write_entries;
  inst_t                       cons_write_instrument;
  /* verilator lint_on UNUSEDSIGNAL */

  // Tree and consolidated read slot
  logic                        middle_valid;
  late_op_t                    middle_op;
  node_t                       bid_best;
  node_t                       ask_best;
  cons_word_t                  bank_cons;
  cons_word_t                  read_cons;
  cons_word_t                  stored;
  view_t                       stored_view;
  trigger_t                    trigger_carry;
  trigger_t                    trigger_wdata;
  trigger_t                    trigger_next;  // bank output in the result cycle
  logic                        trigger_write;

  // Result slot
  logic                        late_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  late_op_t                    late_op;  // the host read venue is used in the middle stage
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        result_valid;
  view_t                       view;
  logic                        view_changed;
  logic                        need_record;
  logic                        result_write;
  logic                        send;
  logic                        conflate;
  logic                        push;
  reason_e                     reason;
  cons_word_t                  cons_next;
  rec_t                        rec_next;
  logic                        cons_write;
  cons_word_t                  cons_write_entry;

  // Host read
  logic         [  VENUES-1:0] read_select;
  venue_state_t                read_state;
  logic                        read_live_bid;
  logic                        read_live_ask;

  // SLOT PHASE
  // Reset to a write cycle, so that the first slot is granted from the requests waiting in the
  // first cycle after reset. The phase is kept in two registers to split the load of the wide
  // bank and pipeline enables.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_cycle  <= 1'b0;
      write_cycle <= 1'b1;
    end else begin
      read_cycle  <= !read_cycle;
      write_cycle <= !write_cycle;
    end
  end

  // GRANT
  // Each slot is given in the write cycle before it to the first port waiting then, and only
  // that port is ready in the read cycle, so every ready is a register. A waiting port keeps its
  // request, so it is taken. With no port waiting, the slot goes to a message that arrives in
  // the read cycle itself. A token is granted only when none is in flight and marker_credit was
  // high in the write cycle, because hfh_out counts markers only once they arrive.
  assign init_last = result_valid && late_op.kind == OP_INIT && late_op.instrument == LAST_INSTRUMENT;
  assign init_next = init_done || init_last;
  assign read_finish = write_cycle && late_valid && late_op.kind == OP_READ;
  assign read_busy_next = read_busy && !read_finish;

  assign token_ok = marker_credit && !token_open;
  assign read_waits = init_next && !read_busy_next && book_read_valid;
  assign reissue_waits = init_next && reissue_valid;
  assign lower_waits = read_waits || reissue_waits || sweep_valid;
  assign update_next = init_next &&
      (upd_valid ? (!upd.token || token_ok) : (token_ok && !lower_waits));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_ready       <= 1'b0;
      book_read_ready <= 1'b0;
      reissue_ready   <= 1'b0;
      sweep_ready     <= 1'b0;
    end else begin
      upd_ready <= write_cycle && update_next;
      book_read_ready <= write_cycle && !update_next && read_waits;
      reissue_ready <= write_cycle && !update_next && !read_waits && reissue_waits;
      sweep_ready <= write_cycle && !update_next && !read_waits && !reissue_waits && sweep_valid;
    end
  end

  assign take_update = upd_valid && upd_ready;
  assign take_read = book_read_valid && book_read_ready;
  assign take_reissue = reissue_valid && reissue_ready;
  assign take_sweep = sweep_valid && sweep_ready;
  assign granted_valid = take_update || take_read || take_reissue || take_sweep;

  // A pass end is taken in a read cycle and every merge comes in a write cycle, so the epoch
  // flags change for one cause at a time
  assign pass_end_ready = read_cycle;
  assign pass_end_taken = pass_end_valid && pass_end_ready;

  // The token is open from its grant to the cycle its marker leaves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_open <= 1'b0;
    end else if (take_update && upd.token) begin
      token_open <= 1'b1;
    end else if (rec_valid && rec.marker) begin
      token_open <= 1'b0;
    end
  end

  // The readies are one-hot, so they select the operation and the bank read address without the
  // valids. Only the kind and the instrument are selected. The other fields are read only by the
  // operation kind they belong to.
  always_comb begin
    granted.update         = upd;
    granted.every_change   = upd.every_change;
    granted.read_venue     = book_read_req.venue;
    granted.sweep_channels = sweep.channels;
    if (upd_ready) begin
      granted.kind       = upd.token ? OP_TOKEN : OP_UPDATE;
      granted.instrument = upd.instrument;
    end else if (book_read_ready) begin
      granted.kind       = OP_READ;
      granted.instrument = book_read_req.instrument;
    end else if (reissue_ready) begin
      granted.kind       = OP_REISSUE;
      granted.instrument = reissue_instrument;
    end else begin
      granted.kind       = sweep.init ? OP_INIT : OP_SWEEP;
      granted.instrument = sweep.instrument;
    end
  end

  assign granted_has_instrument = granted_valid && has_instrument(
      granted.kind, granted.update.action
  );
  assign read_instrument = granted.instrument;

  // VENUE BANKS
  // Each venue bank holds the whole macro columns of its entries. The bits left over of every
  // venue sit side by side in one shared bank, which is read with the venue banks and written
  // whole whenever any venue of the instrument changes. Unwritten venues write back the row the
  // merge saw, which forwarding keeps current.
  logic                venue_read;
  logic [  ADDR_W-1:0] venue_addr;
  logic                shared_write;
  logic [SHARED_W-1:0] shared_wdata;
  logic [SHARED_W-1:0] shared_rdata;

  assign venue_read = read_cycle && granted_has_instrument;
  assign shared_write = write_cycle && (venue_write_mask != '0);

  assign venue_addr = write_cycle ? venue_write_instrument[ADDR_W-1:0] :
      read_instrument[ADDR_W-1:0];

  for (genvar venue = 0; venue < VENUES; venue++) begin : g_bank
    if (venue < CFG.venues) begin : g_used
      hfh_ram_sp #(
          .DEPTH(CFG.instruments),
          .WIDTH(MAIN_W)
      ) u_ram (
          .clk   (clk),
          .enable(write_cycle ? venue_write_mask[venue] : granted_has_instrument),
          .write (write_cycle),
          .addr  (venue_addr),
          .wdata (venue_write_entries[venue][VENUE_ENTRY_W-1:SPILL_W]),
          .rdata (bank_entries[venue][VENUE_ENTRY_W-1:SPILL_W])
      );

      assign shared_wdata[venue*SPILL_W+:SPILL_W] = venue_write_entries[venue][SPILL_W-1:0];
      assign bank_entries[venue][SPILL_W-1:0] = shared_rdata[venue*SPILL_W+:SPILL_W];
    end else begin : g_absent
      assign bank_entries[venue] = reset_entry();
    end
  end

  hfh_ram_sp #(
      .DEPTH   (CFG.instruments),
      .WIDTH   (SHARED_W),
      .MUX_BITS(SHARED_MUX_BITS)
  ) u_shared_ram (
      .clk   (clk),
      .enable(venue_read || shared_write),
      .write (write_cycle),
      .addr  (venue_addr),
      .wdata (shared_wdata),
      .rdata (shared_rdata)
  );

  // READ AND MERGE SLOT
  // The merge takes the bank outputs in the cycle right after the read, before the write at the
  // end of that cycle can disturb them. The early stage is needed only in that cycle, so it
  // loads in every cycle and is empty in read cycles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_valid <= 1'b0;
    end else begin
      early_valid <= granted_valid;
    end
  end

  always_ff @(posedge clk) begin
    early_op <= granted;
  end

  assign early_has_instrument = early_valid && has_instrument(
      early_op.kind, early_op.update.action
  );
  assign merge_valid = write_cycle && early_has_instrument;

  hfh_book_merge #(
      .CFG(CFG)
  ) u_merge (
      .kind          (early_op.kind),
      .update        (early_op.update),
      .sweep_channels(early_op.sweep_channels),
      .states        (states),
      .bid_nonzero   (bid_nonzero),
      .ask_nonzero   (ask_nonzero),
      .epoch         (epoch),
      .merge_stale   (merge_stale),
      .states_next   (states_next),
      .write_bid     (write_bid),
      .write_ask     (write_ask),
      .bid_new       (bid_new),
      .ask_new       (ask_new),
      .write_mask    (write_mask),
      .live_bid      (live_bid),
      .live_ask      (live_ask),
      .bid_quoted    (bid_quoted),
      .ask_quoted    (ask_quoted),
      .stale_venues  (stale_venues),
      .taken         (taken),
      .dropped       (dropped),
      .side_changed  (side_changed)
  );

  // The rows the merge sees and makes exist as a whole only for the checks. The hazard table
  // builds the same rows field by field.
  assign merge_entries = venue_forward ? venue_write_entries : bank_entries;

  for (genvar venue = 0; venue < VENUES; venue++) begin : g_next
    assign entries_next[venue] = entry_of(
        write_bid[venue] ? bid_new :
        '{price: merge_entries[venue].bid.price, size: merge_entries[venue].bid.size},
        write_ask[venue] ? ask_new :
        '{price: merge_entries[venue].ask.price, size: merge_entries[venue].ask.size},
        states_next[venue]
    );
  end

  // EPOCHS
  assign chan_epoch       = epoch;
  assign chan_merge_stale = merge_stale;
  assign merge_token      = early_valid && (early_op.kind == OP_TOKEN);
  assign token_valid      = write_cycle && merge_token;
  assign message_valid    = write_cycle && early_valid && taken;

  hfh_book_epoch #(
      .CFG         (CFG),
      .pass_start_t(pass_start_t)
  ) u_epoch (
      .clk             (clk),
      .rst_n           (rst_n),
      .token_valid     (token_valid),
      .message_valid   (message_valid),
      .op_channel      (early_op.update.channel),
      .outcome         (outcome),
      .pass_end_valid  (pass_end_taken),
      .pass_end_channel(pass_end),
      .epoch           (epoch),
      .merge_stale     (merge_stale),
      .fresh           (chan_fresh),
      .pass_running    (chan_sweeping),
      .pass_start_valid(pass_start_valid),
      .pass_start      (pass_start)
  );

  // HAZARD TABLE
  hfh_book_hazard u_hazard (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .read_cycle            (read_cycle),
      .read_valid            (read_cycle && granted_has_instrument),
      .read_instrument       (read_instrument),
      .merge_valid           (merge_valid),
      .merge_instrument      (early_op.instrument),
      .merge_write_mask      (write_mask),
      .merge_states          (states_next),
      .merge_write_bid       (write_bid),
      .merge_write_ask       (write_ask),
      .merge_bid             (bid_new),
      .merge_ask             (ask_new),
      .bank_entries          (bank_entries),
      .states                (states),
      .bid_nonzero           (bid_nonzero),
      .ask_nonzero           (ask_nonzero),
      .venue_forward         (venue_forward),
      .venue_write_mask      (venue_write_mask),
      .venue_write_instrument(venue_write_instrument),
      .venue_write_entries   (venue_write_entries),
      .cons_read_valid       (read_cycle && late_valid && late_op.has_instrument),
      .cons_read_instrument  (late_op.instrument),
      .result_valid          (result_valid),
      .result_write          (result_write),
      .result_instrument     (late_op.instrument),
      .result_entry          (cons_next),
      .bank_cons             (bank_cons),
      .cons                  (read_cons),
      .cons_write            (cons_write),
      .cons_write_instrument (cons_write_instrument),
      .cons_write_entry      (cons_write_entry)
  );

  // TREE AND CONSOLIDATED READ SLOT
  // A host read ranks only its own venue, so that the tree passes that venue's quotes to the
  // record register, where the response takes them. This replaces a select of one entry out of
  // the row.
  assign read_select = (early_op.kind == OP_READ) ? VENUES'(1) << early_op.read_venue : '0;

  hfh_book_tree u_tree (
      .clk       (clk),
      .rst_n     (rst_n),
      .bid_quoted((early_op.kind == OP_READ) ? read_select : bid_quoted),
      .ask_quoted((early_op.kind == OP_READ) ? read_select : ask_quoted),
      .entries   (venue_write_entries),
      .bid_best  (bid_best),
      .ask_best  (ask_best)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      middle_valid <= 1'b0;
      late_valid   <= 1'b0;
    end else if (write_cycle) begin
      middle_valid <= early_valid;
      late_valid   <= middle_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (write_cycle) begin
      middle_op <= '{
          kind: early_op.kind,
          instrument: early_op.instrument,
          channel: early_op.update.channel,
          origin: early_op.update.origin,
          token_kind: early_op.update.token_kind,
          read_venue: early_op.read_venue,
          outcome: outcome,
          epoch: epoch[early_op.update.channel] ^ (outcome == OUTCOME_FLIP),
          has_instrument: has_instrument(early_op.kind, early_op.update.action),
          every_change: early_op.every_change,
          applied: taken && early_op.update.action != ACT_IGNORE,
          side_changed: side_changed,
          stale_venues: stale_venues
      };
      late_op <= middle_op;
    end
  end

  // The consolidated bank is read in the cycle before the result and written two cycles after
  // it, both on the slot phase of the venue banks
  assign stored = read_cons;

  hfh_ram_sp #(
      .DEPTH(CFG.instruments),
      .WIDTH(CONS_W)
  ) u_cons_ram (
      .clk   (clk),
      .enable(write_cycle ? cons_write : (late_valid && late_op.has_instrument)),
      .write (write_cycle),
      .addr  (write_cycle ? cons_write_instrument[ADDR_W-1:0] : late_op.instrument[ADDR_W-1:0]),
      .wdata (cons_write_entry),
      .rdata (bank_cons)
  );

  assign stored_view = cons_unpack(stored).view;

  // TRIGGER BANK
  // The latest trigger is written in the venue write cycle and read with the consolidated bank.
  // The next operation of the instrument writes only after that read, so the read always returns
  // the trigger as this operation left it and no forwarding is needed. The trigger reaches the
  // write through two registers that load in every cycle.
  always_ff @(posedge clk) begin
    trigger_carry <= '{
        channel: early_op.update.channel,
        seq: early_op.update.seq,
        stamp: early_op.update.stamp
    };
    trigger_wdata <= trigger_carry;
  end

  // The padding is never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TRIGGER_BANK_W-1:0] trigger_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  assign trigger_write = write_cycle && middle_valid && middle_op.has_instrument &&
      (middle_op.applied || middle_op.kind == OP_INIT);

  hfh_ram_sp #(
      .DEPTH(CFG.instruments),
      .WIDTH(TRIGGER_BANK_W)
  ) u_trigger_ram (
      .clk   (clk),
      .enable(write_cycle ? trigger_write : (late_valid && late_op.has_instrument)),
      .write (write_cycle),
      .addr  (write_cycle ? venue_write_instrument[ADDR_W-1:0] : late_op.instrument[ADDR_W-1:0]),
      .wdata (TRIGGER_BANK_W'((middle_op.kind == OP_INIT) ? '0 : trigger_wdata)),
      .rdata (trigger_rdata)
  );

  assign trigger_next = trigger_rdata[TRIGGER_W-1:0];

  // CONSOLIDATED RESULT
  assign result_valid = write_cycle && late_valid && late_op.has_instrument;

  // A side with no quote has an empty mask and a zero sum, so only its price needs clearing
  always_comb begin
    view              = '0;
    view.bid_valid    = bid_best.valid;
    view.ask_valid    = ask_best.valid;
    view.stale_venues = late_op.stale_venues;
    view.bid_size     = sum_t'(bid_best.size);
    view.ask_size     = sum_t'(ask_best.size);
    view.bid_venues   = bid_best.venues;
    view.ask_venues   = ask_best.venues;
    if (bid_best.valid) begin
      view.bid_price = bid_best.price;
    end
    if (ask_best.valid) begin
      view.ask_price = ask_best.price;
    end
    view.locked  = bid_best.valid && ask_best.valid && (bid_best.price == ask_best.price);
    view.crossed = bid_best.valid && ask_best.valid && (bid_best.price > ask_best.price);
  end

  assign view_changed = (view != stored_view);

  // Every operation but a host read stores its view
  always_comb begin
    need_record  = 1'b0;
    result_write = late_op.kind != OP_READ;
    reason       = REASON_UPDATE;
    unique case (late_op.kind)
      OP_UPDATE: begin
        if (late_op.applied) begin
          need_record = late_op.every_change || view_changed;
          reason = (late_op.origin == ORIGIN_REPLAY) ? REASON_REPLAY : REASON_UPDATE;
        end
      end
      OP_REISSUE: reason = REASON_CONFLATED;
      OP_SWEEP: begin
        need_record = late_op.side_changed;
        reason      = REASON_SWEEP;
      end
      default:    ;
    endcase
  end

  // A dirty instrument sends nothing until its reissue, which hfh_out has room for already.
  assign conflate = need_record && (!rec_credit || stored.dirty);
  assign send = (late_op.kind == OP_REISSUE) || (need_record && !conflate);
  assign push = conflate && !stored.dirty;

  always_comb begin
    cons_next = stored;
    if (late_op.kind == OP_INIT) begin
      cons_next = '0;
    end else if (result_write) begin
      cons_next = cons_pack('{view: view, dirty: stored.dirty});
      if (conflate) begin
        cons_next.dirty = 1'b1;
      end else if (late_op.kind == OP_REISSUE) begin
        cons_next.dirty = 1'b0;
      end
    end
  end

  // RECORDS AND RESPONSES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid        <= 1'b0;
      dirty_push_valid <= 1'b0;
      conflate_valid   <= 1'b0;
      read_done        <= 1'b0;
      stat_inc         <= '0;
      stat_message     <= '0;
    end else begin
      rec_valid <= write_cycle && late_valid && (late_op.kind == OP_TOKEN || send);
      dirty_push_valid <= write_cycle && late_valid && push;
      conflate_valid <= write_cycle && late_valid && conflate;
      read_done <= write_cycle && late_valid && (late_op.kind == OP_READ);
      stat_inc.valid <= write_cycle && early_valid && dropped;
      stat_inc.id <= STAT_ID_W'(CHAN_STAT_BASE + 16 * early_op.update.channel +
                                STAT_CHAN_REPLAY_STALE);
      stat_message.valid <= message_valid;
      stat_message.id <= STAT_ID_W'(CHAN_STAT_BASE + 16 * early_op.update.channel +
                                    STAT_CHAN_MESSAGES);
    end
  end

  always_comb begin
    rec_next = '0;
    if (late_op.kind == OP_TOKEN) begin
      rec_next.marker         = 1'b1;
      rec_next.outcome        = late_op.outcome;
      rec_next.token_kind     = late_op.token_kind;
      rec_next.marker_channel = late_op.channel;
    end else begin
      rec_next.instrument = late_op.instrument;
      rec_next.view       = view;
      rec_next.reason     = reason;
    end
    rec_next.trigger = trigger_next;
  end

  // These load in every cycle, because they are read only with rec_valid or dirty_push_valid
  always_ff @(posedge clk) begin
    rec                   <= rec_next;
    rec_epoch             <= late_op.epoch;
    dirty_push_instrument <= late_op.instrument;
  end

  // The response is taken in the cycle of read_done. A read writes nothing, so the entry its
  // result left for the consolidated write is the stored one. The record register holds the
  // trigger and, in its view, the quotes of the venue read.
  assign read_rsp = '{
          entry:
          entry_of
          (
              '{price: rec.view.bid_price, size: size_t'(rec.view.bid_size)},
              '{price: rec.view.ask_price, size: size_t'(rec.view.ask_size)},
              read_state
          ),
          live_bid: read_live_bid,
          live_ask: read_live_ask,
          cons: '{
              view: cons_unpack(cons_write_entry).view,
              trigger: rec.trigger,
              dirty: cons_write_entry.dirty
          }
      };

  // The response leaves from a register a cycle later, because the consolidated entry comes
  // through the hazard table's forwarding and missed the output budget
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      book_read_done <= 1'b0;
    end else begin
      book_read_done <= read_done;
    end
  end

  always_ff @(posedge clk) begin
    if (read_done) begin
      book_read_rsp <= read_rsp;
    end
  end

  // HOST READ
  // Liveness and the state fields are taken at the merge, which changes no venue for a read
  always_ff @(posedge clk) begin
    if (write_cycle && early_valid && early_op.kind == OP_READ) begin
      read_live_bid <= live_bid[early_op.read_venue];
      read_live_ask <= live_ask[early_op.read_venue];
      read_state    <= states[early_op.read_venue];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_busy <= 1'b0;
    end else if (take_read) begin
      read_busy <= 1'b1;
    end else if (read_finish) begin
      read_busy <= 1'b0;
    end
  end

  // INITIALIZATION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done <= 1'b0;
    end else if (init_last) begin
      init_done <= 1'b1;
    end
  end

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n) write_cycle == !read_cycle)
  else $error("hfh_book: slot phase copies disagree");
  assert property (@(posedge clk) disable iff (!rst_n) granted_valid |-> read_cycle)
  else $error("hfh_book: grant outside a read cycle");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {take_update, take_read, take_reissue, take_sweep}
  ))
  else $error("hfh_book: two grants in one slot");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {upd_ready, book_read_ready, reissue_ready, sweep_ready}
  ))
  else $error("hfh_book: two ports ready for one slot");
  assert property (@(posedge clk) disable iff (!rst_n)
      granted_has_instrument |-> 32'(granted.instrument) < CFG.instruments)
  else $error("hfh_book: instrument out of range");
  assert property (@(posedge clk) disable iff (!rst_n)
      take_read |-> 32'(book_read_req.venue) < CFG.venues)
  else $error("hfh_book: read venue out of range");
  assert property (@(posedge clk) disable iff (!rst_n)
      take_update && !upd.token |-> 32'(upd.channel) < CFG.channels)
  else $error("hfh_book: message channel out of range");
  assert property (@(posedge clk) disable iff (!rst_n) take_sweep && !init_done |-> sweep.init)
  else $error("hfh_book: stale step before initialization");
  assert property (@(posedge clk) disable iff (!rst_n) take_sweep && sweep.init |-> !init_done)
  else $error("hfh_book: initialization step after initialization");
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && !rec.marker && rec.reason != REASON_CONFLATED |-> $past(
      rec_credit
  ))
  else $error("hfh_book: record sent without credit");
  assert property (@(posedge clk) disable iff (!rst_n) take_update && upd.token |-> $past(
      marker_credit
  ))
  else $error("hfh_book: token taken without marker credit");
  assert property (@(posedge clk) disable iff (!rst_n) !(rec_valid && dirty_push_valid))
  else $error("hfh_book: record sent and instrument listed dirty");
  assert property (@(posedge clk) disable iff (!rst_n) read_done |-> $past(read_busy))
  else $error("hfh_book: read response with no read");
  for (genvar venue = 0; venue < VENUES; venue++) begin : g_merge_check
    assert property (@(posedge clk) disable iff (!rst_n)
        merge_valid && !write_mask[venue] |-> entries_next[venue] == merge_entries[venue])
    else $error("hfh_book: venue %0d changed without a write", venue);
  end
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_valid |-> ((write_bid | write_ask) & ~write_mask) == '0)
  else $error("hfh_book: quote replaced in a venue that is not written");
  assert property (@(posedge clk) disable iff (!rst_n) merge_valid |=> venue_write_entries == $past(
      entries_next
  ))
  else $error("hfh_book: row register differs from the merged row");
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && !result_write |-> cons_next == stored)
  else $error("hfh_book: consolidated entry changed without a write");
  assert property (@(posedge clk) disable iff (!rst_n) pass_end_taken |-> !token_valid)
  else $error("hfh_book: pass end taken beside a token");
  logic marker_busy;
  assign marker_busy = (middle_valid && middle_op.kind == OP_TOKEN) ||
      (late_valid && late_op.kind == OP_TOKEN) || (rec_valid && rec.marker);
  assert property (@(posedge clk) disable iff (!rst_n) take_update && upd.token |-> !marker_busy)
  else $error("hfh_book: second token in the pipeline");
  assert property (@(posedge clk) disable iff (!rst_n) read_cycle |-> token_open == marker_busy)
  else $error("hfh_book: open token flag disagrees with the pipeline");
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_valid && !upd_ready |=> upd_valid && $stable(
      upd
  ))
  else $error("hfh_book: update changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n)
      reissue_valid && !reissue_ready |=> reissue_valid && $stable(
      reissue_instrument
  ))
  else $error("hfh_book: reissue changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n)
      book_read_valid && !book_read_ready |=> book_read_valid && $stable(
      book_read_req
  ))
  else $error("hfh_book: read request changed while waiting");
`endif

endmodule
