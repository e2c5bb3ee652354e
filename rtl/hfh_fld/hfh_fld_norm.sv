// Price normalizer and output register of the message decoder, one slot a cycle.
module hfh_fld_norm #(
    parameter type item_t = hfh_fld_pkg::item_t,
    parameter type dec_t  = hfh_pkg::dec_t
) (
    input logic clk,
    input logic rst_n,

    input  logic  item_valid,
    output logic  item_free,
    input  item_t item,

    output logic [hfh_fld_pkg::TAG_W-1:0] meta_tag,  // read in every cycle, for the next cycle
    input hfh_fld_pkg::meta_t meta,  // of the slot in stage 1

    output logic dec_valid,
    input  logic dec_ready,
    output dec_t dec,

    output hfh_pkg::stat_inc_t stat_inc
);

  import hfh_pkg::*;
  import hfh_fld_pkg::*;

  typedef price_t limits_t[8];

  function automatic limits_t make_limits();
    limits_t         limits;
    longint unsigned power;
    power = 1;
    for (int unsigned scale = 0; scale < 8; scale++) begin
      limits[scale] = price_t'(((64'd1 << PRICE_W) - 1) / power);
      power = power * 10;
    end
    return limits;
  endfunction

  localparam limits_t LIMITS = make_limits();  // largest wire price that fits after scaling

  // STAGE 1: TIMES 100 AND 10
  // Both steps stay in carry-save form ahead of the one add. An overflow is found on the wire
  // value against the whole scale, so no step is wider than the price.
  price_t sum_100;
  price_t carry_100;
  price_t sum_10;
  price_t carry_10;

  hfh_fld_scale #(
      .FACTOR(100)
  ) u_scale_100 (
      .enable   (item.scale[1]),
      .sum_in   (item.price),
      .carry_in ('0),
      .sum_out  (sum_100),
      .carry_out(carry_100)
  );

  hfh_fld_scale #(
      .FACTOR(10)
  ) u_scale_10 (
      .enable   (item.scale[0]),
      .sum_in   (sum_100),
      .carry_in (carry_100),
      .sum_out  (sum_10),
      .carry_out(carry_10)
  );

  logic  s1_valid;
  item_t s1_item;
  logic  s1_advance;
  logic  s1_to_hold;
  logic  out_free;

  assign s1_to_hold = s1_item.first && !s1_item.last;
  assign s1_advance = s1_valid && (s1_to_hold || out_free);
  assign item_free  = !s1_valid || s1_advance;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else if (item_valid) begin
      s1_valid <= 1'b1;
    end else if (s1_advance) begin
      s1_valid <= 1'b0;
    end
  end

  assign meta_tag = item_valid ? item.tag : s1_item.tag;

  always_ff @(posedge clk) begin
    if (item_valid) begin
      s1_item          <= item;
      s1_item.price    <= sum_10 + carry_10;
      s1_item.overflow <= item.overflow || (item.price > LIMITS[item.scale]);
    end
  end

  // STAGE 2: TIMES 10,000
  price_t sum_10000;
  price_t carry_10000;
  price_t s2_price;

  hfh_fld_scale #(
      .FACTOR(10000)
  ) u_scale_10000 (
      .enable   (s1_item.scale[2]),
      .sum_in   (s1_item.price),
      .carry_in ('0),
      .sum_out  (sum_10000),
      .carry_out(carry_10000)
  );

  assign s2_price = sum_10000 + carry_10000;

  // FIRST SLOT HELD
  logic   hold_valid;
  price_t hold_price;
  logic   hold_overflow;
  size_t  hold_size;
  logic   out_load;

  assign out_load = s1_advance && !s1_to_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
    end else if (s1_advance && s1_to_hold) begin
      hold_valid <= 1'b1;
    end else if (out_load) begin
      hold_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_advance && s1_to_hold) begin
      hold_price    <= s2_price;
      hold_overflow <= s1_item.overflow;
      hold_size     <= s1_item.size;
    end
  end

  // OUTPUT ASSEMBLY
  // A price past 36 bits turns the message into an ignored one with empty sides.
  dec_t  out_dec;
  logic  out_overflow;
  side_e out_side;

  assign out_side = s1_item.flag ? SIDE_BID : SIDE_ASK;

  always_comb begin
    out_dec              = '0;
    out_dec.token        = s1_item.token;
    out_dec.token_kind   = meta.token_kind;
    out_dec.action       = s1_item.action;
    out_dec.venue        = meta.venue;
    out_dec.channel      = meta.channel;
    out_dec.origin       = meta.origin;
    out_dec.epoch        = meta.epoch;
    out_dec.every_change = meta.every_change;
    out_dec.seq          = meta.seq;
    out_dec.stamp        = meta.stamp;
    out_overflow         = 1'b0;
    unique case (s1_item.action)
      ACT_QUOTE2: begin
        out_dec.bid_price = hold_price;
        out_dec.bid_size  = hold_size;
        out_dec.ask_price = s2_price;
        out_dec.ask_size  = s1_item.size;
        out_overflow      = hold_overflow || s1_item.overflow;
      end
      ACT_QUOTE1: begin
        out_dec.side = out_side;
        out_overflow = hold_overflow;
        if (out_side == SIDE_BID) begin
          out_dec.bid_price = hold_price;
          out_dec.bid_size  = hold_size;
        end else begin
          out_dec.ask_price = hold_price;
          out_dec.ask_size  = hold_size;
        end
      end
      ACT_CLEAR: out_dec.side = out_side;
      ACT_HALT:  out_dec.halted = s1_item.flag;
      default:   ;
    endcase
    if (out_overflow) begin
      out_dec.action    = ACT_IGNORE;
      out_dec.bid_price = '0;
      out_dec.ask_price = '0;
      out_dec.bid_size  = '0;
      out_dec.ask_size  = '0;
    end
  end

  // OUTPUT REGISTER
  logic e_skip;
  logic e_advance;

  assign e_advance = dec_valid && dec_ready;
  assign out_free  = !dec_valid || dec_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid <= 1'b0;
    end else if (out_load) begin
      dec_valid <= 1'b1;
    end else if (e_advance) begin
      dec_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      dec    <= out_dec;
      e_skip <= !out_dec.token && (out_dec.action == ACT_IGNORE);
    end
  end

  // SKIPPED COUNTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_inc <= '0;
    end else begin
      stat_inc.valid <= e_advance && e_skip;
      stat_inc.id    <= STAT_ID_W'(CHAN_STAT_BASE + 16 * dec.channel + STAT_CHAN_SKIPPED);
    end
  end

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n)
                   dec_valid && !dec_ready |=> dec_valid && $stable(
      dec
  ))
  else $error("hfh_fld_norm: output changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) item_valid |-> item_free)
  else $error("hfh_fld_norm: slot offered to a full stage");
  assert property (@(posedge clk) disable iff (!rst_n) s1_advance && s1_to_hold |-> !hold_valid)
  else $error("hfh_fld_norm: first slot overwrites a held one");
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_load |-> hold_valid == (s1_item.action != ACT_IGNORE))
  else $error("hfh_fld_norm: book-bound message without its first slot");
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid |-> dec.action <= ACT_HALT)
  else $error("hfh_fld_norm: undefined action leaves the decoder");
`endif

endmodule
