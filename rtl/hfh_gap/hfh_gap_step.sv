// RAM access, events and replay answers of the record engine in its current state.
module hfh_gap_step #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    localparam int unsigned CHANNELS = CFG.channels,
    localparam int unsigned CHAN_IDX_W = hfh_pkg::clog2_min1(CHANNELS),
    localparam int unsigned RECORD_IDX_W = CHAN_IDX_W + hfh_gap_pkg::RECORD_SLOT_W
) (
    input hfh_gap_pkg::engine_state_e state,
    input logic op_replay_on,
    input logic [31:0] cfg_timeout,  // recovery timeout of the checked record's channel
    input logic [hfh_pkg::MAX_CHANNELS-1:0] chan_epoch,
    input logic [RECORD_IDX_W-1:0] done_idx,
    input logic [hfh_gap_pkg::OPENED_W-1:0] elapsed,
    // Events name only the channel of the record
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [RECORD_IDX_W-1:0] end_idx,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic end_recovered,
    input logic [hfh_gap_pkg::RECORD_SLOT_W-1:0] extend_slot,
    // Only the fields this state sends are read
    /* verilator lint_off UNUSEDSIGNAL */
    input hfh_pkg::hole_evt_t hole,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic match_ge_first,
    input logic match_lt_hi,
    input logic match_lt_stop,
    input logic match_session,
    input logic match_stop_below_hi,
    input logic note_push,
    input logic note_first,  // the note announces a first session
    input logic [hfh_gap_pkg::OPENED_W-1:0] now_cycle,
    input hfh_pkg::time_t now_time,
    input hfh_gap_pkg::cause_e op_cause,
    input logic op_epoch,
    input logic op_close,
    input logic op_extend,
    input hfh_gap_pkg::slot_mask_t op_mask,
    input logic [3:0] op_need,
    input hfh_pkg::outcome_e op_outcome,
    input hfh_gap_pkg::gap_record_t op_rec,  // record RAM read data
    input logic [hfh_gap_pkg::RECORD_SLOT_W-1:0] op_record,
    // Only the fields this state sends are read
    /* verilator lint_off UNUSEDSIGNAL */
    input hfh_gap_pkg::replay_req_t op_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [3:0] op_sent,
    input logic [1:0] op_step,
    input hfh_gap_pkg::token_t op_token,
    input logic current_epoch,  // epoch of the record this state reads
    input hfh_gap_pkg::slot_mask_t op_open,
    input logic [hfh_gap_pkg::RECORD_SLOT_W-1:0] current_slot,  // record of the packet in flight
    input logic [RECORD_IDX_W-1:0] rewind_idx,
    input logic rewind_in_range,
    input logic rewind_open,
    input hfh_pkg::seq_t rewind_seq,
    input logic rewind_start,
    input logic [RECORD_IDX_W-1:0] scan_idx,
    input logic start_recovered,
    input logic start_scan,

    output logic push,
    output hfh_gap_pkg::held_event_t push_event,
    output logic push_reserved,
    output logic [RECORD_IDX_W-1:0] ram_addr,
    output logic ram_enable,
    output hfh_gap_pkg::gap_record_t ram_wdata,
    output logic ram_write,
    output logic [3:0] release_left,
    output logic release_slot,
    output logic rsp_valid,
    output hfh_gap_pkg::replay_rsp_t rsp
);

  import hfh_pkg::*;
  import hfh_gap_pkg::*;

  typedef logic [RECORD_IDX_W-1:0] record_idx_t;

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

  typedef enum logic [1:0] {
    CHANNEL_TOKEN,
    CHANNEL_HOLE,
    CHANNEL_END,
    CHANNEL_REWIND
  } channel_source_e;

  typedef enum logic [1:0] {
    EPOCH_TOKEN,
    EPOCH_HOLE,
    EPOCH_RECORD
  } epoch_source_e;

  typedef enum logic [2:0] {
    WRITE_KEEP,
    WRITE_NEW,
    WRITE_EXTEND,
    WRITE_ADMIT,
    WRITE_REWIND
  } write_kind_e;

  typedef enum logic [3:0] {
    ADDR_REWIND_READ,
    ADDR_DONE,
    ADDR_SCAN,
    ADDR_CLOSE,
    ADDR_EXTEND,
    ADDR_FREE,
    ADDR_MATCH,
    ADDR_ADMIT,
    ADDR_REWIND
  } addr_source_e;

  event_e event_kind;
  cause_e event_cause;
  outcome_e event_result;
  logic event_late;
  logic event_at_cap;
  range_source_e range_source;
  channel_source_e channel_source;
  epoch_source_e epoch_source;
  chan_t event_channel;
  seq_t event_lo;
  seq_t event_hi;
  session_t event_session;
  logic event_epoch;
  write_kind_e write_kind;
  addr_source_e addr_source;
  slot_mask_t open_slots;
  logic [RECORD_SLOT_W-1:0] free_record;
  logic admit;
  seq_t upper;  // end of the admitted part

  // Channel numbers keep the full-build width, so a reduced build leaves their upper bits unused
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic record_idx_t record_index(input chan_t channel,
                                               input logic [RECORD_SLOT_W-1:0] slot);
    return {channel[CHAN_IDX_W-1:0], slot};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign open_slots = op_close ? '0 : op_open;
  assign free_record = lowest(~open_slots);
  assign admit = match_ge_first && match_lt_stop && match_lt_hi && match_session;
  assign upper = match_stop_below_hi ? op_req.stop : op_rec.hi;

  // STATE DECODE
  // Each state only picks sources here, and the fields are selected once below.
  always_comb begin
    push           = 1'b0;
    push_reserved  = 1'b1;
    event_kind     = EVENT_ABANDONED;
    event_cause    = CAUSE_REPLAY_OFF;
    event_result   = op_outcome;
    event_late     = 1'b0;
    event_at_cap   = 1'b0;
    range_source   = FROM_TOKEN;
    channel_source = CHANNEL_TOKEN;
    epoch_source   = EPOCH_TOKEN;
    ram_enable     = 1'b0;
    write_kind     = WRITE_KEEP;
    addr_source    = ADDR_CLOSE;
    release_slot   = 1'b0;
    rsp_valid      = 1'b0;

    unique case (state)
      STATE_IDLE: begin
        if (note_push) begin
          push           = 1'b1;
          push_reserved  = 1'b0;
          channel_source = CHANNEL_HOLE;
          epoch_source   = EPOCH_HOLE;
          // A first session moves no epoch, so it is announced with the REUSE outcome
          if (note_first) begin
            event_kind   = EVENT_SESSION;
            event_result = OUTCOME_REUSE;
            range_source = FROM_FIRST;
          end else begin
            event_cause  = CAUSE_OLD_SESSION;
            range_source = FROM_HOLE;
          end
        end else if (rewind_start && rewind_open) begin
          ram_enable  = 1'b1;
          addr_source = ADDR_REWIND_READ;
        end else if (start_recovered) begin
          ram_enable  = 1'b1;
          addr_source = ADDR_DONE;
        end else if (start_scan) begin
          ram_enable  = 1'b1;
          addr_source = ADDR_SCAN;
        end
      end

      STATE_CLOSE_READ: begin
        ram_enable = (op_mask != '0);
      end

      STATE_CLOSE_SEND: begin
        if (op_close) begin
          push         = 1'b1;
          event_cause  = op_cause;
          range_source = FROM_RECORD;
          epoch_source = EPOCH_RECORD;
        end
      end

      STATE_ANNOUNCE: begin
        unique case (op_step)
          2'd0: begin
            // Range of the old session
            if (op_token.kind == TOKEN_SESSION && op_token.lo != op_token.hi) begin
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
            if (op_extend) begin
              ram_enable  = 1'b1;
              addr_source = ADDR_EXTEND;
            end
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
            if (op_token.ranged && op_token.lo != op_token.hi) begin
              push = 1'b1;
              if (op_outcome == OUTCOME_MERGE) begin
                event_cause = CAUSE_MERGED;
              end else if (!op_replay_on) begin
                event_cause = CAUSE_REPLAY_OFF;
              end else if (op_extend) begin
                ram_enable   = 1'b1;
                write_kind   = WRITE_EXTEND;
                addr_source  = ADDR_EXTEND;
                event_kind   = EVENT_REQUEST;
                epoch_source = EPOCH_RECORD;
              end else if (open_slots == '1) begin
                event_cause = CAUSE_NO_RECORD;
              end else begin
                ram_enable  = 1'b1;
                write_kind  = WRITE_NEW;
                addr_source = ADDR_FREE;
                event_kind  = EVENT_REQUEST;
              end
            end
          end
        endcase
      end

      STATE_DONE: begin
        release_slot = 1'b1;
      end

      STATE_MATCH_READ: begin
        ram_enable  = (op_mask != '0);
        addr_source = ADDR_MATCH;
        rsp_valid   = (op_mask == '0);
      end

      STATE_MATCH_DECIDE: begin
        if (admit) begin
          ram_enable  = 1'b1;
          write_kind  = WRITE_ADMIT;
          addr_source = ADDR_ADMIT;
          rsp_valid   = 1'b1;
        end
      end

      STATE_END_READ: begin
        if (end_recovered) begin
          push           = 1'b1;
          event_kind     = EVENT_RECOVERED;
          range_source   = FROM_RECORD;
          channel_source = CHANNEL_END;
          epoch_source   = EPOCH_RECORD;
        end
      end

      // The rest of the record is asked for again
      STATE_REWIND: begin
        if (rewind_in_range) begin
          push           = 1'b1;
          ram_enable     = 1'b1;
          write_kind     = WRITE_REWIND;
          addr_source    = ADDR_REWIND;
          event_kind     = EVENT_REQUEST;
          range_source   = FROM_REWIND;
          channel_source = CHANNEL_REWIND;
          epoch_source   = EPOCH_RECORD;
        end
      end

      STATE_END_CHECK: begin
        if (cfg_timeout != '0 && elapsed >= cfg_timeout) begin
          push           = 1'b1;
          event_cause    = CAUSE_TIMEOUT;
          range_source   = FROM_RECORD;
          channel_source = CHANNEL_END;
          epoch_source   = EPOCH_RECORD;
        end
      end

      default: begin
      end
    endcase
  end

  assign ram_write    = (write_kind != WRITE_KEEP);
  assign release_left = release_slot ? op_need - op_sent : '0;

  // EVENT FIELDS
  always_comb begin
    unique case (range_source)
      FROM_HOLE, FROM_FIRST: event_lo = hole.lo;
      FROM_RECORD: event_lo = op_rec.lo;
      FROM_START: event_lo = op_token.new_first;
      FROM_END: event_lo = op_token.hi;
      FROM_REWIND: event_lo = rewind_seq;
      default: event_lo = op_token.lo;
    endcase

    unique case (range_source)
      FROM_HOLE, FROM_FIRST: event_hi = hole.hi;
      FROM_RECORD, FROM_REWIND: event_hi = op_rec.hi;
      FROM_START: event_hi = op_token.new_first;
      default: event_hi = op_token.hi;
    endcase

    unique case (range_source)
      FROM_HOLE: event_session = hole.session;
      FROM_FIRST: event_session = hole.new_session;
      FROM_RECORD, FROM_REWIND: event_session = op_rec.session;
      FROM_START: event_session = op_token.new_session;
      default: event_session = op_token.session;
    endcase

    unique case (channel_source)
      CHANNEL_HOLE: event_channel = hole.channel;
      CHANNEL_END: event_channel = chan_t'(end_idx[RECORD_IDX_W-1:RECORD_SLOT_W]);
      CHANNEL_REWIND: event_channel = chan_t'(rewind_idx[RECORD_IDX_W-1:RECORD_SLOT_W]);
      default: event_channel = op_token.channel;
    endcase

    unique case (epoch_source)
      EPOCH_HOLE: event_epoch = chan_epoch[hole.channel];
      EPOCH_RECORD: event_epoch = current_epoch;
      default: event_epoch = op_epoch;
    endcase
  end

  assign push_event = make_event(
      event_kind,
      event_channel,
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

  // RECORD WRITE
  always_comb begin
    ram_wdata = op_rec;
    unique case (write_kind)
      WRITE_NEW: begin
        ram_wdata = '{
            lo: op_token.lo,
            hi: op_token.hi,
            frontier: op_token.lo,
            session: op_token.session,
            epoch: op_epoch,
            opened: now_cycle
        };
      end
      WRITE_EXTEND: ram_wdata.hi = op_token.hi;
      WRITE_ADMIT:  ram_wdata.frontier = upper;
      WRITE_REWIND: ram_wdata.frontier = rewind_seq;
      default: begin
      end
    endcase
  end

  always_comb begin
    unique case (addr_source)
      ADDR_REWIND_READ: ram_addr = record_index(hole.channel, current_slot);
      ADDR_DONE: ram_addr = done_idx;
      ADDR_SCAN: ram_addr = scan_idx;
      ADDR_EXTEND: ram_addr = record_index(op_token.channel, extend_slot);
      ADDR_FREE: ram_addr = record_index(op_token.channel, free_record);
      ADDR_MATCH: ram_addr = record_index(op_req.channel, lowest(op_mask));
      ADDR_ADMIT: ram_addr = record_index(op_req.channel, op_record);
      ADDR_REWIND: ram_addr = rewind_idx;
      default: ram_addr = record_index(op_token.channel, lowest(op_mask));
    endcase
  end

  // REPLAY ANSWER
  // The descriptor is only read with admit set, so it is driven whatever the answer.
  always_comb begin
    rsp                = '0;
    rsp.admit          = (state == STATE_MATCH_DECIDE) && admit;
    rsp.desc.channel   = op_req.channel;
    rsp.desc.epoch     = current_epoch;
    rsp.desc.first_seq = op_rec.frontier;
    rsp.desc.count     = count_t'(upper[COUNT_W-1:0] - op_rec.frontier[COUNT_W-1:0]);
  end

endmodule
