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

    // Only the length fields of a template are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input hfh_pkg::template_t templates[CFG.templates]
    /* verilator lint_on UNUSEDSIGNAL */
);

  import hfh_pkg::*;
  import hfh_split_pkg::*;

  localparam int unsigned TMPL_IDX_W = clog2_min1(CFG.templates);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned REPORT_DEPTH = 2;
  localparam int unsigned REPORT_COUNT_W = $clog2(REPORT_DEPTH + 1);
  localparam int unsigned HELD_W = 3;
  localparam int unsigned OWED_W = 4;

  typedef struct packed {
    msg_t message;
    logic deferred;
  } out_item_t;

  // INPUT QUEUE
  logic                                    alive;
  logic                                    input_ready;
  logic                                    scan_load;
  logic                                    scan_in_valid;
  hfh_pkg::mrg_beat_t                      scan_in_beat;

  // SCAN STAGE
  tmpl_t                                   source_template [      SOURCES];
  tmpl_t                                   scan_template;
  length_layout_t                          layouts         [CFG.templates];
  length_layout_t                          scan_layout;
  lane_scan_t         [         LANES-1:0] scan_lanes;
  logic                                    scan_valid;
  scanned_t                                scan_next;
  scanned_t                                scan;
  logic                                    scan_done;

  // FRAMER AND WINDOWS
  logic                                    step_valid;
  step_t                                   step;
  logic                                    report_valid;
  report_t                                 report;
  logic                                    deferred_take;
  logic                                    deferred_done;
  logic                                    emit_room;
  logic                                    report_room;
  logic               [      WINDOW_W-1:0] window;

  // QUEUES
  out_item_t                               out_in;
  out_item_t                               out_head;
  logic                                    out_in_ready;
  logic               [   OUT_COUNT_W-1:0] out_count;
  abort_rpt_t                              report_in;
  logic                                    report_in_ready;
  logic               [REPORT_COUNT_W-1:0] report_count;

  // DEFERRED CREDIT
  logic               [        HELD_W-1:0] deferred_held;
  logic               [        OWED_W-1:0] deferred_owed;
  logic                                    credit_give;

  // The input stays closed for the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive <= 1'b0;
    end else begin
      alive <= 1'b1;
    end
  end

  // Beats are registered before the length scan, because the scan is about a full cycle of logic
  // and the merged stream arrives late in the cycle.
  assign mrg_beat_ready = alive && input_ready;

  // The occupancy output is not needed because the ready output covers it
  /* verilator lint_off PINCONNECTEMPTY */
  hfh_fifo #(
      .item_t(hfh_pkg::mrg_beat_t),
      .DEPTH (2)
  ) u_input (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (mrg_beat_valid && alive),
      .in_ready (input_ready),
      .in_item  (hfh_pkg::mrg_beat_t'(mrg_beat)),
      .out_valid(scan_in_valid),
      .out_ready(scan_load),
      .out_item (scan_in_beat),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // LENGTH SCAN
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < SOURCES; index++) begin
        source_template[index] <= '0;
      end
    end else if (scan_load && scan_in_valid && scan_in_beat.first) begin
      source_template[scan_in_beat.source] <= scan_in_beat.desc.template_id;
    end
  end

  assign scan_template = scan_in_beat.first ? scan_in_beat.desc.template_id :
      source_template[scan_in_beat.source];
  assign scan_layout = layouts[scan_template[TMPL_IDX_W-1:0]];

  // Layouts are registered copies of the template registers, so that a template write takes
  // effect one cycle later and the template decode stays off the length scan path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < CFG.templates; index++) begin
        layouts[index] <= '0;
      end
    end else begin
      for (int index = 0; index < CFG.templates; index++) begin
        logic [3:0] width;
        width = (templates[index].msg_len.bytes > 4'd8) ? 4'd8 : templates[index].msg_len.bytes;
        layouts[index].little_endian <= templates[index].little_endian;
        layouts[index].offset <= templates[index].msg_len.offset;
        layouts[index].width <= width;
        layouts[index].value_skip <= (width >= 4'd2 && !templates[index].little_endian) ?
            3'(width - 4'd2) : 3'd0;
        layouts[index].shortest <= (width == 4'd0) ? 9'd0 :
            9'(templates[index].msg_len.offset) + 9'(width);
        layouts[index].adjust <= templates[index].msg_len_adjust;
      end
    end
  end

  hfh_split_scan u_scan (
      .data  (scan_in_beat.data),
      .bytes (scan_in_beat.bytes),
      .layout(scan_layout),
      .lanes (scan_lanes)
  );

  // SCAN QUEUE
  // Scan results wait in a two-entry queue rather than one register, so that the framer's
  // scan_done only moves the queue pointers and does not fan out to every scan flop as a load
  // enable. The queue has the latency of the register it replaces.
  always_comb begin
    scan_next.beat  = scan_in_beat;
    scan_next.lanes = scan_lanes;
  end

  // The occupancy output is not needed because the ready output covers it
  /* verilator lint_off PINCONNECTEMPTY */
  hfh_fifo #(
      .item_t(scanned_t),
      .DEPTH (2)
  ) u_scan_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (scan_in_valid),
      .in_ready (scan_load),
      .in_item  (scan_next),
      .out_valid(scan_valid),
      .out_ready(scan_done),
      .out_item (scan),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // FRAMER
  assign emit_room   = (32'(out_count) + 32'(step_valid && step.emit)) < OUT_DEPTH;
  assign report_room = (32'(report_count) + 32'(report_valid)) < REPORT_DEPTH;

  hfh_split_frame #(
      .CFG(CFG)
  ) u_frame (
      .clk          (clk),
      .rst_n        (rst_n),
      .scan_valid   (scan_valid),
      .scan         (scan),
      .scan_done    (scan_done),
      .layouts      (layouts),
      .emit_room    (emit_room),
      .report_room  (report_room),
      .step_valid   (step_valid),
      .step         (step),
      .report_valid (report_valid),
      .report       (report),
      .deferred_take(deferred_take),
      .deferred_done(deferred_done)
  );

  // WINDOW ASSEMBLY
  hfh_split_pack u_pack (
      .clk       (clk),
      .step_valid(step_valid),
      .step      (step.place),
      .window    (window)
  );

  // MESSAGE QUEUE
  always_comb begin
    out_in                      = '0;
    out_in.deferred             = step.deferred;
    out_in.message.token        = step.meta.token;
    out_in.message.token_kind   = step.meta.token_kind;
    out_in.message.channel      = step.meta.channel;
    out_in.message.template_id  = step.meta.template_id;
    out_in.message.origin       = step.meta.origin;
    out_in.message.epoch        = step.meta.epoch;
    out_in.message.venue        = step.meta.venue;
    out_in.message.key_kind     = step.meta.key_kind;
    out_in.message.every_change = step.meta.every_change;
    out_in.message.seq          = step.meta.seq;
    out_in.message.stamp        = step.meta.stamp;
    out_in.message.window_bytes = step.meta.window_bytes;
    out_in.message.window       = step.meta.token ? '0 : window;
  end

  hfh_fifo #(
      .item_t(out_item_t),
      .DEPTH (OUT_DEPTH)
  ) u_out_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (step_valid && step.emit),
      .in_ready (out_in_ready),
      .in_item  (out_in),
      .out_valid(msg_valid),
      .out_ready(msg_ready),
      .out_item (out_head),
      .count    (out_count)
  );

  assign msg = out_head.message;

  // ABORT REPORTS
  always_comb begin
    report_in.channel       = report.channel;
    report_in.first_missing = report.first_missing;
    report_in.packet_end    = report.first_missing + seq_t'(report.left);
    report_in.delivered_any = report.delivered_any;
    report_in.malformed     = report.malformed;
  end

  hfh_fifo #(
      .item_t(abort_rpt_t),
      .DEPTH (REPORT_DEPTH)
  ) u_report_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (report_valid),
      .in_ready (report_in_ready),
      .in_item  (report_in),
      .out_valid(abort_rpt_valid),
      .out_ready(abort_rpt_ready),
      .out_item (abort_rpt),
      .count    (report_count)
  );

  // DEFERRED CREDIT
  // A beat credit goes back once every deferred message framed so far has been taken.
  assign credit_give = (deferred_owed != '0) && (deferred_held == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deferred_held   <= '0;
      deferred_owed   <= '0;
      deferred_credit <= 1'b0;
    end else begin
      deferred_held <= deferred_held + HELD_W'(deferred_take) -
          HELD_W'(msg_valid && msg_ready && out_head.deferred);
      deferred_owed <= deferred_owed + OWED_W'(deferred_done) - OWED_W'(credit_give);
      deferred_credit <= credit_give;
    end
  end

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n)
      mrg_beat_valid && !mrg_beat_ready |=> mrg_beat_valid && $stable(
      mrg_beat
  ))
  else $error("hfh_split: input beat changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n)
      mrg_beat_valid && !mrg_beat.last && !mrg_beat.first |-> mrg_beat.bytes == 5'd16)
  else $error("hfh_split: short beat inside a packet");
  assert property (@(posedge clk) disable iff (!rst_n)
      mrg_beat_valid && mrg_beat.first && !mrg_beat.last |-> mrg_beat.bytes == 5'd16)
  else $error("hfh_split: short first beat of a longer packet");
  assert property (@(posedge clk) disable iff (!rst_n)
      mrg_beat_valid && mrg_beat.first && mrg_beat.desc.token |-> mrg_beat.last)
  else $error("hfh_split: token longer than one beat");
  assert property (@(posedge clk) disable iff (!rst_n) step_valid && step.emit |-> out_in_ready)
  else $error("hfh_split: message queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) report_valid |-> report_in_ready)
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
