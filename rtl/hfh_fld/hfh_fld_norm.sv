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

  // CARRY-SAVE SCALING: TIMES 10,000
  // Only this step runs in the cycle the slot arrives, and times 100 and 10 run in stage C ahead
  // of the one carry-propagate add, which leaves room for the last part of the field gather here.
  // Times 10,000 goes first, while the price is still a single row, because it has the most terms.
  // An overflow is found on the wire value, so no step is wider than the price.
  price_t sum_10000;
  price_t carry_10000;
  logic   in_overflow;

  hfh_fld_scale #(
      .FACTOR(10000)
  ) u_scale_10000 (
      .enable   (item.scale[2]),
      .sum_in   (item.price),
      .carry_in ('0),
      .sum_out  (sum_10000),
      .carry_out(carry_10000)
  );

  assign in_overflow = item.overflow || (item.price > LIMITS[item.scale]);

  // STAGE C: SUM AND CARRY HELD
  typedef struct packed {
    logic   first;
    logic   last;
    meta_t  meta;
    price_t sum;
    price_t carry;
    logic   times_hundred;
    logic   times_ten;
    logic   overflow;
    size_t  size;
    logic   flag;
  } stage_t;

  logic   c_valid;
  stage_t c_item;
  logic   c_advance;
  logic   c_to_hold;
  logic   out_free;
  price_t c_sum_100;
  price_t c_carry_100;
  price_t c_sum;
  price_t c_carry;
  price_t c_price;

  assign c_to_hold = c_item.first && !c_item.last;
  assign c_advance = c_valid && (c_to_hold || out_free);
  assign item_free = !c_valid || c_advance;
  assign c_price   = c_sum + c_carry;

  hfh_fld_scale #(
      .FACTOR(100)
  ) u_scale_100 (
      .enable   (c_item.times_hundred),
      .sum_in   (c_item.sum),
      .carry_in (c_item.carry),
      .sum_out  (c_sum_100),
      .carry_out(c_carry_100)
  );

  hfh_fld_scale #(
      .FACTOR(10)
  ) u_scale_10 (
      .enable   (c_item.times_ten),
      .sum_in   (c_sum_100),
      .carry_in (c_carry_100),
      .sum_out  (c_sum),
      .carry_out(c_carry)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid <= 1'b0;
    end else if (item_valid) begin
      c_valid <= 1'b1;
    end else if (c_advance) begin
      c_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (item_valid) begin
      c_item.first    <= item.first;
      c_item.last     <= item.last;
      c_item.meta     <= item.meta;
      c_item.sum           <= sum_10000;
      c_item.carry         <= carry_10000;
      c_item.times_hundred <= item.scale[1];
      c_item.times_ten     <= item.scale[0];
      c_item.overflow <= in_overflow;
      c_item.size     <= item.size;
      c_item.flag     <= item.flag;
    end
  end

  // FIRST SLOT HELD
  logic   hold_valid;
  price_t hold_price;
  logic   hold_overflow;
  size_t  hold_size;
  logic   out_load;

  assign out_load = c_advance && !c_to_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
    end else if (c_advance && c_to_hold) begin
      hold_valid <= 1'b1;
    end else if (out_load) begin
      hold_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (c_advance && c_to_hold) begin
      hold_price    <= c_price;
      hold_overflow <= c_item.overflow;
      hold_size     <= c_item.size;
    end
  end

  // OUTPUT ASSEMBLY
  // A price past 36 bits turns the message into an ignored one with empty sides.
  dec_t  out_dec;
  logic  out_overflow;
  side_e out_side;

  assign out_side = c_item.flag ? SIDE_BID : SIDE_ASK;

  always_comb begin
    out_dec              = '0;
    out_dec.token        = c_item.meta.token;
    out_dec.token_kind   = c_item.meta.token_kind;
    out_dec.action       = c_item.meta.action;
    out_dec.venue        = c_item.meta.venue;
    out_dec.channel      = c_item.meta.channel;
    out_dec.origin       = c_item.meta.origin;
    out_dec.epoch        = c_item.meta.epoch;
    out_dec.every_change = c_item.meta.every_change;
    out_dec.seq          = c_item.meta.seq;
    out_dec.stamp        = c_item.meta.stamp;
    out_overflow         = 1'b0;
    unique case (c_item.meta.action)
      ACT_QUOTE2: begin
        out_dec.bid_price = hold_price;
        out_dec.bid_size  = hold_size;
        out_dec.ask_price = c_price;
        out_dec.ask_size  = c_item.size;
        out_overflow      = hold_overflow || c_item.overflow;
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
      ACT_HALT:  out_dec.halted = c_item.flag;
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
  assert property (@(posedge clk) disable iff (!rst_n) c_advance && c_to_hold |-> !hold_valid)
  else $error("hfh_fld_norm: first slot overwrites a held one");
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_load |-> hold_valid == (c_item.meta.action != ACT_IGNORE))
  else $error("hfh_fld_norm: book-bound message without its first slot");
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid |-> dec.action <= ACT_HALT)
  else $error("hfh_fld_norm: undefined action leaves the decoder");
`endif

endmodule
