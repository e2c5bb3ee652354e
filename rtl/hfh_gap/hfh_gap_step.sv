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
    input logic [hfh_gap_pkg::OPENED_W-1:0] now_cycle,
    input hfh_pkg::time_t now_time,
    input hfh_gap_pkg::cause_e op_cause,
    input logic op_epoch,
    input logic op_close,
    input logic op_extend,
    input hfh_gap_pkg::slot_mask_t op_mask,
    input logic [3:0] op_need,
    input hfh_pkg::outcome_e op_outcome,
    input hfh_gap_pkg::gap_record_t op_rec,
    input logic [hfh_gap_pkg::RECORD_SLOT_W-1:0] op_record,
    // Only the fields this state sends are read
    /* verilator lint_off UNUSEDSIGNAL */
    input hfh_gap_pkg::replay_req_t op_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [3:0] op_sent,
    input logic [1:0] op_step,
    input hfh_gap_pkg::token_t op_token,
    input hfh_gap_pkg::gap_record_t ram_rdata,
    input logic current_epoch,  // epoch flag of the record this state reads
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

  event_e event_kind;  // fields of the event pushed this cycle
  chan_t event_channel;
  seq_t event_lo;
  seq_t event_hi;
  session_t event_session;
  logic event_epoch;
  cause_e event_cause;
  outcome_e event_result;
  logic event_late;
  logic event_at_cap;

  // Channel numbers keep the full-build width, so a reduced build leaves their upper bits unused
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic record_idx_t record_index(input chan_t channel,
                                               input logic [RECORD_SLOT_W-1:0] slot);
    return {channel[CHAN_IDX_W-1:0], slot};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    logic       [RECORD_SLOT_W-1:0] free_record;
    slot_mask_t                     open_slots;
    seq_t                           stop;
    event_kind    = EVENT_ABANDONED;
    event_channel = op_token.channel;
    event_lo      = op_token.lo;
    event_hi      = op_token.hi;
    event_session = op_token.session;
    event_epoch   = op_epoch;
    event_cause   = CAUSE_REPLAY_OFF;
    event_result  = op_outcome;
    event_late    = 1'b0;
    event_at_cap  = 1'b0;
    ram_enable    = 1'b0;
    ram_write     = 1'b0;
    ram_addr      = '0;
    ram_wdata     = op_rec;
    push          = 1'b0;
    push_reserved = 1'b1;
    release_slot  = 1'b0;
    release_left  = '0;
    rsp_valid     = 1'b0;
    rsp           = '0;
    open_slots    = op_close ? '0 : op_open;
    free_record   = lowest(~open_slots);
    stop          = op_req.stop;

    unique case (state)
      STATE_IDLE: begin
        if (note_push) begin
          push = 1'b1;
          push_reserved = 1'b0;
          event_kind = (hole.lo == hole.hi) ? EVENT_SESSION : EVENT_ABANDONED;
          event_channel = hole.channel;
          event_lo = hole.lo;
          event_hi = hole.hi;
          event_session = hole.session;
          event_epoch = chan_epoch[hole.channel];
          if (hole.lo != hole.hi) begin
            event_cause = CAUSE_OLD_SESSION;
          end else begin
            event_result = OUTCOME_REUSE;
          end
        end else if (rewind_start && rewind_open) begin
          ram_enable = 1'b1;
          ram_addr   = record_index(hole.channel, current_slot);
        end else if (start_recovered) begin
          ram_enable = 1'b1;
          ram_addr   = done_idx;
        end else if (start_scan) begin
          ram_enable = 1'b1;
          ram_addr   = scan_idx;
        end
      end

      STATE_CLOSE_READ: begin
        if (op_mask != '0) begin
          ram_enable = 1'b1;
          ram_addr   = record_index(op_token.channel, lowest(op_mask));
        end
      end

      STATE_CLOSE_SEND: begin
        if (op_close) begin
          push = 1'b1;
          event_kind = EVENT_ABANDONED;
          event_lo = ram_rdata.lo;
          event_hi = ram_rdata.hi;
          event_session = ram_rdata.session;
          event_epoch = current_epoch;
          event_cause = op_cause;
        end
      end

      STATE_ANNOUNCE: begin
        unique case (op_step)
          2'd0: begin
            // Range of the old session
            if (op_token.kind == TOKEN_SESSION && op_token.lo != op_token.hi) begin
              push = 1'b1;
              event_kind = EVENT_ABANDONED;
              event_cause = CAUSE_OLD_SESSION;
            end
          end
          2'd1: begin
            push = 1'b1;
            unique case (op_token.kind)
              TOKEN_SESSION: begin
                event_kind = EVENT_SESSION;
                event_lo = op_token.new_first;
                event_hi = op_token.new_first;
                event_session = op_token.new_session;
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
              ram_enable = 1'b1;
              ram_addr   = record_index(op_token.channel, extend_slot);
            end
            // A late abort declared at once is declared after its announcement, and a session
            // change that ends an old session gives its end in a second beat
            if (op_token.kind == TOKEN_ABORT && op_token.ranged) begin
              push = 1'b1;
              event_kind = EVENT_DECLARED;
              event_late = 1'b1;
            end else if (op_token.kind == TOKEN_SESSION && op_token.prev_valid) begin
              push = 1'b1;
              event_kind = EVENT_SESSION_END;
              event_lo = op_token.hi;
            end
          end
          default: begin
            // NEW RANGE
            if (op_token.ranged && op_token.lo != op_token.hi) begin
              push = 1'b1;
              if (op_outcome == OUTCOME_MERGE) begin
                event_kind  = EVENT_ABANDONED;
                event_cause = CAUSE_MERGED;
              end else if (!op_replay_on) begin
                event_kind = EVENT_ABANDONED;
              end else if (op_extend) begin
                ram_enable = 1'b1;
                ram_write = 1'b1;
                ram_addr = record_index(op_token.channel, extend_slot);
                ram_wdata = ram_rdata;
                ram_wdata.hi = op_token.hi;
                event_kind = EVENT_REQUEST;
                event_epoch = current_epoch;
              end else if (open_slots == '1) begin
                event_kind  = EVENT_ABANDONED;
                event_cause = CAUSE_NO_RECORD;
              end else begin
                ram_enable = 1'b1;
                ram_write = 1'b1;
                ram_addr = record_index(op_token.channel, free_record);
                ram_wdata = '{
                    lo: op_token.lo,
                    hi: op_token.hi,
                    frontier: op_token.lo,
                    session: op_token.session,
                    opened: now_cycle
                };
                event_kind = EVENT_REQUEST;
              end
            end
          end
        endcase
      end

      STATE_DONE: begin
        release_slot = 1'b1;
        release_left = op_need - op_sent;
      end

      STATE_MATCH_READ: begin
        if (op_mask != '0) begin
          ram_enable = 1'b1;
          ram_addr   = record_index(op_req.channel, lowest(op_mask));
        end else begin
          rsp_valid = 1'b1;
        end
      end

      STATE_MATCH_DECIDE: begin
        if (match_ge_first && match_lt_stop && match_lt_hi && match_session) begin
          seq_t upper;
          upper              = match_stop_below_hi ? stop : op_rec.hi;
          ram_enable         = 1'b1;
          ram_write          = 1'b1;
          ram_addr           = record_index(op_req.channel, op_record);
          ram_wdata.frontier = upper;
          rsp_valid          = 1'b1;
          rsp.admit          = 1'b1;
          rsp.desc.channel   = op_req.channel;
          rsp.desc.epoch     = current_epoch;
          rsp.desc.first_seq = op_rec.frontier;
          rsp.desc.count     = count_t'(upper[COUNT_W-1:0] - op_rec.frontier[COUNT_W-1:0]);
        end
      end

      STATE_END_READ: begin
        if (end_recovered) begin
          push = 1'b1;
          event_kind = EVENT_RECOVERED;
          event_channel = chan_t'(end_idx[RECORD_IDX_W-1:RECORD_SLOT_W]);
          event_lo = ram_rdata.lo;
          event_hi = ram_rdata.hi;
          event_session = ram_rdata.session;
          event_epoch = current_epoch;
        end
      end

      // The rest of the record is asked for again
      STATE_REWIND: begin
        if (rewind_in_range) begin
          ram_enable         = 1'b1;
          ram_write          = 1'b1;
          ram_addr           = rewind_idx;
          ram_wdata          = ram_rdata;
          ram_wdata.frontier = rewind_seq;
          push               = 1'b1;
          event_kind         = EVENT_REQUEST;
          event_channel      = chan_t'(rewind_idx[RECORD_IDX_W-1:RECORD_SLOT_W]);
          event_lo           = rewind_seq;
          event_hi           = ram_rdata.hi;
          event_session      = ram_rdata.session;
          event_epoch        = current_epoch;
        end
      end

      STATE_END_CHECK: begin
        if (cfg_timeout != '0 && elapsed >= cfg_timeout) begin
          push = 1'b1;
          event_kind = EVENT_ABANDONED;
          event_channel = chan_t'(end_idx[RECORD_IDX_W-1:RECORD_SLOT_W]);
          event_lo = op_rec.lo;
          event_hi = op_rec.hi;
          event_session = op_rec.session;
          event_epoch = current_epoch;
          event_cause = CAUSE_TIMEOUT;
        end
      end

      default: begin
      end
    endcase

    push_event = make_event(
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
  end

endmodule
