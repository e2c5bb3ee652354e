// Message framing of the merged stream, 128 bits a cycle, one context per source.
module hfh_split #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    parameter type mrg_beat_t = hfh_pkg::mrg_beat_t,
    parameter type msg_t = hfh_pkg::msg_t,
    parameter type abort_rpt_t = hfh_pkg::abort_rpt_t
) (
    input logic clk,
    input logic rst_n,

    input  logic      mrg_beat_valid,
    output logic      mrg_beat_ready,
    input  mrg_beat_t mrg_beat,

    output logic msg_valid,
    input  logic msg_ready,
    output msg_t msg,

    output logic       abort_rpt_valid,
    input  logic       abort_rpt_ready,
    output abort_rpt_t abort_rpt,

    output logic deferred_credit,  // one beat credit back to the deferred source

    output logic           replay_done_valid,   // a replay packet framed whole, not reported
    output hfh_pkg::chan_t replay_done_channel,

    // Only the length fields of a template are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input hfh_pkg::template_t templates[CFG.templates]
    /* verilator lint_on UNUSEDSIGNAL */
);

  import hfh_pkg::*;
  import hfh_split_pkg::*;

  localparam int unsigned TMPL_IDX_W = clog2_min1(CFG.templates);
  localparam int unsigned INPUT_DEPTH = 2;
  localparam int unsigned INPUT_COUNT_W = $clog2(INPUT_DEPTH + 1);
  localparam int unsigned HELD_W = 3;
  localparam int unsigned OWED_W = 4;

  // INPUT QUEUE
  logic                           input_ready;
  logic       [INPUT_COUNT_W-1:0] input_count;
  logic                           input_push;
  logic                           input_pop;
  logic                           scan_load;
  logic                           scan_in_valid;
  arrival_t                       arrival;
  arrival_t                       scan_in;
  scan_beat_t                     scan_in_beat;
  tmpl_t                          arrival_template   [SOURCES];
  logic       [   TMPL_IDX_W-1:0] arrival_index;

  // PACKET FIELDS
  logic       [PACKET_SLOT_W-1:0] source_slot        [SOURCES];
  logic       [PACKET_SLOT_W-1:0] arrival_slot;
  logic                           packet_open;
  packet_t                        packet_opened;

  // SCAN STAGE
  lane_scan_t [        LANES-1:0] scan_lanes;
  logic                           scan_valid;
  scanned_t                       scan_next;
  scanned_t                       scan;
  logic                           scan_done;

  // FRAMER AND WINDOWS
  logic                           step_take;
  step_t                          step;
  logic                           report_valid;
  report_t                        report;
  logic                           deferred_take;
  logic                           deferred_done;
  logic                           whole_end;
  packet_t                        packet;
  logic                           emit_room;
  logic       [     SOURCE_W-1:0] read_source;
  logic       [PACKET_SLOT_W-1:0] read_slot;
  logic                           read_valid;
  logic                           report_room;
  logic       [     WINDOW_W-1:0] window;

  // OUTPUT AND REPORTS
  msg_t                           out_in;
  logic                           out_pop;
  seq_t                           report_first_seq;
  count_t                         report_count_field;
  chan_t                          report_channel;
  logic                           report_replay;
  logic                           report_epoch;
  logic                           out_deferred;
  abort_rpt_t                     report_in;
  logic                           report_pop;
  logic                           report_spare_valid;
  abort_rpt_t                     report_spare;

  // DEFERRED CREDIT
  logic       [       HELD_W-1:0] deferred_held;
  logic       [       OWED_W-1:0] deferred_owed;
  logic                           credit_give;

  // Beats are registered before the length scan, because the scan is about a full cycle of logic
  // and the merged stream arrives late in the cycle. The ready is a flop loaded with the room the
  // input queue will have, so it reaches hfh_arb with no logic after the register. It stays low
  // in reset and rises on the first edge after it.
  assign input_push = mrg_beat_valid && mrg_beat_ready;
  assign input_pop  = scan_in_valid && scan_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrg_beat_ready <= 1'b0;
    end else begin
      mrg_beat_ready <= (input_count + INPUT_COUNT_W'(input_push) - INPUT_COUNT_W'(input_pop)) !=
          INPUT_COUNT_W'(INPUT_DEPTH);
    end
  end

  // The length layout of the template and the lane of the length field are looked up as a beat
  // arrives, so that the length scan starts its byte shift straight from the input queue. A
  // template is changed only while no enabled channel uses it, so no beat in flight sees a write.
  function automatic length_layout_t layout_of(input logic little_endian, input field_t msg_len,
                                               input logic [7:0] adjust);
    length_layout_t layout;
    logic [3:0] width;
    width = (msg_len.bytes > 4'd8) ? 4'd8 : msg_len.bytes;
    layout.little_endian = little_endian;
    layout.offset = msg_len.offset;
    layout.width = width;
    layout.value_skip = (width >= 4'd2 && !little_endian) ? 3'(width - 4'd2) : 3'd0;
    layout.shortest = (width == 4'd0) ? 9'd0 : 9'(msg_len.offset) + 9'(width);
    layout.adjust = adjust;
    return layout;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < SOURCES; index++) begin
        arrival_template[index] <= '0;
      end
    end else if (mrg_beat_valid && mrg_beat_ready && mrg_beat.first) begin
      arrival_template[mrg_beat.source] <= mrg_beat.desc.template_id;
    end
  end

  always_comb begin
    arrival.beat.source = mrg_beat.source;
    arrival.beat.first = mrg_beat.first;
    arrival.beat.last = mrg_beat.last;
    arrival.beat.aborted = mrg_beat.aborted;
    arrival.beat.lead = mrg_beat.lead;
    arrival.beat.bytes = mrg_beat.bytes;
    arrival.beat.data = mrg_beat.data;
    arrival.beat.token = mrg_beat.desc.token;
    arrival.beat.token_kind = mrg_beat.desc.token_kind;
    arrival.beat.template_id = mrg_beat.first ? mrg_beat.desc.template_id :
        arrival_template[mrg_beat.source];
    arrival_index = arrival.beat.template_id[TMPL_IDX_W-1:0];
    arrival.beat.skip = mrg_beat.desc.skip;
    arrival.beat.count = mrg_beat.desc.count;
    arrival.beat.slot = arrival_slot;
    arrival.layout = layout_of(
      templates[arrival_index].little_endian,
      templates[arrival_index].msg_len,
      templates[arrival_index].msg_len_adjust
    );
    arrival.value_lane = arrival.layout.offset[LANE_W-1:0] + lane_t'(arrival.layout.value_skip);
  end

  // PACKET FIELDS
  // The fields every message of a packet repeats never enter the input queue. They are written
  // to a register file as the first beat arrives and read beside the stored beats. Each source has
  // four slots, used in turn, because the input queue and the scan register can hold the first
  // beats of three packets of one source while the framer still reads for the oldest.
  assign packet_open = mrg_beat_valid && mrg_beat_ready && mrg_beat.first;
  assign arrival_slot = mrg_beat.first ? source_slot[mrg_beat.source] + 1'b1 :
      source_slot[mrg_beat.source];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < SOURCES; index++) begin
        source_slot[index] <= '0;
      end
    end else if (packet_open) begin
      source_slot[mrg_beat.source] <= arrival_slot;
    end
  end

  always_comb begin
    packet_opened.first_seq    = mrg_beat.desc.first_seq;
    packet_opened.count        = mrg_beat.desc.count;
    packet_opened.channel      = mrg_beat.desc.channel;
    packet_opened.origin       = mrg_beat.desc.origin;
    packet_opened.epoch        = mrg_beat.desc.epoch;
    packet_opened.venue        = mrg_beat.desc.venue;
    packet_opened.key_kind     = mrg_beat.desc.key_kind;
    packet_opened.every_change = mrg_beat.desc.every_change;
    packet_opened.stamp        = mrg_beat.desc.stamp;
  end

  hfh_ram_rf #(
      .DEPTH(1 << (PACKET_SLOT_W + SOURCE_W)),
      .WIDTH($bits(packet_t))
  ) u_packets (
      .write_clk (clk),
      .write     (packet_open),
      .write_addr({arrival_slot, mrg_beat.source}),
      .wdata     (packet_opened),
      .read_clk  (clk),
      .read      (read_valid),
      .read_addr ({read_slot, read_source}),
      .rdata     (packet)
  );

  hfh_fifo #(
      .item_t(arrival_t),
      .DEPTH (INPUT_DEPTH)
  ) u_input (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (input_push),
      .in_ready (input_ready),
      .in_item  (arrival),
      .out_valid(scan_in_valid),
      .out_ready(scan_load),
      .out_item (scan_in),
      .count    (input_count)
  );

  assign scan_in_beat = scan_in.beat;

  // LENGTH SCAN
  hfh_split_scan u_scan (
      .data      (scan_in_beat.data),
      .bytes     (scan_in_beat.bytes),
      .layout    (scan_in.layout),
      .value_lane(scan_in.value_lane),
      .lanes     (scan_lanes)
  );

  // SCAN REGISTER
  always_comb begin
    scan_next.beat   = scan_in_beat;
    scan_next.layout = scan_in.layout;
    scan_next.lanes  = scan_lanes;
  end

  assign scan_load = !scan_valid || scan_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_valid <= 1'b0;
    end else if (scan_load) begin
      scan_valid <= scan_in_valid;
    end
  end

  // Only a queued beat is loaded, so the register never takes the unknown words of an empty queue
  always_ff @(posedge clk) begin
    if (scan_load && scan_in_valid) begin
      scan <= scan_next;
    end
  end

  // FRAMER
  assign out_pop     = msg_valid && msg_ready;
  assign emit_room   = !msg_valid || msg_ready;
  assign report_room = !report_spare_valid && !(abort_rpt_valid && report_valid);

  hfh_split_frame u_frame (
      .clk          (clk),
      .rst_n        (rst_n),
      .scan_valid   (scan_valid),
      .scan         (scan),
      .scan_done    (scan_done),
      .next_valid   (scan_in_valid),
      .next_beat    (scan_in_beat),
      .emit_room    (emit_room),
      .report_room  (report_room),
      .step_take    (step_take),
      .step         (step),
      .report_valid (report_valid),
      .report       (report),
      .deferred_take(deferred_take),
      .deferred_done(deferred_done),
      .whole_end    (whole_end)
  );

  // WINDOW EXTRACTION
  // Stored beats and packet fields are read on the edge a beat enters the scan register, so both
  // are ready when the framer steps it and the message leaves from the same cycle.
  assign read_valid  = scan_load ? scan_in_valid : scan_valid;
  assign read_source = scan_load ? scan_in_beat.source : scan.beat.source;
  assign read_slot   = scan_load ? scan_in_beat.slot : scan.beat.slot;

  hfh_split_pack u_pack (
      .clk         (clk),
      .rst_n       (rst_n),
      .read        (read_valid),
      .read_source (read_source),
      .step_take   (step_take),
      .step        (step.place),
      .window_bytes(step.meta.window_bytes),
      .window      (window)
  );

  // MESSAGE REGISTER
  // A token steps with window_bytes zero, so the extraction already clears its window.
  always_comb begin
    out_in              = '0;
    out_in.token        = step.meta.token;
    out_in.token_kind   = step.meta.token_kind;
    out_in.channel      = packet.channel;
    out_in.template_id  = step.meta.template_id;
    out_in.origin       = packet.origin;
    out_in.epoch        = packet.epoch;
    out_in.venue        = packet.venue;
    out_in.key_kind     = packet.key_kind;
    out_in.every_change = packet.every_change;
    out_in.seq          = packet.first_seq + seq_t'(step.meta.index);
    out_in.stamp        = packet.stamp;
    out_in.window_bytes = step.meta.window_bytes;
    out_in.window       = window;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_valid <= 1'b0;
    end else begin
      msg_valid <= (step_take && step.emit) || (msg_valid && !msg_ready);
    end
  end

  always_ff @(posedge clk) begin
    if (emit_room) begin
      msg          <= out_in;
      out_deferred <= step.deferred;
    end
  end

  // ABORT REPORTS
  // The report takes its sums a cycle after its step, from a copy of the packet fields.
  always_ff @(posedge clk) begin
    report_first_seq   <= packet.first_seq;
    report_count_field <= packet.count;
    report_channel     <= packet.channel;
    report_replay      <= (packet.origin == ORIGIN_REPLAY);
    report_epoch       <= packet.epoch;
  end

  always_comb begin
    report_in.channel       = report_channel;
    report_in.first_missing = report_first_seq + seq_t'(report.delivered);
    report_in.packet_end    = report_first_seq + seq_t'(report_count_field);
    report_in.delivered_any = (report.delivered != '0);
    report_in.malformed     = report.malformed;
    report_in.replay        = report_replay;
    report_in.epoch         = report_epoch;
  end

  // A head and a spare register take the place of a FIFO, so that the report and its valid
  // leave straight from flops.
  assign report_pop = abort_rpt_valid && abort_rpt_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_rpt_valid    <= 1'b0;
      report_spare_valid <= 1'b0;
    end else if (!abort_rpt_valid || report_pop) begin
      abort_rpt_valid    <= report_spare_valid || report_valid;
      report_spare_valid <= 1'b0;
    end else begin
      report_spare_valid <= report_spare_valid || report_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!abort_rpt_valid || report_pop) begin
      abort_rpt <= report_spare_valid ? report_spare : report_in;
    end
    if (report_valid) begin
      report_spare <= report_in;
    end
  end

  // REPLAY ENDS
  // The channel register of the reports also names the packet of a replay end.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_done_valid <= 1'b0;
    end else begin
      replay_done_valid <= whole_end && (packet.origin == ORIGIN_REPLAY);
    end
  end

  assign replay_done_channel = report_channel;

  // DEFERRED CREDIT
  // A beat credit goes back once every deferred message framed so far has been taken.
  assign credit_give = (deferred_owed != '0) && (deferred_held == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deferred_held   <= '0;
      deferred_owed   <= '0;
      deferred_credit <= 1'b0;
    end else begin
      deferred_held   <= deferred_held + HELD_W'(deferred_take) - HELD_W'(out_pop && out_deferred);
      deferred_owed   <= deferred_owed + OWED_W'(deferred_done) - OWED_W'(credit_give);
      deferred_credit <= credit_give;
    end
  end

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n) mrg_beat_ready |-> input_ready)
  else $error("hfh_split: input ready without room in the input queue");
  assert property (@(posedge clk) disable iff (!rst_n)
      mrg_beat_valid && !mrg_beat_ready |=> mrg_beat_valid && $stable(
      mrg_beat
  ))
  else $error("hfh_split: input beat changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n)
      mrg_beat_valid && !mrg_beat.last && !mrg_beat.first |-> mrg_beat.bytes == 5'd16)
  else $error("hfh_split: short beat inside a packet");
  assert property (@(posedge clk) disable iff (!rst_n)
      mrg_beat_valid && !mrg_beat.first |-> mrg_beat.lead == 4'd0)
  else $error("hfh_split: lead on a beat other than the first");
  assert property (@(posedge clk) disable iff (!rst_n)
      mrg_beat_valid && mrg_beat.first && !mrg_beat.last |-> mrg_beat.bytes == 5'd16)
  else $error("hfh_split: short first beat of a longer packet");
  assert property (@(posedge clk) disable iff (!rst_n)
      mrg_beat_valid && mrg_beat.first && mrg_beat.desc.token |-> mrg_beat.last)
  else $error("hfh_split: token longer than one beat");
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_valid && !msg_ready |=> msg_valid && $stable(
      msg
  ))
  else $error("hfh_split: message changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) report_valid |-> !report_spare_valid)
  else $error("hfh_split: report queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_rpt_valid && !abort_rpt_ready |=> abort_rpt_valid && $stable(
      abort_rpt
  ))
  else $error("hfh_split: report changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) deferred_owed <= OWED_W'(8))
  else $error("hfh_split: more deferred beats than credits");
`endif

endmodule
