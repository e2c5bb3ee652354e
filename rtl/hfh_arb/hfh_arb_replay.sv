// Replay source: admitted packets cut into payload-aligned beats from their first message on.
module hfh_arb_replay #(
    parameter type beat_t   = hfh_pkg::pay_beat_t,
    parameter type info_t   = hfh_pkg::pkt_info_t,
    parameter type replay_t = hfh_pkg::replay_desc_t
) (
    input logic clk,
    input logic rst_n,

    input  logic    beat_valid,
    output logic    beat_ready,
    input  beat_t   beat,
    input  replay_t replay_desc,  // with the first beat

    input hfh_pkg::template_t templates[hfh_pkg::MAX_TEMPLATES],

    output logic                   live_valid,
    input  logic                   live_ready,
    output hfh_arb_pkg::src_beat_t live,

    // A packet that ended before its first message byte
    output logic                  end_valid,
    input  logic                  end_ready,
    output hfh_arb_pkg::end_req_t end_req
);

  import hfh_pkg::*;
  import hfh_arb_pkg::*;

  localparam int unsigned WORD_W = 6;  // words counted up to the end of a 255-byte header

  // PACKET STATE
  replay_t                   desc_q;
  logic      [          3:0] start_beat_q;  // first beat holding a message byte
  logic      [          3:0] lead_q;
  logic      [   WORD_W-1:0] word_q;  // stops counting past the header
  logic                      upper_q;  // the next word is the upper half of a beat
  logic                      sent_q;  // the first beat has been cut
  logic      [RX_DATA_W-1:0] low_q;  // lower half of the beat being cut
  logic      [          3:0] low_bytes_q;
  logic                      open_q;  // a packet's words are arriving
  logic                      closing_q;  // its last word was taken, its report check is pending

  // Values of the word taken this cycle
  replay_t                   desc;
  logic      [          3:0] start_beat;
  logic      [          3:0] lead;
  logic      [   WORD_W-1:0] word;
  logic                      upper;
  logic                      sent;
  logic      [          3:0] word_bytes;
  logic                      empty;
  logic      [   WORD_W+3:0] end_pos;
  logic                      dropped;
  logic                      runt;
  logic                      take;
  logic                      emit;
  src_beat_t                 emit_beat;

  // WALKER
  // It follows the messages only to tell whether hfh_split will report the packet.
  logic                      walk_valid;
  logic                      walk_ready;
  info_t                     walk_info;
  logic                      item_valid;
  // Only the fields that locate a malformed message are read
  /* verilator lint_off UNUSEDSIGNAL */
  item_t                     item;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      verdict_valid;
  logic                      verdict_report;
  logic                      verdict_load;
  logic                      verdict_take;
  logic                      verdict_report_q;
  msg_num_t                  keep_end_q;  // message number after the last one hfh_split frames

  // OUTPUT REGISTER
  logic                      out_valid;
  src_beat_t                 out_q;
  logic                      out_free;
  logic                      out_hold;  // the last beat waits for the report check
  logic                      runt_pending;

  always_comb begin
    walk_info         = '0;
    walk_info.channel = replay_desc.channel;
    walk_info.line    = replay_desc.epoch;
    walk_info.stamp   = replay_desc.stamp;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  hfh_arb_walker #(
      .CHANNELS(1),
      .DIRECT  (1'b1),
      .beat_t  (beat_t),
      .info_t  (info_t)
  ) u_walker (
      .clk            (clk),
      .rst_n          (rst_n),
      .beat_valid     (walk_valid),
      .beat_ready     (walk_ready),
      .beat           (beat),
      .info           (walk_info),
      .info_limit     (1'b0),
      .direct_template(replay_desc.template_id),
      .map_write      (1'b0),
      .map_channel    ('0),
      .map_template   ('0),
      .templates      (templates),
      .item_valid     (item_valid),
      .item_ready     (1'b1),
      .item           (item),
      .head_valid     (),
      .head_ready     (1'b1),
      .head           ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // WORD POSITION
  assign desc = beat.first ? replay_desc : desc_q;
  assign start_beat = beat.first ? templates[replay_desc.template_id].header_bytes[7:4] :
      start_beat_q;
  assign lead = beat.first ? templates[replay_desc.template_id].header_bytes[3:0] : lead_q;
  assign word = beat.first ? '0 : word_q;
  assign upper = beat.first ? 1'b0 : upper_q;
  assign sent = beat.first ? 1'b0 : sent_q;

  always_comb begin
    word_bytes = 4'd8;
    for (int lane = 7; lane >= 0; lane--) begin
      if (!beat.keep[lane]) begin
        word_bytes = 4'(lane);
      end
    end
    empty   = !beat.keep[0];
    end_pos = {1'b0, word, 3'b000} + (WORD_W + 4)'(word_bytes);
    dropped = ({1'b0, word[WORD_W-1:1]} < WORD_W'(start_beat));
    // Nothing past the header: no beat is cut and the engine hears of the packet instead
    runt    = beat.last && !sent && (end_pos <= (WORD_W + 4)'({start_beat, lead}));
  end

  // CUT
  // A beat leaves at its upper word or at the packet's last word. An empty last word that
  // would open a beat of its own carries the abort mark on one byte, which hfh_split never
  // frames because the mark stops framing.
  assign take = beat_valid && walk_ready && out_free && !(beat.first && (open_q || closing_q));
  assign beat_ready = take;
  assign walk_valid = beat_valid && out_free && !(beat.first && (open_q || closing_q));

  always_comb begin
    emit_beat                        = '0;
    emit_beat.channel                = desc.channel;
    emit_beat.beat.source            = 3'(DEFERRED_SOURCE);
    emit_beat.beat.first             = !sent;
    emit_beat.beat.last              = beat.last;
    emit_beat.beat.aborted           = beat.last && beat.aborted;
    emit_beat.beat.lead              = sent ? 4'd0 : lead;
    emit_beat.beat.desc.channel      = desc.channel;
    emit_beat.beat.desc.template_id  = desc.template_id;
    emit_beat.beat.desc.origin       = ORIGIN_REPLAY;
    emit_beat.beat.desc.epoch        = desc.epoch;
    emit_beat.beat.desc.first_seq    = desc.first_seq;
    emit_beat.beat.desc.skip         = desc.skip;
    emit_beat.beat.desc.count        = desc.count;
    emit_beat.beat.desc.venue        = desc.venue;
    emit_beat.beat.desc.key_kind     = desc.key_kind;
    emit_beat.beat.desc.every_change = desc.every_change;
    emit_beat.beat.desc.stamp        = desc.stamp;
    emit                             = 1'b0;
    if (take && !dropped && !runt) begin
      if (upper) begin
        emit = 1'b1;
        emit_beat.beat.data = {beat.data, low_q};
        emit_beat.beat.bytes = 5'd8 + 5'(word_bytes);
        if (empty) begin
          emit_beat.beat.bytes = 5'(low_bytes_q);
        end
      end else if (beat.last) begin
        emit = 1'b1;
        emit_beat.beat.data = MRG_DATA_W'(beat.data);
        emit_beat.beat.bytes = empty ? 5'd1 : 5'(word_bytes);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q    <= 1'b0;
      closing_q <= 1'b0;
      sent_q    <= 1'b0;
      word_q    <= '0;
      upper_q   <= 1'b0;
    end else begin
      if (take) begin
        open_q  <= !beat.last;
        sent_q  <= sent || emit;
        upper_q <= !upper;
        if (word != '1) begin
          word_q <= word + 1'b1;
        end
      end
      if (take && beat.last) begin
        closing_q <= 1'b1;
      end else if (verdict_take) begin
        closing_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take && beat.first) begin
      desc_q       <= replay_desc;
      start_beat_q <= start_beat;
      lead_q       <= lead;
    end
    if (take && !upper) begin
      low_q       <= beat.data;
      low_bytes_q <= word_bytes;
    end
  end

  // REPORT CHECK
  // hfh_split frames the skipped and the admitted messages, so it reports the packet when the
  // last word carries the abort mark or one of those messages is malformed.
  always_ff @(posedge clk) begin
    if (take && beat.first) begin
      keep_end_q <= msg_num_t'(replay_desc.skip) + msg_num_t'(replay_desc.count) + 1'b1;
    end
  end

  always_comb begin
    msg_num_t last_byte;
    msg_num_t bad;
    last_byte = (item.bound < item.to) ? item.msg + 1'b1 : item.msg;
    bad = last_byte + msg_num_t'(item.bad_next);
    verdict_load = item_valid && item.last;
    verdict_report = item.aborted || (item.malformed && bad != '0 && bad < keep_end_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_valid <= 1'b0;
    end else if (verdict_load) begin
      verdict_valid <= 1'b1;
    end else if (verdict_take) begin
      verdict_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (verdict_load) begin
      verdict_report_q <= verdict_report;
    end
  end

  // OUTPUT REGISTER
  assign out_hold = out_valid && out_q.beat.last && !verdict_valid;
  assign out_free = !out_valid || (live_ready && !out_hold);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (out_free) begin
      out_valid <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (out_free && emit) begin
      out_q <= emit_beat;
    end
  end

  assign live_valid = out_valid && !out_hold;
  always_comb begin
    live          = out_q;
    live.reported = out_q.beat.last && verdict_report_q;
  end

  // END REQUEST

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      runt_pending <= 1'b0;
    end else if (take && runt) begin
      runt_pending <= 1'b1;
    end else if (verdict_take) begin
      runt_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take && runt) begin
      end_req           <= '0;
      end_req.kind      <= END_ABORT;
      end_req.channel   <= desc.channel;
      end_req.lo        <= desc.first_seq;
      end_req.hi        <= desc.first_seq + seq_t'(desc.count);
      end_req.malformed <= !beat.aborted;
    end
  end

  assign end_valid = runt_pending && verdict_valid;
  assign verdict_take = (end_valid && end_ready) || (live_valid && live_ready && out_q.beat.last);

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n)
                   live_valid && !live_ready |=> live_valid && $stable(
      live
  ))
  else $error("hfh_arb_replay: beat changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && beat.last && !beat.keep[0] |->
                   beat.aborted)
  else $error("hfh_arb_replay: empty word without the abort mark");
  assert property (@(posedge clk) disable iff (!rst_n) verdict_load |-> !verdict_valid)
  else $error("hfh_arb_replay: report check of two packets at once");
  assert property (@(posedge clk) disable iff (!rst_n) end_valid && !end_ready |=> end_valid)
  else $error("hfh_arb_replay: end request dropped");
`endif

endmodule
