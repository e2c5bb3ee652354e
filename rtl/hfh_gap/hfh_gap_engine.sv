// Token table, gap records in RAM, outcome and replay decisions, record closure and the event FIFO.
module hfh_gap_engine #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    parameter type outcome_t = hfh_pkg::outcome_t,
    parameter type event_t = hfh_pkg::event_t
) (
    input logic clk,
    input logic rst_n,

    input logic           [hfh_pkg::MAX_CHANNELS-1:0] chan_epoch,
    input hfh_pkg::time_t                             now_time,

    // Configuration copy
    input  logic                  [                       CFG.channels-1:0] timeout_on,
    output logic                                                            cfg_read,
    output logic                  [hfh_pkg::clog2_min1(CFG.channels)-1:0] cfg_channel,
    input  logic                                                            cfg_grant,
    // Only the replay switch and the timeout are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  hfh_gap_pkg::gap_cfg_t                                           cfg_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // Hole events that carry a token or an immediate range; the timer takes the hole's name
    input  logic               hole_valid,
    output logic               hole_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  hfh_pkg::hole_evt_t hole,
    /* verilator lint_on UNUSEDSIGNAL */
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
    // The reduced build indexes fewer channels than the field can name
    /* verilator lint_off UNUSEDSIGNAL */
    input hfh_pkg::chan_t replay_done_channel,
    /* verilator lint_on UNUSEDSIGNAL */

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
  localparam int unsigned RECORD_BITS = $bits(gap_record_t);

  typedef logic [RECORD_IDX_W-1:0] record_idx_t;


  // TOKENS AND OUTCOMES
  token_t token_in;
  logic pair_valid;
  logic [TOKEN_SLOT_W-1:0] pair_slot;
  token_t pair_token;
  outcome_e pair_outcome;
  logic pair_epoch;

  // RECORD STATE
  logic [RECORDS-1:0] rec_open;
  logic [RECORDS-1:0] rec_done;  // frontier reached hi
  logic [RECORDS-1:0] rec_epoch;
  record_idx_t current_idx;  // record the current state reads
  logic current_epoch;
  record_idx_t flag_idx;  // one flag write a cycle
  logic open_write;
  logic open_value;
  logic done_write;
  logic done_value;
  logic epoch_write;
  logic [RECORD_SLOT_W-1:0] replay_slot[CHANNELS];  // record of the packet in flight
  logic [CHANNELS-1:0] replay_keep;  // that record is still open
  logic [CHANNELS-1:0] busy_flags;
  logic [CHAN_IDX_W-1:0] current_channel;  // channel the current state works on
  logic [RECORD_SLOT_W-1:0] current_slot;  // record of that channel's packet in flight
  logic flight_clear;  // the packet in flight ends, or its record closes
  logic keep_clear;
  logic flight_set;  // a packet is admitted
  record_idx_t rewind_idx;
  seq_t rewind_seq;
  logic rewind_in_range;
  logic ram_enable;
  logic ram_write;
  record_idx_t ram_addr;
  gap_record_t ram_wdata;
  gap_record_t ram_rdata;
  logic [OPENED_W-1:0] now_cycle;
  record_idx_t scan_idx;

  // ENGINE REGISTERS
  engine_state_e state;
  logic [TOKEN_SLOT_W-1:0] op_slot;
  token_t op_token;  // the staged token, held in the table's read data during the outcome
  chan_t pair_channel;
  chan_t op_channel;
  outcome_e op_outcome;
  logic op_epoch;  // E[c] after the token, taken with its outcome
  slot_mask_t op_mask;
  slot_mask_t op_open;  // open records of the outcome's channel at its start
  logic [RECORD_SLOT_W-1:0] op_record;
  logic [1:0] op_step;
  logic [3:0] op_sent;
  logic [3:0] op_need;
  logic [3:0] need_now;
  cause_e op_cause;
  logic op_close;  // the outcome closes the channel's records
  logic op_extend;  // a REUSE range continues an open record
  logic op_replay_on;
  logic [RECORD_SLOT_W-1:0] extend_slot;
  logic extend_match;
  replay_req_t op_req;  // held by the replay port until it has its answer
  gap_record_t op_rec;  // the record RAM holds its read data until the next read
  record_idx_t end_idx;
  logic end_recovered;
  logic match_ge_first;
  logic match_lt_stop;
  logic match_lt_hi;
  logic match_stop_below_hi;
  logic match_session;
  logic [OPENED_W-1:0] elapsed;

  // EVENT FIFO
  logic push;
  held_event_t push_event;
  logic push_reserved;
  logic [EVENT_COUNT_W-1:0] event_count;
  logic [EVENT_COUNT_W-1:0] reserved;
  logic [EVENT_COUNT_W-1:0] room;
  logic event_in_ready;
  held_event_t held_in;
  held_event_t held_out;

  // DECISIONS IN IDLE
  logic hole_token;
  logic hole_note;
  logic hole_rewind;
  logic rewind_start;
  logic rewind_open;
  logic token_free;
  logic alloc;
  logic note_push;
  logic start_outcome;
  logic start_replay;
  logic start_recovered;
  logic start_scan;
  logic scan_step;
  record_idx_t done_idx;
  logic done_any;
  logic release_slot;
  logic [3:0] release_left;

  // Channel numbers keep the full-build width, so a reduced build leaves their upper bits unused
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic record_idx_t record_index(input chan_t channel,
                                               input logic [RECORD_SLOT_W-1:0] slot);
    return {channel[CHAN_IDX_W-1:0], slot};
  endfunction

  function automatic slot_mask_t channel_slots(input logic [RECORDS-1:0] bits,
                                               input chan_t channel);
    return bits[RECORDS_PER_CHANNEL*channel[CHAN_IDX_W-1:0]+:RECORDS_PER_CHANNEL];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */


  // HOLE EVENT INTAKE
  // A token takes a table slot. An old-session range is sent at once and needs a free event slot.
  assign hole_token = hole.token_sent &&
      (hole.kind == HOLE_DECLARED || hole.kind == HOLE_ABORT || hole.kind == HOLE_SESSION);
  // A session without a token and with an empty range is a first session, reported at once.
  assign hole_note = !hole.token_sent && (hole.kind == HOLE_SESSION ||
      (hole.lo != hole.hi && hole.kind == HOLE_ABORT && hole.declared_now));

  assign room = EVENT_COUNT_W'(EVENT_DEPTH) - event_count - reserved;
  assign note_push = hole_valid && hole_note && (state == STATE_IDLE) && (room != '0);

  // A replay packet cut short reads its record, which may have closed since it was admitted
  assign hole_rewind = (hole.kind == HOLE_REPLAY);
  assign rewind_start = hole_valid && hole_rewind && (state == STATE_IDLE) && !note_push &&
      (room != '0);
  assign rewind_open = replay_keep[hole.channel[CHAN_IDX_W-1:0]];

  assign hole_ready = hole_token ? token_free :
      (hole_note ? note_push : (hole_rewind ? rewind_start : 1'b1));
  assign alloc = hole_valid && hole_token && token_free;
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
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc        (alloc),
      .token_in     (token_in),
      .token_free   (token_free),
      .engine_idle  (state == STATE_IDLE),
      .outcome_valid(outcome_valid),
      .outcome_ready(outcome_ready),
      .outcome      (outcome),
      .outcome_epoch(chan_epoch[outcome.channel]),
      .staged_valid  (pair_valid),
      .staged_slot   (pair_slot),
      .staged_token  (pair_token),
      .staged_channel(pair_channel),
      .staged_outcome(pair_outcome),
      .staged_epoch  (pair_epoch),
      .staged_take   (start_outcome),
      .release_slot (release_slot),
      .release_index(op_slot),
      .token_pending(token_pending)
  );

  // CHOICE OF THE NEXT OPERATION
  // Outcomes first, then replay decisions, then recovered records, then one timeout check.
  // Closures need one free event slot and wait while a hole event would need it.
  always_comb begin
    logic found;
    found    = 1'b0;
    done_idx = '0;
    for (int index = 0; index < RECORDS; index++) begin
      if (!found && rec_done[index] && rec_open[index] &&
          !busy_flags[index/RECORDS_PER_CHANNEL]) begin
        found    = 1'b1;
        done_idx = record_idx_t'(index);
      end
    end
    done_any = found;
  end

  always_comb begin
    logic idle;
    logic quiet;
    logic [2:0] closures;
    idle = (state == STATE_IDLE) && !note_push && !rewind_start;
    quiet = !(hole_valid && (hole_note || hole_rewind));
    closures = count_ones(channel_slots(rec_open, pair_channel));
    need_now = 4'(closures) + 4'(pair_token.kind == TOKEN_SESSION) +
        4'(pair_token.kind == TOKEN_ABORT) + 4'd2;
    start_outcome = idle && pair_valid && (32'(room) >= 32'(need_now));
    start_replay = idle && !start_outcome && req_valid;
    start_recovered = idle && !start_outcome && !start_replay && done_any && quiet && (room != '0);
    scan_step = idle && !start_outcome && !start_replay && !start_recovered;
    start_scan = scan_step && rec_open[scan_idx] && quiet && (room != '0) &&
        timeout_on[scan_idx[RECORD_IDX_W-1:RECORD_SLOT_W]];
  end

  // CONFIGURATION READS
  // The replay switch is read before the announcements and the timeout before its check.
  assign cfg_read = (state == STATE_CLOSE_READ && op_mask == '0) || (state == STATE_END_CONFIG);
  assign cfg_channel = (state == STATE_END_CONFIG) ? end_idx[RECORD_IDX_W-1:RECORD_SLOT_W] :
      op_token.channel[CHAN_IDX_W-1:0];

  assign req_ready = start_replay;

  // The channel is taken from a register, which keeps the register file's output off the record
  // index paths
  always_comb begin
    op_token         = pair_token;
    op_token.channel = op_channel;
  end

  // A REUSE range that starts where an open record of the same epoch ends extends that record
  assign extend_match = !op_close && op_token.ranged && (ram_rdata.hi == op_token.lo) &&
      (ram_rdata.session == op_token.session) && (current_epoch == op_epoch);

  // RECORD RAM
  hfh_ram_sp #(
      .DEPTH(RECORDS),
      .WIDTH(RECORD_BITS)
  ) u_records (
      .clk   (clk),
      .enable(ram_enable),
      .write (ram_write),
      .addr  (ram_addr),
      .wdata (ram_wdata),
      .rdata (ram_rdata)
  );

  // ENGINE STATE OUTPUTS
  hfh_gap_step #(
      .CFG(CFG)
  ) u_step (
      .state(state),
      .op_replay_on(op_replay_on),
      .cfg_timeout(cfg_data.recovery_timeout),
      .chan_epoch(chan_epoch),
      .done_idx(done_idx),
      .elapsed(elapsed),
      .end_idx(end_idx),
      .end_recovered(end_recovered),
      .extend_slot(extend_slot),
      .hole(hole),
      .match_ge_first(match_ge_first),
      .match_lt_hi(match_lt_hi),
      .match_lt_stop(match_lt_stop),
      .match_session(match_session),
      .match_stop_below_hi(match_stop_below_hi),
      .note_push(note_push),
      .now_cycle(now_cycle),
      .now_time(now_time),
      .op_cause(op_cause),
      .op_epoch(op_epoch),
      .op_close(op_close),
      .op_extend(op_extend),
      .op_mask(op_mask),
      .op_need(op_need),
      .op_outcome(op_outcome),
      .op_rec(op_rec),
      .op_record(op_record),
      .op_req(op_req),
      .op_sent(op_sent),
      .op_step(op_step),
      .op_token(op_token),
      .ram_rdata(ram_rdata),
      .current_epoch(current_epoch),
      .op_open(op_open),
      .current_slot(current_slot),
      .rewind_idx(rewind_idx),
      .rewind_in_range(rewind_in_range),
      .rewind_open(rewind_open),
      .rewind_seq(rewind_seq),
      .rewind_start(rewind_start),
      .scan_idx(scan_idx),
      .start_recovered(start_recovered),
      .start_scan(start_scan),
      .push(push),
      .push_event(push_event),
      .push_reserved(push_reserved),
      .ram_addr(ram_addr),
      .ram_enable(ram_enable),
      .ram_wdata(ram_wdata),
      .ram_write(ram_write),
      .release_left(release_left),
      .release_slot(release_slot),
      .rsp_valid(rsp_valid),
      .rsp(rsp)
  );

  // RECORD FLAGS
  // Each state touches one record, so one index serves every flag read and write.
  always_comb begin
    unique case (state)
      STATE_CLOSE_SEND: current_idx = record_index(op_token.channel, op_record);
      STATE_ANNOUNCE: current_idx = record_index(op_token.channel, extend_slot);
      STATE_MATCH_DECIDE: current_idx = record_index(op_req.channel, op_record);
      STATE_REWIND: current_idx = rewind_idx;
      default: current_idx = end_idx;
    endcase
  end

  assign current_epoch = rec_epoch[current_idx];

  always_comb begin
    flag_idx    = current_idx;
    open_write  = 1'b0;
    open_value  = 1'b0;
    done_write  = 1'b0;
    done_value  = 1'b0;
    epoch_write = 1'b0;
    unique case (state)
      STATE_CLOSE_SEND: begin
        open_write = op_close;
        done_write = op_close;
      end
      STATE_ANNOUNCE: begin
        // The record the announcement writes, formed from registers rather than the RAM address
        flag_idx    = record_index(op_token.channel,
                                   op_extend ? extend_slot : lowest(op_close ? '1 : ~op_open));
        open_write  = (op_step == 2'd3) && ram_write && !op_extend;
        open_value  = 1'b1;
        done_write  = (op_step == 2'd3) && ram_write;
        epoch_write = (op_step == 2'd3) && ram_write && !op_extend;
      end
      STATE_MATCH_DECIDE: begin
        done_write = rsp_valid && !match_stop_below_hi;
        done_value = 1'b1;
      end
      STATE_END_READ: begin
        open_write = end_recovered;
        done_write = end_recovered;
      end
      STATE_END_CHECK: begin
        open_write = push;
        done_write = push;
      end
      STATE_REWIND: begin
        done_write = rewind_in_range;
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_open  <= '0;
      rec_done  <= '0;
      rec_epoch <= '0;
    end else begin
      if (open_write) begin
        rec_open[flag_idx] <= open_value;
      end
      if (done_write) begin
        rec_done[flag_idx] <= done_value;
      end
      if (epoch_write) begin
        rec_epoch[flag_idx] <= op_epoch;
      end
    end
  end

  // PACKETS IN FLIGHT
  // A completion from hfh_arb is written first, so a state's own write wins on the same channel.
  assign current_channel = (state == STATE_IDLE) ? hole.channel[CHAN_IDX_W-1:0] :
      current_idx[RECORD_IDX_W-1:RECORD_SLOT_W];
  assign current_slot = replay_slot[current_channel];

  always_comb begin
    flight_clear = 1'b0;
    keep_clear   = 1'b0;
    flight_set   = 1'b0;
    unique case (state)
      STATE_IDLE: flight_clear = rewind_start;
      STATE_CLOSE_SEND: keep_clear = op_close && (current_slot == op_record);
      STATE_MATCH_DECIDE: flight_set = rsp_valid;
      STATE_END_CHECK: keep_clear = push && (current_slot == end_idx[RECORD_SLOT_W-1:0]);
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_flags  <= '0;
      replay_keep <= '0;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        replay_slot[channel] <= '0;
      end
    end else begin
      if (replay_done_valid) begin
        busy_flags[replay_done_channel[CHAN_IDX_W-1:0]]  <= 1'b0;
        replay_keep[replay_done_channel[CHAN_IDX_W-1:0]] <= 1'b0;
      end
      if (flight_clear || flight_set) begin
        busy_flags[current_channel] <= flight_set;
      end
      if (flight_clear || flight_set || keep_clear) begin
        replay_keep[current_channel] <= flight_set;
      end
      if (flight_set) begin
        replay_slot[current_channel] <= op_record;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= STATE_IDLE;
      rewind_idx    <= '0;
      rewind_seq    <= '0;
      now_cycle     <= '0;
      scan_idx      <= '0;
      op_step       <= '0;
      op_sent       <= '0;
      op_need       <= '0;
      op_mask       <= '0;
      op_open       <= '0;
      op_channel    <= '0;
      op_record     <= '0;
      op_slot       <= '0;
      op_outcome    <= OUTCOME_FLIP;
      op_epoch      <= 1'b0;
      op_cause      <= CAUSE_REPLAY_OFF;
      op_close      <= 1'b0;
      op_extend     <= 1'b0;
      op_replay_on  <= 1'b0;
      extend_slot   <= '0;
      end_idx       <= '0;
      end_recovered <= 1'b0;
    end else begin
      now_cycle <= now_cycle + 1'b1;
      if (push && push_reserved) begin
        op_sent <= op_sent + 1'b1;
      end

      unique case (state)
        STATE_IDLE: begin
          op_sent <= '0;
          op_step <= '0;
          if (rewind_start) begin
            rewind_idx <= record_index(hole.channel, current_slot);
            rewind_seq <= hole.lo;
            if (rewind_open) begin
              state <= STATE_REWIND;
            end
          end
          if (start_outcome) begin
            op_slot <= pair_slot;
            op_outcome <= pair_outcome;
            op_epoch <= pair_epoch;
            op_need <= need_now;
            op_close <= (pair_token.kind == TOKEN_SESSION || pair_outcome != OUTCOME_REUSE);
            op_extend <= 1'b0;
            op_mask <= channel_slots(rec_open, pair_channel);
            op_open <= channel_slots(rec_open, pair_channel);
            op_channel <= pair_channel;
            op_cause   <= (pair_token.kind == TOKEN_SESSION) ? CAUSE_SESSION_RESET :
                ((pair_outcome == OUTCOME_MERGE) ? CAUSE_MERGED :
                CAUSE_NEW_EPOCH);
            state <= STATE_CLOSE_READ;
          end else if (start_replay) begin
            op_mask <= channel_slots(
                rec_open, req.channel
            ) & ~channel_slots(
                rec_done, req.channel
            ) & (channel_slots(
                rec_epoch, req.channel
            ) ^ ~{RECORDS_PER_CHANNEL{chan_epoch[req.channel]}});
            state <= STATE_MATCH_READ;
          end else if (start_recovered) begin
            end_idx       <= done_idx;
            end_recovered <= 1'b1;
            state         <= STATE_END_READ;
          end else if (start_scan) begin
            end_idx       <= scan_idx;
            end_recovered <= 1'b0;
            state         <= STATE_END_READ;
          end
          if (scan_step) begin
            scan_idx <= (32'(scan_idx) == RECORDS - 1) ? '0 : scan_idx + 1'b1;
          end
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

        STATE_DONE: begin
          state <= STATE_IDLE;
        end

        STATE_MATCH_READ: begin
          if (op_mask != '0) begin
            op_record <= lowest(op_mask);
            op_mask[lowest(op_mask)] <= 1'b0;
            state <= STATE_MATCH_LATCH;
          end else begin
            state <= STATE_IDLE;
          end
        end

        STATE_MATCH_LATCH: begin
          state <= STATE_MATCH_COMPARE;
        end

        STATE_MATCH_COMPARE: begin
          state <= STATE_MATCH_DECIDE;
        end

        STATE_MATCH_DECIDE: begin
          if (rsp_valid) begin
            state <= STATE_IDLE;
          end else begin
            state <= STATE_MATCH_READ;
          end
        end

        STATE_END_READ: begin
          if (end_recovered) begin
            state <= STATE_IDLE;
          end else begin
            state <= STATE_END_CONFIG;
          end
        end

        STATE_END_CONFIG: begin
          if (cfg_grant) begin
            state <= STATE_END_CHECK;
          end
        end

        STATE_END_CHECK: begin
          state <= STATE_IDLE;
        end

        STATE_REWIND: begin
          state <= STATE_IDLE;
        end

        default: begin
          state <= STATE_IDLE;
        end
      endcase
    end
  end

  // Operation data
  assign op_req = req;
  assign op_rec = ram_rdata;

  always_ff @(posedge clk) begin
    if (state == STATE_END_READ) begin
      elapsed <= now_cycle - ram_rdata.opened;
    end
    if (state == STATE_MATCH_COMPARE) begin
      match_ge_first      <= !(op_rec.frontier < op_req.first);
      match_lt_stop       <= op_rec.frontier < op_req.stop;
      match_lt_hi         <= op_rec.frontier < op_rec.hi;
      match_stop_below_hi <= op_req.stop < op_rec.hi;
      match_session       <= (op_rec.session == op_req.session);
    end
  end

  assign rewind_in_range = !(rewind_seq < ram_rdata.lo) && (rewind_seq < ram_rdata.frontier);
  assign replay_busy = hfh_pkg::MAX_CHANNELS'(busy_flags);

  always_comb begin
    record_open = '0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      record_open[channel] = |rec_open[RECORDS_PER_CHANNEL*channel+:RECORDS_PER_CHANNEL];
    end
  end

  // EVENT FIFO
  // Outcome and closure events use the slots reserved when their operation started.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved <= '0;
    end else begin
      reserved <= reserved + (start_outcome ? EVENT_COUNT_W'(need_now) : '0) +
          EVENT_COUNT_W'(start_recovered || start_scan) - EVENT_COUNT_W'(push && push_reserved) -
          EVENT_COUNT_W'(release_left) -
          EVENT_COUNT_W'(state == STATE_END_CHECK && !push) +
          EVENT_COUNT_W'(rewind_start && rewind_open) -
          EVENT_COUNT_W'(state == STATE_REWIND && !rewind_in_range);
    end
  end

  assign held_in = push_event;

  hfh_fifo #(
      .item_t(held_event_t),
      .DEPTH (EVENT_DEPTH)
  ) u_events (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (push),
      .in_ready (event_in_ready),
      .in_item  (held_in),
      .out_valid(event_valid),
      .out_ready(event_ready),
      .out_item (held_out),
      .count    (event_count)
  );

  always_comb begin
    event_beat         = '0;
    event_beat.stamp   = held_out.stamp;
    event_beat.session = held_out.session;
    event_beat.hi      = held_out.hi;
    event_beat.lo      = held_out.lo;
    event_beat.flags   = held_out.flags;
    event_beat.epoch   = held_out.epoch;
    event_beat.channel = 8'(held_out.channel);
    event_beat.kind    = held_out.kind;
  end

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n) push |-> event_in_ready)
  else $error("hfh_gap_engine: event pushed without a slot");
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(event_count) + 32'(reserved) <= EVENT_DEPTH)
  else $error("hfh_gap_engine: event slots overcommitted");
  assert property (@(posedge clk) disable iff (!rst_n) state == STATE_DONE |-> op_sent <= op_need)
  else $error("hfh_gap_engine: outcome sent more events than it reserved");
  assert property (@(posedge clk) disable iff (!rst_n)
      state == STATE_ANNOUNCE && ram_write |-> flag_idx == ram_addr)
  else $error("hfh_gap_engine: announcement flags and record write disagree");
  assert property (@(posedge clk) disable iff (!rst_n) (rec_done & ~rec_open) == '0)
  else $error("hfh_gap_engine: finished record not open");
`endif

endmodule
