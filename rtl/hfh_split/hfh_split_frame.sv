// Per-source framing contexts, one message boundary per cycle.
module hfh_split_frame (
    input logic clk,
    input logic rst_n,

    input  logic                    scan_valid,
    input  hfh_split_pkg::scanned_t scan,
    output logic                    scan_done,

    // Beat that enters the scan register when it loads, of which only the descriptor is read
    input logic                      next_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input hfh_split_pkg::scan_beat_t next_beat,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic emit_room,
    input logic report_room,

    output logic                   step_take,
    output hfh_split_pkg::step_t   step,
    output logic                   report_valid,
    output hfh_split_pkg::report_t report,
    output logic                   deferred_take,  // an emitting deferred step was taken
    output logic                   deferred_done,  // a deferred beat left the framer
    output logic                   whole_end       // a packet's last beat framed with no report
);

  import hfh_pkg::*;
  import hfh_split_pkg::*;

  typedef enum logic [2:0] {
    PHASE_IDLE  = 3'd0,
    PHASE_START = 3'd1,  // next message starts at the current lane
    PHASE_BODY  = 3'd2,  // length known, rest bytes to come
    PHASE_FIELD = 3'd3,  // length field not complete yet
    PHASE_CALC  = 3'd4,  // length field captured, rest to compute
    PHASE_SKIP  = 3'd5,  // malformed, dropping to the last beat
    PHASE_DRAIN = 3'd6   // every counted message framed, the rest is ignored
  } phase_e;

  // Context fields that decide the step or steer the extraction, kept in flops
  typedef struct packed {
    phase_e      phase;
    logic        skipping;      // skip is not zero
    count_t      left;
    total_t      rest;
    window_pos_t window_bytes;
    lane_t       start;         // first lane of the message
    slot_t       slot;          // beat of the message the next step stores
  } steer_t;

  // The other context fields, kept in a register file
  typedef struct packed {
    count_t      delivered;
    count_t      skip;         // messages still to frame and drop
    got_t        got;
    field_pos_t  field_pos;
    logic [63:0] carry;        // upper half of the previous beat
    length_t     field_value;
  } detail_t;

  typedef struct packed {
    steer_t  steer;
    detail_t detail;
  } context_t;

  steer_t steers[PACKET_SOURCES];
  steer_t current_steer;  // of the beat in the scan register
  detail_t detail_read;
  detail_t detail_kept;
  logic detail_stored;  // the beat's details come from the register file
  context_t current;
  steer_t loaded_steer;
  detail_t loaded_detail;
  steer_t waiting;  // stored context of the next beat's source
  logic bypass;
  logic load;
  lane_t start_lane;  // where the next step of the beat starts
  lane_t extract_start;  // start lane and slot of a message that ends in the next step
  slot_t extract_slot;

  // STEP DECISION
  context_t updated;
  length_layout_t layout;
  logic is_token;
  logic is_last;
  logic is_abort;
  beat_pos_t beat_bytes;
  logic [SOURCE_W-1:0] source;
  logic need_report;
  logic fault;
  logic done;
  logic ends;
  logic skipping;
  logic take;
  lane_t next_lane;
  step_t step_next;
  report_t report_next;

  function automatic slot_t next_slot(input slot_t slot);
    return (slot == slot_t'(SLOTS)) ? slot : slot + 1'b1;
  endfunction

  // Bytes after this beat of a message that starts at a lane
  function automatic total_t rest_after(input length_t total, input lane_t start);
    return total_t'(total) + total_t'(start) - total_t'(LANES);
  endfunction

  function automatic window_pos_t window_of(input length_t total);
    return (total >= length_t'(WINDOW_BYTES)) ? window_pos_t'(WINDOW_BYTES) :
        total[WINDOW_POS_W-1:0];
  endfunction

  function automatic got_t got_add(input got_t got, input beat_pos_t bytes);
    logic [GOT_W:0] sum;
    sum = {1'b0, got} + (GOT_W + 1)'(bytes);
    return sum[GOT_W] ? '1 : sum[GOT_W-1:0];
  endfunction

  // Byte at a signed lane, where lanes -8 to -1 are the upper half of the previous beat
  function automatic logic [7:0] field_byte(input logic [MRG_DATA_W-1:0] data,
                                            input logic [63:0] carry, input field_pos_t position);
    // Arms that leave the function by return are not counted by Verilator 5.052.
    // verilator coverage_off
    if (position[FIELD_POS_W-1]) begin
      return carry[8*position[2:0]+:8];
    end
    // verilator coverage_on
    return data[8*position[LANE_W-1:0]+:8];
  endfunction

  always_comb begin
    lane_scan_t       at_lane;
    // The end lane of the message after the one that ends is not used
    /* verilator lint_off UNUSEDSIGNAL */
    lane_scan_t       next_scan;
    /* verilator lint_on UNUSEDSIGNAL */
    length_t          open_total;
    logic             open_field_in;
    lane_t            open_lane;
    logic             opens;
    logic             continues;
    beat_pos_t        end_pos;
    length_t          length;
    logic       [7:0] first_byte;
    logic       [7:0] second_byte;
    field_pos_t       field_last;
    field_pos_t       value_pos;

    source                     = scan.beat.source;
    is_token                   = scan.beat.first && scan.beat.token;
    is_last                    = scan.beat.last;
    is_abort                   = scan.beat.last && scan.beat.aborted;
    beat_bytes                 = scan.beat.bytes;

    layout                     = scan.layout;

    updated                    = current;
    next_lane                  = start_lane;
    need_report                = 1'b0;
    fault                      = 1'b0;
    done                       = 1'b0;
    ends                       = 1'b0;
    opens                      = 1'b0;
    continues                  = 1'b0;
    skipping                   = current.steer.skipping;
    at_lane                    = scan.lanes[start_lane];
    end_pos                    = '0;
    next_scan                  = '0;
    open_lane                  = '0;
    open_total                 = '0;
    open_field_in              = 1'b0;
    length                     = '0;
    first_byte                 = '0;
    second_byte                = '0;
    field_last                 = '0;
    value_pos                  = '0;

    step_next                  = '0;
    step_next.place.source     = source;
    step_next.place.data       = scan.beat.data;
    step_next.deferred         = (source == SOURCE_W'(DEFERRED_SOURCE));
    step_next.meta.template_id = scan.beat.template_id;
    step_next.meta.index       = current.detail.delivered;

    if (is_token) begin
      // TOKEN
      done                      = 1'b1;
      step_next.emit            = 1'b1;
      step_next.meta.token      = 1'b1;
      step_next.meta.token_kind = scan.beat.token_kind;
      step_next.meta.index      = '0;
    end else if (is_abort) begin
      // ABORT MARK
      // The marked beat is never framed, so a message ending in it is not delivered.
      done = 1'b1;
    end else begin
      unique case (current.steer.phase)
        PHASE_START: begin
          if (current.steer.left == '0) begin
            updated.steer.phase = PHASE_DRAIN;
            done                = 1'b1;
          end else if (at_lane.bad) begin
            fault = 1'b1;
          end else if (at_lane.field_in && at_lane.ends) begin
            ends    = 1'b1;
            end_pos = at_lane.end_pos;
          end else if (is_last) begin
            fault = 1'b1;
          end else begin
            opens = 1'b1;
          end
        end

        PHASE_BODY: begin
          if (current.steer.rest <= total_t'(beat_bytes)) begin
            ends    = 1'b1;
            end_pos = current.steer.rest[BEAT_POS_W-1:0];
          end else if (is_last) begin
            fault = 1'b1;
          end else begin
            continues          = 1'b1;
            updated.steer.rest = current.steer.rest - total_t'(LANES);
          end
        end

        PHASE_FIELD: begin
          field_last = current.detail.field_pos + field_pos_t'(layout.width);
          if (field_last <= field_pos_t'(beat_bytes)) begin
            // Capture now, so the next cycle only adds
            value_pos   = current.detail.field_pos + field_pos_t'(layout.value_skip);
            first_byte  = field_byte(scan.beat.data, current.detail.carry, value_pos);
            second_byte = field_byte(scan.beat.data, current.detail.carry, value_pos + 1'b1);
            if (layout.width == 4'd1) begin
              updated.detail.field_value = {8'h00, first_byte};
            end else if (layout.little_endian) begin
              updated.detail.field_value = {second_byte, first_byte};
            end else begin
              updated.detail.field_value = {first_byte, second_byte};
            end
            updated.steer.phase = PHASE_CALC;
          end else if (is_last) begin
            fault = 1'b1;
          end else begin
            continues = 1'b1;
          end
        end

        PHASE_CALC: begin
          length = current.detail.field_value + length_t'(layout.adjust);
          if (length == '0 || TOTAL_W'(length) < TOTAL_W'(layout.shortest)) begin
            fault = 1'b1;
          end else begin
            updated.steer.phase = PHASE_BODY;
            updated.steer.rest = total_t'(length) - total_t'(current.detail.got);
            updated.steer.window_bytes = window_of(length);
          end
        end

        PHASE_SKIP, PHASE_DRAIN: begin
          done = 1'b1;
        end

        default: begin
          done = 1'b1;
        end
      endcase

      // MESSAGE END
      // Skipped messages are framed like the others, so a malformed one still ends the packet.
      next_scan     = scan.lanes[end_pos[LANE_W-1:0]];
      open_lane     = ends ? end_pos[LANE_W-1:0] : start_lane;
      open_total    = ends ? next_scan.total : at_lane.total;
      open_field_in = ends ? next_scan.field_in : at_lane.field_in;
      if (ends && skipping) begin
        updated.detail.skip = current.detail.skip - 1'b1;
      end else if (ends) begin
        step_next.emit           = 1'b1;
        updated.detail.delivered = current.detail.delivered + 1'b1;
        updated.steer.left       = current.steer.left - 1'b1;
      end
      if (ends) begin
        if (end_pos == beat_bytes) begin
          done                = 1'b1;
          updated.steer.phase = (updated.steer.left == '0) ? PHASE_DRAIN : PHASE_START;
          next_lane           = '0;
          if (is_last && updated.steer.left != '0) begin
            fault = 1'b1;
          end
        end else if (updated.steer.left == '0) begin
          done                = 1'b1;
          updated.steer.phase = PHASE_DRAIN;
        end else if (!is_last && !next_scan.bad && !(next_scan.field_in && next_scan.ends)) begin
          // The next message takes the rest of the beat in this step when it cannot end here
          opens = 1'b1;
        end else begin
          updated.steer.phase = PHASE_START;
          next_lane           = end_pos[LANE_W-1:0];
        end
      end

      // MESSAGE OPENED OR CONTINUED
      // Every stored beat refreshes the carry, so a length field crossing the edge finds it.
      if (opens || continues) begin
        done                       = 1'b1;
        step_next.place.store      = 1'b1;
        step_next.place.store_slot = opens ? '0 : current.steer.slot;
        updated.steer.slot         = opens ? slot_t'(1) : next_slot(current.steer.slot);
        updated.detail.carry       = scan.beat.data[MRG_DATA_W-1-:64];
        if (opens) begin
          updated.steer.start = open_lane;
          updated.detail.got = got_t'(LANES) - got_t'(open_lane);
          updated.detail.field_pos = field_pos_t'(open_lane) + field_pos_t'(layout.offset) -
              field_pos_t'(LANES);
          if (open_field_in) begin
            updated.steer.phase        = PHASE_BODY;
            updated.steer.rest         = rest_after(open_total, open_lane);
            updated.steer.window_bytes = window_of(open_total);
          end else begin
            updated.steer.phase = PHASE_FIELD;
          end
        end else begin
          updated.detail.got       = got_add(current.detail.got, beat_pos_t'(LANES));
          updated.detail.field_pos = current.detail.field_pos - field_pos_t'(LANES);
        end
      end

      // MALFORMED PACKET
      if (fault) begin
        done                = 1'b1;
        updated.steer.phase = PHASE_SKIP;
      end
    end

    // EXTRACTION
    // A message ends only in a start or body step, so the extraction is steered from registers
    // loaded with the context and does not wait for the step decision.
    step_next.place.start    = extract_start;
    step_next.place.end_slot = extract_slot;
    if (current.steer.phase == PHASE_START) begin
      step_next.meta.window_bytes = window_of(at_lane.total);
    end else begin
      step_next.meta.window_bytes = current.steer.window_bytes;
    end
    if (is_token) begin
      step_next.meta.window_bytes = '0;
    end

    // PACKET END
    if (done && is_last && !is_token) begin
      next_lane           = '0;
      need_report         = is_abort || fault || (current.steer.phase == PHASE_SKIP);
      updated.steer.phase = PHASE_IDLE;
    end
    updated.steer.skipping = (updated.detail.skip != '0);
    report_next.delivered = updated.detail.delivered;
    report_next.malformed = !is_abort || (current.steer.phase == PHASE_SKIP);

    take = scan_valid && (!step_next.emit || emit_room) && (!need_report || report_room);
  end

  assign scan_done     = take && done;
  assign load          = !scan_valid || scan_done;
  assign step_take     = take;
  assign step          = step_next;
  assign deferred_take = take && step_next.emit && step_next.deferred;
  assign deferred_done = scan_done && step_next.deferred;
  assign whole_end     = scan_done && is_last && !is_token && !need_report;

  // CONTEXT OF THE NEXT BEAT
  // The context is read as its beat enters the scan register, so the step starts from flops and
  // the register file output. The source stepped in this cycle is bypassed, because its register
  // file write lands on the same edge as the read. A first beat opens the context in place.
  // Details are loaded only from a bypass or a first beat, and are zero otherwise, because the
  // register file supplies them then and a step that was not taken has unknown details.
  assign bypass        = take && !is_token && next_beat.source == source;

  always_comb begin
    waiting = '0;
    if (32'(next_beat.source) < PACKET_SOURCES) begin
      waiting = steers[next_beat.source];
    end
    if (bypass) begin
      waiting = updated.steer;
    end
    loaded_steer  = waiting;
    loaded_detail = '0;
    if (bypass) begin
      loaded_detail = updated.detail;
    end
    if (next_beat.first) begin
      loaded_steer          = '0;
      loaded_steer.phase    = PHASE_START;
      loaded_steer.skipping = (next_beat.skip != '0);
      loaded_steer.left     = next_beat.count;
      loaded_detail         = '0;
      loaded_detail.skip    = next_beat.skip;
    end
  end

  hfh_ram_rf #(
      .DEPTH(PACKET_SOURCES),
      .WIDTH($bits(detail_t))
  ) u_details (
      .write_clk (clk),
      .write     (take && !is_token),
      .write_addr(source),
      .wdata     (updated.detail),
      .read_clk  (clk),
      .read      (next_valid),
      .read_addr (next_beat.source),
      .rdata     (detail_read)
  );

  always_comb begin
    current.steer  = current_steer;
    current.detail = detail_stored ? detail_read : detail_kept;
  end

  // CONTEXTS
  // The context registers load only a beat that is present, so that they never take the unknown
  // words of an empty input queue.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < PACKET_SOURCES; index++) begin
        steers[index] <= '0;
      end
      current_steer <= '0;
      detail_stored <= 1'b0;
      start_lane    <= '0;
      extract_start <= '0;
      extract_slot  <= '0;
    end else begin
      if (take && !is_token) begin
        steers[source] <= updated.steer;
      end
      if (load) begin
        if (next_valid) begin
          current_steer <= loaded_steer;
        end
        detail_stored <= next_valid && !next_beat.first && !bypass;
      end else begin
        if (take) begin
          current_steer <= updated.steer;
        end
        detail_stored <= 1'b0;
      end
      // Only a first beat has a lead
      if (load) begin
        if (next_valid) begin
          start_lane <= next_beat.lead;
          extract_start <= (loaded_steer.phase == PHASE_START) ? next_beat.lead : loaded_steer.start;
          extract_slot <= (loaded_steer.phase == PHASE_START) ? '0 : loaded_steer.slot;
        end
      end else if (take) begin
        start_lane    <= next_lane;
        extract_start <= (updated.steer.phase == PHASE_START) ? next_lane : updated.steer.start;
        extract_slot  <= (updated.steer.phase == PHASE_START) ? '0 : updated.steer.slot;
      end
    end
  end

  // A beat that waits keeps the details it read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      detail_kept <= '0;
    end else if (load) begin
      if (next_valid) begin
        detail_kept <= loaded_detail;
      end
    end else if (take) begin
      detail_kept <= updated.detail;
    end else begin
      detail_kept <= current.detail;
    end
  end

  // REPORT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_valid <= 1'b0;
    end else begin
      report_valid <= take && need_report;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      report <= report_next;
    end
  end

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n) scan_valid |-> source < SOURCE_W'(SOURCES))
  else $error("hfh_split_frame: source out of range");
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_valid && !is_token |-> 32'(source) < PACKET_SOURCES)
  else $error("hfh_split_frame: packet beat from the token queue");
  assert property (@(posedge clk) disable iff (!rst_n)
      load && next_valid && next_beat.first && !next_beat.token |-> waiting.phase == PHASE_IDLE)
  else
    $error(
        "hfh_split_frame: first beat while the source has a packet open (source %0d phase %0d)",
        next_beat.source,
        waiting.phase
    );
  assert property (@(posedge clk) disable iff (!rst_n)
      load && next_valid && !next_beat.first |-> waiting.phase != PHASE_IDLE)
  else $error("hfh_split_frame: beat outside a packet");
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_valid && !done |-> !is_abort && !is_token)
  else $error("hfh_split_frame: marked beat held");
  assert property (@(posedge clk) disable iff (!rst_n) take && step_next.emit |-> emit_room)
  else $error("hfh_split_frame: emit without room in the message register");
`endif

endmodule
