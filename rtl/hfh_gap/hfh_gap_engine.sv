// Record engine: token outcomes, replay decisions, record closure and the event FIFO.
module hfh_gap_engine #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    parameter type outcome_t = hfh_pkg::outcome_t,
    parameter type event_t = hfh_pkg::event_t
) (
    input logic clk,
    input logic rst_n,

    input logic           [hfh_pkg::MAX_CHANNELS-1:0] chan_epoch,
    input hfh_pkg::time_t                             now_time,
    input logic           [hfh_gap_pkg::OPENED_W-1:0] now_cycle,

    // Configuration copy
    input  logic                  [                     CFG.channels-1:0] timeout_on,
    output logic                                                          cfg_read,
    output logic                  [hfh_pkg::clog2_min1(CFG.channels)-1:0] cfg_channel,
    input  logic                                                          cfg_grant,
    // Only the replay switch and the timeout are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  hfh_gap_pkg::gap_cfg_t                                         cfg_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // Hole event in the intake register, held until it is taken here
    input  logic               hole_valid,
    output logic               hole_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  hfh_pkg::hole_evt_t hole,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               hole_nonempty,  // lo != hi
    output logic               token_room,
    output logic               token_spare,    // two table slots free
    output logic               declare_room,

    input  logic     outcome_valid,
    output logic     outcome_ready,
    input  outcome_t outcome,

    // Replay admission
    input logic req_valid,
    output logic req_ready,
    input hfh_gap_pkg::replay_req_t req,
    output logic rsp_valid,
    output hfh_gap_pkg::replay_rsp_t rsp,
    output logic [hfh_pkg::MAX_CHANNELS-1:0] token_pending,
    output logic [hfh_pkg::MAX_CHANNELS-1:0] replay_busy,  // an admitted packet is in flight
    output logic [hfh_pkg::MAX_CHANNELS-1:0] record_open,  // the channel has an open record

    // hfh_arb passed an admitted replay packet to hfh_split whole
    input logic           replay_done_valid,
    input hfh_pkg::chan_t replay_done_channel,

    output logic   event_valid,
    input  logic   event_ready,
    output event_t event_beat
);

  import hfh_pkg::*;
  import hfh_gap_pkg::*;

  localparam int unsigned CHANNELS = CFG.channels;
  localparam int unsigned CHAN_IDX_W = clog2_min1(CHANNELS);
  localparam int unsigned RECORDS = CHANNELS * RECORDS_PER_CHANNEL;
  localparam int unsigned RECORD_IDX_W = CHAN_IDX_W + RECORD_SLOT_W;

  typedef logic [CHAN_IDX_W-1:0] index_t;
  typedef logic [RECORD_SLOT_W-1:0] slot_t;

  // Where an event takes its range and session
  typedef enum logic [2:0] {
    FROM_TOKEN,
    FROM_HOLE,
    FROM_FIRST,   // first session announced by a hole event
    FROM_RECORD,
    FROM_START,   // new session of a session token
    FROM_END,     // end of the old session of a session token
    FROM_REWIND
  } range_source_e;

  typedef enum logic [2:0] {
    WRITE_KEEP,
    WRITE_NEW,
    WRITE_EXTEND,
    WRITE_ADMIT,
    WRITE_REWIND
  } write_kind_e;

  // TOKENS AND OUTCOMES
  token_t token_in;
  logic token_free;
  logic alloc;
  logic pair_valid;
  logic [TOKEN_SLOT_W-1:0] pair_slot;
  // The token's own channel field is replaced by the registered one, and a reduced build leaves
  // the upper bits of channel numbers unused
  /* verilator lint_off UNUSEDSIGNAL */
  token_t op_token;  // staged token, held in the read data for the outcome
  chan_t pair_channel;
  /* verilator lint_on UNUSEDSIGNAL */
  outcome_e pair_outcome;
  logic pair_epoch;
  logic release_slot;

  // ENGINE REGISTERS
  engine_state_e state;
  engine_op_e op;
  index_t op_channel;
  chan_flags_t flags;  // the channel's flags during an operation
  chan_flags_t flags_read;  // register file read data
  chan_flags_t flags_next;
  logic flags_write;
  slot_mask_t op_mask;  // records still to visit
  slot_t op_record;
  logic [1:0] op_step;
  logic [TOKEN_SLOT_W-1:0] op_slot;
  outcome_e op_outcome;
  logic op_epoch;  // E[c] after the token, taken with its outcome
  cause_e op_cause;
  logic op_close;  // the outcome closes the channel's records
  logic op_extend;  // a REUSE range continues an open record
  slot_t extend_slot;
  logic op_replay_on;
  logic [EVENT_COUNT_W-1:0] op_left;  // event slots still reserved
  index_t clear_channel;
  index_t scan_channel;
  logic [OPENED_W-1:0] elapsed;
  logic match_ge_first;
  logic match_lt_stop;
  logic match_stop_below_hi;
  logic match_session;
  logic extend_match;
  logic admit;
  logic op_end;  // the operation's last cycle
  logic busy_clear;
  seq_t upper;  // end of the admitted part

  // RECORD RAM
  logic ram_enable;
  logic ram_write;
  slot_t ram_slot;
  logic start_write;  // a new record also writes its fixed fields
  record_start_t start_wdata;
  record_start_t start_rdata;
  record_end_t end_wdata;
  record_end_t end_rdata;
  gap_record_t rec;  // read data of both RAMs, kept until the next read
  write_kind_e write_kind;

  // EVENTS
  logic push;
  logic push_reserved;
  held_event_t push_event;
  event_e event_kind;
  cause_e event_cause;
  logic   close_record;
  cause_e close_cause;
  outcome_e event_result;
  logic event_late;
  logic event_at_cap;
  range_source_e range_source;
  logic from_hole;
  seq_t event_lo;
  seq_t event_hi;
  session_t event_session;
  logic event_epoch;
  logic [EVENT_COUNT_W-1:0] event_count;
  logic [EVENT_COUNT_W-1:0] room;

  // DECISIONS IN IDLE
  logic idle;
  logic hole_token;
  logic hole_first;  // a first session announced without a token
  logic hole_note;
  logic hole_rewind;
  logic quiet;
  logic epoch_now;  // E[c] of the hole event's channel in idle, else of the operation's
  logic note_push;
  logic start_rewind;
  logic start_outcome;
  logic start_match;
  logic start_done;
  logic start_scan;
  logic done_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  chan_t done_channel;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(CHANNELS+1)-1:0] done_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic done_room;

  // HOLE EVENTS
  // A token takes a table slot. An old-session range and a first session started without a
  // token are sent at once, and each needs a free event slot. A cut replay packet is held until
  // its record has been rewound.
  assign hole_token = hole.token_sent &&
      (hole.kind == HOLE_DECLARED || hole.kind == HOLE_ABORT || hole.kind == HOLE_SESSION);
  assign hole_first = !hole.token_sent && (hole.kind == HOLE_SESSION) && !hole_nonempty;
  assign hole_note = hole_first || (!hole.token_sent && hole_nonempty &&
      (hole.kind == HOLE_SESSION || (hole.kind == HOLE_ABORT && hole.declared_now)));
  assign hole_rewind = (hole.kind == HOLE_REPLAY);

  assign idle = (state == STATE_IDLE);
  assign epoch_now = chan_epoch[idle ? hole.channel : chan_t'(op_channel)];
  assign room = EVENT_COUNT_W'(EVENT_DEPTH) - event_count - op_left;
  assign quiet = !(hole_valid && (hole_note || hole_rewind));
  assign note_push = idle && hole_valid && hole_note && (room != '0);

  assign hole_ready = hole_token ? token_free :
      (hole_note ? note_push : (hole_rewind ? (op == OP_REWIND && op_end) : 1'b1));
  assign alloc = hole_valid && hole_token && token_free;
  assign token_room = token_free;
  assign declare_room = token_free && (32'(room) >= OUTCOME_EVENTS);

  // TOKENS AND OUTCOMES
  always_comb begin
    token_in = '0;
    token_in.channel = hole.channel;
    token_in.kind        = (hole.kind == HOLE_SESSION) ? TOKEN_SESSION :
        ((hole.kind == HOLE_ABORT && hole.delivered_any) ? TOKEN_ABORT : TOKEN_GAP);
    token_in.ranged      = (hole.kind == HOLE_DECLARED) ||
        (hole.kind == HOLE_ABORT && hole.declared_now);
    token_in.late = (hole.kind == HOLE_ABORT);
    token_in.at_cap = hole.at_cap;
    token_in.nonempty = hole_nonempty;
    token_in.lo = hole.lo;
    token_in.hi = hole.hi;
    token_in.session = hole.session;
    token_in.new_session = hole.new_session;
    token_in.new_first = hole.new_first;
    token_in.prev_valid = hole.prev_valid;
  end

  hfh_gap_tokens #(
      .outcome_t(outcome_t)
  ) u_tokens (
      .clk           (clk),
      .rst_n         (rst_n),
      .alloc         (alloc),
      .token_in      (token_in),
      .token_free    (token_free),
      .token_spare   (token_spare),
      .engine_idle   (idle),
      .outcome_valid (outcome_valid),
      .outcome_ready (outcome_ready),
      .outcome       (outcome),
      .outcome_epoch (chan_epoch[outcome.channel]),
      .staged_valid  (pair_valid),
      .staged_slot   (pair_slot),
      .staged_token  (op_token),
      .staged_channel(pair_channel),
      .staged_outcome(pair_outcome),
      .staged_epoch  (pair_epoch),
      .staged_take   (start_outcome),
      .release_slot  (release_slot),
      .release_index (op_slot),
      .token_pending (token_pending)
  );

  // COMPLETED REPLAY PACKETS
  // A channel has at most one admitted packet in flight, so 64 entries always suffice.
  hfh_fifo #(
      .item_t(chan_t),
      .DEPTH (CHANNELS),
      .IN_RAM(1'b1)
  ) u_done (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (replay_done_valid),
      .in_ready (done_room),
      .in_item  (replay_done_channel),
      .out_valid(done_valid),
      .out_ready(start_done),
      .out_item (done_channel),
      .count    (done_count)
  );

  // CHOICE OF THE NEXT OPERATION
  // Rewinds and immediate events first, then outcomes, replay decisions, completed packets and
  // one step of the timeout walk.
  assign start_rewind = idle && hole_valid && hole_rewind && (room != '0);
  assign start_outcome = idle && !note_push && !start_rewind && pair_valid &&
      (32'(room) >= OUTCOME_EVENTS);
  assign start_match = idle && !note_push && !start_rewind && !start_outcome && req_valid;
  assign start_done = idle && !start_outcome && !start_match && quiet && done_valid && (room != '0);
  assign start_scan = idle && !start_outcome && !start_match && !start_done && quiet &&
      timeout_on[scan_channel] && record_open[chan_t'(scan_channel)] &&
      (32'(room) >= RECORDS_PER_CHANNEL);
  assign req_ready = start_match;

  // RECORD FLAGS
  // Each channel's open and finished bits and its packet in flight sit in one register-file
  // word, read as an operation starts and written back as it ends. The words are cleared after
  // reset before the engine takes any operation.
  hfh_ram_rf #(
      .DEPTH(CHANNELS),
      .WIDTH($bits(chan_flags_t))
  ) u_flags (
      .write_clk(clk),
      .write(flags_write),
      .write_addr((state == STATE_CLEAR) ? clear_channel : op_channel),
      .wdata(flags_next),
      .read_clk(clk),
      .read(start_rewind || start_outcome || start_match || start_done || start_scan),
      .read_addr (start_rewind ? hole.channel[CHAN_IDX_W-1:0] :
                  (start_outcome ? pair_channel[CHAN_IDX_W-1:0] :
                  (start_match ? req.channel[CHAN_IDX_W-1:0] :
                  (start_done ? done_channel[CHAN_IDX_W-1:0] : scan_channel)))),
      .rdata(flags_read)
  );

  // A REUSE range that starts where an open record of the same epoch ends extends that record
  assign extend_match = op_token.ranged && (rec.hi == op_token.lo) &&
      (rec.session == op_token.session) && (rec.epoch == op_epoch);
  // A candidate record is open and unfinished, so its frontier is below its hi
  assign admit = match_ge_first && match_lt_stop && match_session;
  assign upper = match_stop_below_hi ? req.stop : rec.hi;

  // STATE DECODE
  // Each state picks the sources of its event, record write and flag update here, and the
  // fields are selected once below.
  always_comb begin
    logic [RECORD_SLOT_W-1:0] free_slot;
    free_slot     = lowest(~flags.open);
    flags_next    = (state == STATE_FLAGS) ? flags_read : flags;
    flags_write   = 1'b0;
    push          = 1'b0;
    push_reserved = 1'b1;
    event_kind    = EVENT_ABANDONED;
    event_cause   = CAUSE_REPLAY_OFF;
    event_result  = op_outcome;
    event_late    = 1'b0;
    event_at_cap  = 1'b0;
    range_source  = FROM_TOKEN;
    from_hole     = 1'b0;
    event_epoch   = op_epoch;
    ram_enable    = 1'b0;
    write_kind    = WRITE_KEEP;
    ram_slot      = lowest(op_mask);
    cfg_read      = 1'b0;
    op_end        = 1'b0;
    busy_clear    = 1'b0;
    release_slot  = 1'b0;
    rsp_valid     = 1'b0;
    close_record  = 1'b0;
    close_cause   = CAUSE_TIMEOUT;

    unique case (state)
      STATE_CLEAR: begin
        flags_next  = '0;
        flags_write = 1'b1;
      end

      STATE_IDLE: begin
        if (note_push) begin
          push          = 1'b1;
          push_reserved = 1'b0;
          from_hole     = 1'b1;
          event_epoch   = epoch_now;
          // A first session moves no epoch, so it is announced with the REUSE outcome
          if (hole_first) begin
            event_kind   = EVENT_SESSION;
            event_result = OUTCOME_REUSE;
            range_source = FROM_FIRST;
          end else begin
            event_cause  = CAUSE_OLD_SESSION;
            range_source = FROM_HOLE;
          end
        end
      end

      STATE_FLAGS: begin
        ram_slot = flags_read.slot;
        unique case (op)
          OP_DONE: begin
            // Recovered only if the packet's record is open and finished
            if (flags_read.keep && flags_read.open[flags_read.slot] &&
                flags_read.done[flags_read.slot]) begin
              ram_enable = 1'b1;
            end else begin
              flags_next.keep = 1'b0;
              flags_write     = 1'b1;
              busy_clear      = 1'b1;
              op_end          = 1'b1;
            end
          end
          OP_REWIND: begin
            if (flags_read.keep) begin
              ram_enable = 1'b1;
            end else begin
              op_end = 1'b1;
            end
          end
          default: begin
          end
        endcase
      end

      STATE_RECORD: begin
        ram_slot = flags.slot;
        flags_next.keep = 1'b0;
        flags_write = 1'b1;
        op_end = 1'b1;
        busy_clear = (op == OP_DONE);
        event_epoch = rec.epoch;
        if (op == OP_DONE) begin
          push = 1'b1;
          event_kind = EVENT_RECOVERED;
          range_source = FROM_RECORD;
          flags_next.open[flags.slot] = 1'b0;
          flags_next.done[flags.slot] = 1'b0;
        end else begin
          // The rest of the record is asked for again. The packet in flight took the record's
          // frontier to its own end, and k lies inside its admitted part.
          push = 1'b1;
          event_kind = EVENT_REQUEST;
          range_source = FROM_REWIND;
          ram_enable = 1'b1;
          write_kind = WRITE_REWIND;
          flags_next.done[flags.slot] = 1'b0;
        end
      end

      STATE_CLOSE_READ: begin
        ram_enable = (op_mask != '0);
        cfg_read   = (op_mask == '0);
      end

      STATE_CLOSE_SEND: begin
        if (op_close) begin
          close_record = 1'b1;
          close_cause  = op_cause;
        end
      end

      STATE_ANNOUNCE: begin
        unique case (op_step)
          2'd0: begin
            // Range of the old session
            if (op_token.kind == TOKEN_SESSION && op_token.nonempty) begin
              push        = 1'b1;
              event_cause = CAUSE_OLD_SESSION;
            end
          end
          2'd1: begin
            push = 1'b1;
            unique case (op_token.kind)
              TOKEN_SESSION: begin
                event_kind   = EVENT_SESSION;
                range_source = FROM_START;
              end
              TOKEN_ABORT: begin
                event_kind = EVENT_LATE_ABORT;
              end
              default: begin
                event_kind   = EVENT_DECLARED;
                event_late   = op_token.late;
                event_at_cap = op_token.at_cap;
              end
            endcase
          end
          2'd2: begin
            // A record being extended is read again for its write in the next step
            ram_slot   = extend_slot;
            ram_enable = op_extend;
            // A late abort declared at once is declared after its announcement, and a session
            // change that ends an old session gives its end in a second beat
            if (op_token.kind == TOKEN_ABORT && op_token.ranged) begin
              push       = 1'b1;
              event_kind = EVENT_DECLARED;
              event_late = 1'b1;
            end else if (op_token.kind == TOKEN_SESSION && op_token.prev_valid) begin
              push         = 1'b1;
              event_kind   = EVENT_SESSION_END;
              range_source = FROM_END;
            end
          end
          default: begin
            // NEW RANGE
            if (op_token.ranged && op_token.nonempty) begin
              push = 1'b1;
              if (op_outcome == OUTCOME_MERGE) begin
                event_cause = CAUSE_MERGED;
              end else if (!op_replay_on) begin
                event_cause = CAUSE_REPLAY_OFF;
              end else if (op_extend) begin
                ram_slot                     = extend_slot;
                ram_enable                   = 1'b1;
                write_kind                   = WRITE_EXTEND;
                event_kind                   = EVENT_REQUEST;
                event_epoch                  = rec.epoch;
                flags_next.done[extend_slot] = 1'b0;
              end else if (flags.open == '1) begin
                event_cause = CAUSE_NO_RECORD;
              end else begin
                ram_slot = free_slot;
                ram_enable = 1'b1;
                write_kind = WRITE_NEW;
                event_kind = EVENT_REQUEST;
                flags_next.open[free_slot] = 1'b1;
                flags_next.done[free_slot] = 1'b0;
              end
            end
          end
        endcase
      end

      STATE_DONE: begin
        flags_write  = 1'b1;
        release_slot = 1'b1;
        op_end       = 1'b1;
      end

      STATE_MATCH_READ: begin
        ram_enable = (op_mask != '0);
        rsp_valid  = (op_mask == '0);
        op_end     = (op_mask == '0);
      end

      STATE_MATCH_DECIDE: begin
        ram_slot = op_record;
        if (admit) begin
          ram_enable                 = 1'b1;
          write_kind                 = WRITE_ADMIT;
          rsp_valid                  = 1'b1;
          op_end                     = 1'b1;
          flags_write                = 1'b1;
          flags_next.keep            = 1'b1;
          flags_next.slot            = op_record;
          flags_next.done[op_record] = !match_stop_below_hi;
        end
      end

      STATE_SCAN_READ: begin
        ram_enable  = (op_mask != '0);
        flags_write = (op_mask == '0);
        op_end      = (op_mask == '0);
      end

      STATE_SCAN_CONFIG: begin
        cfg_read = 1'b1;
      end

      STATE_SCAN_CHECK: begin
        if (cfg_data.recovery_timeout != '0 && elapsed >= cfg_data.recovery_timeout) begin
          close_record = 1'b1;
          close_cause  = CAUSE_TIMEOUT;
        end
      end

      default: begin
      end
    endcase

    // RECORD CLOSE
    if (close_record) begin
      push                       = 1'b1;
      event_cause                = close_cause;
      range_source               = FROM_RECORD;
      event_epoch                = rec.epoch;
      flags_next.open[op_record] = 1'b0;
      flags_next.done[op_record] = 1'b0;
      if (flags.slot == op_record) begin
        flags_next.keep = 1'b0;
      end
    end
  end

  assign ram_write   = (write_kind != WRITE_KEEP);
  assign cfg_channel = op_channel;

  // ENGINE SEQUENCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= STATE_CLEAR;
      op            <= OP_OUTCOME;
      op_channel    <= '0;
      flags         <= '0;
      op_mask       <= '0;
      op_record     <= '0;
      op_step       <= '0;
      op_slot       <= '0;
      op_outcome    <= OUTCOME_FLIP;
      op_epoch      <= 1'b0;
      op_cause      <= CAUSE_REPLAY_OFF;
      op_close      <= 1'b0;
      op_extend     <= 1'b0;
      extend_slot   <= '0;
      op_replay_on  <= 1'b0;
      op_left       <= '0;
      clear_channel <= '0;
      scan_channel  <= '0;
    end else begin
      flags     <= flags_next;
      if (push && push_reserved) begin
        op_left <= op_left - 1'b1;
      end
      if (op_end) begin
        op_left <= '0;
        state   <= STATE_IDLE;
      end

      unique case (state)
        STATE_CLEAR: begin
          clear_channel <= clear_channel + 1'b1;
          if (32'(clear_channel) == CHANNELS - 1) begin
            state <= STATE_IDLE;
          end
        end

        STATE_IDLE: begin
          op_step   <= '0;
          op_extend <= 1'b0;
          if (start_rewind) begin
            op         <= OP_REWIND;
            op_channel <= hole.channel[CHAN_IDX_W-1:0];
            op_left    <= EVENT_COUNT_W'(1);
            state      <= STATE_FLAGS;
          end else if (start_outcome) begin
            op <= OP_OUTCOME;
            op_channel <= pair_channel[CHAN_IDX_W-1:0];
            op_left <= EVENT_COUNT_W'(OUTCOME_EVENTS);
            op_slot <= pair_slot;
            op_outcome <= pair_outcome;
            op_epoch <= pair_epoch;
            op_close <= (op_token.kind == TOKEN_SESSION || pair_outcome != OUTCOME_REUSE);
            op_cause   <= (op_token.kind == TOKEN_SESSION) ? CAUSE_SESSION_RESET :
                ((pair_outcome == OUTCOME_MERGE) ? CAUSE_MERGED : CAUSE_NEW_EPOCH);
            state <= STATE_FLAGS;
          end else if (start_match) begin
            op         <= OP_MATCH;
            op_channel <= req.channel[CHAN_IDX_W-1:0];
            state      <= STATE_FLAGS;
          end else if (start_done) begin
            op         <= OP_DONE;
            op_channel <= done_channel[CHAN_IDX_W-1:0];
            op_left    <= EVENT_COUNT_W'(1);
            state      <= STATE_FLAGS;
          end else if (start_scan) begin
            op         <= OP_SCAN;
            op_channel <= scan_channel;
            op_left    <= EVENT_COUNT_W'(RECORDS_PER_CHANNEL);
            state      <= STATE_FLAGS;
          end
          if (idle && !start_outcome && !start_match && !start_done) begin
            scan_channel <= (32'(scan_channel) == CHANNELS - 1) ? '0 : scan_channel + 1'b1;
          end
        end

        STATE_FLAGS: begin
          unique case (op)
            OP_OUTCOME: begin
              op_mask <= flags_read.open;
              state   <= STATE_CLOSE_READ;
            end
            OP_MATCH: begin
              op_mask <= flags_read.open & ~flags_read.done;
              state   <= STATE_MATCH_READ;
            end
            OP_SCAN: begin
              op_mask <= flags_read.open;
              state   <= STATE_SCAN_READ;
            end
            default: begin
              if (!op_end) begin
                state <= STATE_RECORD;
              end
            end
          endcase
        end

        STATE_CLOSE_READ: begin
          if (op_mask != '0) begin
            op_record <= lowest(op_mask);
            op_mask[lowest(op_mask)] <= 1'b0;
            state <= STATE_CLOSE_SEND;
          end else if (cfg_grant) begin
            state <= STATE_ANNOUNCE;
          end
        end

        STATE_CLOSE_SEND: begin
          if (!op_close && extend_match && !op_extend) begin
            op_extend   <= 1'b1;
            extend_slot <= op_record;
          end
          state <= STATE_CLOSE_READ;
        end

        STATE_ANNOUNCE: begin
          op_step <= op_step + 1'b1;
          if (op_step == 2'd0) begin
            op_replay_on <= cfg_data.replay_on;
          end
          if (op_step == 2'd3) begin
            state <= STATE_DONE;
          end
        end

        STATE_MATCH_READ: begin
          if (op_mask != '0) begin
            op_record <= lowest(op_mask);
            op_mask[lowest(op_mask)] <= 1'b0;
            state <= STATE_MATCH_LATCH;
          end
        end

        STATE_MATCH_LATCH: begin
          state <= STATE_MATCH_COMPARE;
        end

        STATE_MATCH_COMPARE: begin
          state <= STATE_MATCH_DECIDE;
        end

        STATE_MATCH_DECIDE: begin
          if (!admit) begin
            state <= STATE_MATCH_READ;
          end
        end

        STATE_SCAN_READ: begin
          if (op_mask != '0) begin
            op_record <= lowest(op_mask);
            op_mask[lowest(op_mask)] <= 1'b0;
            state <= STATE_SCAN_CONFIG;
          end
        end

        STATE_SCAN_CONFIG: begin
          if (cfg_grant) begin
            state <= STATE_SCAN_CHECK;
          end
        end

        STATE_SCAN_CHECK: begin
          state <= STATE_SCAN_READ;
        end

        default: begin
        end
      endcase
    end
  end

  // Compares are registered ahead of their use
  always_ff @(posedge clk) begin
    if (state == STATE_SCAN_CONFIG) begin
      elapsed <= now_cycle - rec.opened;
    end
    if (state == STATE_MATCH_COMPARE) begin
      match_ge_first      <= !(rec.frontier < req.first);
      match_lt_stop       <= rec.frontier < req.stop;
      match_stop_below_hi <= req.stop < rec.hi;
      match_session       <= (rec.session == req.session) && (rec.epoch == epoch_now);
    end
  end

  // CHANNEL FLAGS
  // Packets in flight and open records are also kept as one flag per channel, for the replay
  // port, the timeout walk and host reads.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_busy <= '0;
      record_open <= '0;
    end else begin
      if (busy_clear || (op == OP_REWIND && op_end)) begin
        replay_busy[chan_t'(op_channel)] <= 1'b0;
      end
      if (state == STATE_MATCH_DECIDE && admit) begin
        replay_busy[chan_t'(op_channel)] <= 1'b1;
      end
      if (flags_write && state != STATE_CLEAR) begin
        record_open[chan_t'(op_channel)] <= (flags_next.open != '0);
      end
    end
  end

  // RECORD RAMS
  // Only a new record writes the fixed fields. Extension, admission and rewind write the end RAM
  // alone and leave the other one unselected, so its read data stays in place.
  assign start_write = (write_kind == WRITE_NEW);
  assign start_wdata = '{
          lo: op_token.lo,
          session: op_token.session,
          epoch: op_epoch,
          opened: now_cycle
      };

  hfh_ram_sp #(
      .DEPTH(RECORDS),
      .WIDTH($bits(record_start_t))
  ) u_starts (
      .clk   (clk),
      .enable(ram_enable && (start_write || !ram_write)),
      .write (start_write),
      .addr  (RECORD_IDX_W'({op_channel, ram_slot})),
      .wdata (start_wdata),
      .rdata (start_rdata)
  );

  always_comb begin
    end_wdata.hi = (write_kind == WRITE_NEW || write_kind == WRITE_EXTEND) ? op_token.hi : rec.hi;
    unique case (write_kind)
      WRITE_NEW: end_wdata.frontier = op_token.lo;
      WRITE_ADMIT: end_wdata.frontier = upper;
      WRITE_REWIND: end_wdata.frontier = hole.lo;
      default: end_wdata.frontier = rec.frontier;
    endcase
  end

  hfh_ram_sp #(
      .DEPTH(RECORDS),
      .WIDTH($bits(record_end_t))
  ) u_ends (
      .clk   (clk),
      .enable(ram_enable),
      .write (ram_write),
      .addr  (RECORD_IDX_W'({op_channel, ram_slot})),
      .wdata (end_wdata),
      .rdata (end_rdata)
  );

  assign rec = '{
          lo: start_rdata.lo,
          hi: end_rdata.hi,
          frontier: end_rdata.frontier,
          session: start_rdata.session,
          epoch: start_rdata.epoch,
          opened: start_rdata.opened
      };

  // REPLAY ANSWER
  // The fields are only read with admit set, so they are driven whatever the answer.
  assign rsp.admit     = (state == STATE_MATCH_DECIDE) && admit;
  assign rsp.epoch     = rec.epoch;
  assign rsp.first_seq = rec.frontier;
  assign rsp.count     = count_t'(upper[COUNT_W-1:0] - rec.frontier[COUNT_W-1:0]);

  // EVENT FIELDS
  always_comb begin
    unique case (range_source)
      FROM_HOLE, FROM_FIRST, FROM_REWIND: event_lo = hole.lo;
      FROM_RECORD: event_lo = rec.lo;
      FROM_START: event_lo = op_token.new_first;
      FROM_END: event_lo = op_token.hi;
      default: event_lo = op_token.lo;
    endcase

    unique case (range_source)
      FROM_HOLE, FROM_FIRST: event_hi = hole.hi;
      FROM_RECORD, FROM_REWIND: event_hi = rec.hi;
      FROM_START: event_hi = op_token.new_first;
      default: event_hi = op_token.hi;
    endcase

    unique case (range_source)
      FROM_HOLE: event_session = hole.session;
      FROM_FIRST: event_session = hole.new_session;
      FROM_RECORD, FROM_REWIND: event_session = rec.session;
      FROM_START: event_session = op_token.new_session;
      default: event_session = op_token.session;
    endcase
  end

  assign push_event = make_event(
      event_kind,
      from_hole ? hole.channel : chan_t'(op_channel),
      event_lo,
      event_hi,
      event_session,
      event_epoch,
      event_cause,
      event_result,
      event_late,
      event_at_cap,
      now_time
  );

  // EVENT FIFO
  hfh_gap_events #(
      .event_t(event_t)
  ) u_events (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (push),
      .push_event (push_event),
      .count      (event_count),
      .event_valid(event_valid),
      .event_ready(event_ready),
      .event_beat (event_beat)
  );

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(event_count) + 32'(op_left) <= EVENT_DEPTH)
  else $error("hfh_gap_engine: event slots overcommitted");
  assert property (@(posedge clk) disable iff (!rst_n) push && push_reserved |-> op_left != '0)
  else $error("hfh_gap_engine: event sent without a reserved slot");
  assert property (@(posedge clk) disable iff (!rst_n) push && !push_reserved |-> room != '0)
  else $error("hfh_gap_engine: immediate event without room");
  assert property (@(posedge clk) disable iff (!rst_n)
      state == STATE_RECORD && op == OP_REWIND |-> !(hole.lo < rec.lo) && hole.lo < rec.frontier)
  else $error("hfh_gap_engine: cut outside the admitted part of its record");
  assert property (@(posedge clk) disable iff (!rst_n) replay_done_valid |-> done_room)
  else $error("hfh_gap_engine: completion queue overflow");
`endif

endmodule
