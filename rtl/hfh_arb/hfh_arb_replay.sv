// Replay source: admitted replay packets paired into payload-aligned beats for the merge.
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

    // Only the header length of a template is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input hfh_pkg::template_t templates[hfh_pkg::MAX_TEMPLATES],
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                   live_valid,
    input  logic                   live_ready,
    output hfh_arb_pkg::src_beat_t live
);

  import hfh_pkg::*;
  import hfh_arb_pkg::*;

  localparam int unsigned WORD_IDX_W = 6;
  localparam int unsigned BEAT_IDX_W = WORD_IDX_W - 1;

  typedef logic [WORD_IDX_W-1:0] word_idx_t;
  typedef logic [BEAT_IDX_W-1:0] beat_idx_t;

  typedef struct packed {
    logic [RX_DATA_W-1:0] data;
    logic [3:0]           bytes;    // valid bytes from lane 0
    logic                 last;
    logic                 aborted;
  } word_t;

  // SKID
  logic                      ready_q;
  logic                      push;
  logic                      pop;
  word_t                     in_word;
  word_t                     word_q;
  word_t                     spare_q;
  logic                      word_valid;
  logic                      spare_valid;
  logic                      load_word;
  logic                      word_valid_next;
  logic                      spare_valid_next;
  logic                      expect_first;  // the next word taken opens a packet
  logic                      expect_first_next;
  logic                      busy;  // a packet holds the descriptor register
  logic                      busy_next;

  // PACKET
  replay_t                   desc_q;
  logic      [          3:0] kept_beat_q;  // first beat that holds a byte past the packet header
  logic      [          3:0] lead_q;
  word_idx_t                 word_idx_q;
  logic                      sent;
  logic                      odd;
  beat_idx_t                 beat_idx;
  logic                      emits;
  logic                      last_pop;
  logic      [RX_DATA_W-1:0] low_q;  // even word of the beat being paired
  logic      [          4:0] end_pos;
  logic      [          3:0] lead_here;
  logic                      kept;
  logic      [          3:0] beat_lead;
  logic                      beat_aborted;

  // SKID
  // Ready is a register, with a second entry for the word that arrives in the cycle after the
  // first one fills. A packet's descriptor is held in one register, so the next packet waits
  // outside until the last word of this one has left.
  assign beat_ready = ready_q;
  assign push       = beat_valid && ready_q;

  always_comb begin
    in_word         = '0;
    in_word.data    = beat.data;
    in_word.bytes   = 4'd8;
    in_word.last    = beat.last;
    in_word.aborted = beat.aborted;
    for (int lane = RX_KEEP_W - 1; lane >= 0; lane--) begin
      if (!beat.keep[lane]) begin
        in_word.bytes = 4'(lane);
      end
    end
  end

  assign load_word         = !word_valid || pop;
  assign word_valid_next   = load_word ? (spare_valid || push) : 1'b1;
  assign spare_valid_next  = load_word ? (spare_valid && push) : (spare_valid || push);
  assign expect_first_next = push ? beat.last : expect_first;
  assign busy_next         = (push && beat.first) || (busy && !last_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q      <= 1'b0;
      word_valid   <= 1'b0;
      spare_valid  <= 1'b0;
      expect_first <= 1'b1;
      busy         <= 1'b0;
    end else begin
      ready_q      <= !spare_valid_next && !(expect_first_next && busy_next);
      word_valid   <= word_valid_next;
      spare_valid  <= spare_valid_next;
      expect_first <= expect_first_next;
      busy         <= busy_next;
    end
  end

  always_ff @(posedge clk) begin
    if (load_word) begin
      word_q <= spare_valid ? spare_q : in_word;
    end
    if (push && !(load_word && !spare_valid)) begin
      spare_q <= in_word;
    end
    if (push && beat.first) begin
      desc_q      <= replay_desc;
      kept_beat_q <= templates[replay_desc.template_id].header_bytes[7:4];
      lead_q      <= templates[replay_desc.template_id].header_bytes[3:0];
    end
  end

  // PAIRING
  // A word that closes a beat leaves with it, and every other word is consumed at once
  assign odd      = word_idx_q[0];
  assign beat_idx = word_idx_q[WORD_IDX_W-1:1];
  assign emits    = word_q.last || (odd && beat_idx >= beat_idx_t'(kept_beat_q));
  assign pop      = word_valid && (!emits || live_ready);
  assign last_pop = pop && word_q.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_idx_q <= '0;
      sent       <= 1'b0;
    end else if (pop) begin
      // Past the header the index steps between the last two values, which keeps the parity
      if (word_q.last) begin
        word_idx_q <= '0;
      end else begin
        word_idx_q <= (word_idx_q == '1) ? word_idx_q - 1'b1 : word_idx_q + 1'b1;
      end
      sent <= (sent || emits) && !word_q.last;
    end
  end

  always_ff @(posedge clk) begin
    if (pop && !odd) begin
      low_q <= word_q.data;
    end
  end

  // BEAT
  // Payload byte j sits at byte j mod 16 of its beat. A packet that ends before its first kept
  // byte sends one beat with no byte past its lead, or with one byte that carries the abort mark,
  // so that hfh_split reports it.
  assign end_pos      = odd ? 5'd8 + 5'(word_q.bytes) : 5'(word_q.bytes);
  assign lead_here    = (beat_idx == beat_idx_t'(kept_beat_q)) ? lead_q : 4'd0;
  assign kept         = (beat_idx >= beat_idx_t'(kept_beat_q)) && (end_pos > 5'(lead_here));
  assign beat_lead    = sent ? 4'd0 : lead_q;
  assign beat_aborted = word_q.last && word_q.aborted;

  assign live_valid   = word_valid && emits;

  always_comb begin
    live                        = '0;
    live.beat.source            = 3'(DEFERRED_SOURCE);
    live.beat.first             = !sent;
    live.beat.last              = word_q.last;
    live.beat.aborted           = beat_aborted;
    live.beat.lead              = beat_lead;
    live.beat.bytes             = kept ? end_pos : 5'(beat_lead) + 5'(beat_aborted);
    live.beat.data              = {word_q.data, odd ? low_q : word_q.data};
    live.beat.desc.channel      = desc_q.channel;
    live.beat.desc.template_id  = desc_q.template_id;
    live.beat.desc.origin       = ORIGIN_REPLAY;
    live.beat.desc.epoch        = desc_q.epoch;
    live.beat.desc.first_seq    = desc_q.first_seq;
    live.beat.desc.skip         = desc_q.skip;
    live.beat.desc.count        = desc_q.count;
    live.beat.desc.venue        = desc_q.venue;
    live.beat.desc.key_kind     = desc_q.key_kind;
    live.beat.desc.every_change = desc_q.every_change;
    live.beat.desc.stamp        = desc_q.stamp;
    live.channel                = desc_q.channel;
    live.item_last              = word_q.last;
  end

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && !beat_ready |=> beat_valid &&
                   $stable(
      beat
  ))
  else $error("hfh_arb_replay: input word changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !spare_valid)
  else $error("hfh_arb_replay: word taken with the skid full");
  assert property (@(posedge clk) disable iff (!rst_n) push |-> beat.first == expect_first)
  else $error("hfh_arb_replay: packet framing broken");
  assert property (@(posedge clk) disable iff (!rst_n) push && !beat.last |-> &beat.keep)
  else $error("hfh_arb_replay: partial word inside a packet");
  assert property (@(posedge clk) disable iff (!rst_n) word_valid |-> busy)
  else $error("hfh_arb_replay: word held without its descriptor");
  assert property (@(posedge clk) disable iff (!rst_n) live_valid && !live_ready |=> live_valid &&
                   $stable(
      live
  ))
  else $error("hfh_arb_replay: beat withdrawn or changed while stalled");
`endif

endmodule
