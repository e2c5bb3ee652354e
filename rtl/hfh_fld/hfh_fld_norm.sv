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

  // NORMALIZER: TIMES 10, 100 AND 10,000
  // One price a cycle, shared by bid and ask. Each stage is a carry-save sum and one add.
  logic   n1_valid;
  item_t  n1_item;
  logic   n2_valid;
  item_t  n2_item;
  logic   n2_free;
  logic   n3_valid;
  item_t  n3_item;
  logic   n3_free;
  logic   n1_advance;
  logic   n2_advance;
  logic   n3_advance;
  logic   n3_to_hold;
  logic   out_free;

  price_t n1_price;
  logic   n1_overflow;
  price_t n2_price;
  logic   n2_overflow;
  price_t n3_price;
  logic   n3_overflow;

  assign n3_to_hold = n3_item.first && !n3_item.last;
  assign n3_advance = n3_valid && (n3_to_hold || out_free);
  assign n3_free    = !n3_valid || n3_advance;
  assign n2_advance = n2_valid && n3_free;
  assign n2_free    = !n2_valid || n2_advance;
  assign n1_advance = n1_valid && n2_free;
  assign item_free  = !n1_valid || n1_advance;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      n1_valid <= 1'b0;
      n2_valid <= 1'b0;
      n3_valid <= 1'b0;
    end else begin
      if (item_valid) begin
        n1_valid <= 1'b1;
      end else if (n1_advance) begin
        n1_valid <= 1'b0;
      end
      if (n1_advance) begin
        n2_valid <= 1'b1;
      end else if (n2_advance) begin
        n2_valid <= 1'b0;
      end
      if (n2_advance) begin
        n3_valid <= 1'b1;
      end else if (n3_advance) begin
        n3_valid <= 1'b0;
      end
    end
  end

  hfh_fld_scale #(
      .FACTOR(10)
  ) u_scale_10 (
      .enable      (n1_item.scale[0]),
      .price_in    (n1_item.price),
      .overflow_in (n1_item.overflow),
      .price_out   (n1_price),
      .overflow_out(n1_overflow)
  );

  hfh_fld_scale #(
      .FACTOR(100)
  ) u_scale_100 (
      .enable      (n2_item.scale[1]),
      .price_in    (n2_item.price),
      .overflow_in (n2_item.overflow),
      .price_out   (n2_price),
      .overflow_out(n2_overflow)
  );

  hfh_fld_scale #(
      .FACTOR(10000)
  ) u_scale_10000 (
      .enable      (n3_item.scale[2]),
      .price_in    (n3_item.price),
      .overflow_in (n3_item.overflow),
      .price_out   (n3_price),
      .overflow_out(n3_overflow)
  );

  always_ff @(posedge clk) begin
    if (item_valid) begin
      n1_item <= item;
    end
    if (n1_advance) begin
      n2_item          <= n1_item;
      n2_item.price    <= n1_price;
      n2_item.overflow <= n1_overflow;
    end
    if (n2_advance) begin
      n3_item          <= n2_item;
      n3_item.price    <= n2_price;
      n3_item.overflow <= n2_overflow;
    end
  end

  // FIRST SLOT HELD
  logic   hold_valid;
  price_t hold_price;
  logic   hold_overflow;
  size_t  hold_size;
  logic   out_load;

  assign out_load = n3_advance && !n3_to_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
    end else if (n3_advance && n3_to_hold) begin
      hold_valid <= 1'b1;
    end else if (out_load) begin
      hold_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (n3_advance && n3_to_hold) begin
      hold_price    <= n3_price;
      hold_overflow <= n3_overflow;
      hold_size     <= n3_item.size;
    end
  end

  // OUTPUT ASSEMBLY
  // A price past 36 bits turns the message into an ignored one with empty sides.
  dec_t  out_dec;
  logic  out_overflow;
  side_e out_side;

  assign out_side = n3_item.flag ? SIDE_BID : SIDE_ASK;

  always_comb begin
    out_dec              = '0;
    out_dec.token        = n3_item.meta.token;
    out_dec.token_kind   = n3_item.meta.token_kind;
    out_dec.action       = n3_item.meta.action;
    out_dec.venue        = n3_item.meta.venue;
    out_dec.channel      = n3_item.meta.channel;
    out_dec.origin       = n3_item.meta.origin;
    out_dec.epoch        = n3_item.meta.epoch;
    out_dec.every_change = n3_item.meta.every_change;
    out_dec.seq          = n3_item.meta.seq;
    out_dec.stamp        = n3_item.meta.stamp;
    out_overflow         = 1'b0;
    unique case (n3_item.meta.action)
      ACT_QUOTE2: begin
        out_dec.bid_price = hold_price;
        out_dec.bid_size  = hold_size;
        out_dec.ask_price = n3_price;
        out_dec.ask_size  = n3_item.size;
        out_overflow      = hold_overflow || n3_overflow;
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
      ACT_HALT:  out_dec.halted = n3_item.flag;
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
  assert property (@(posedge clk) disable iff (!rst_n) n3_advance && n3_to_hold |-> !hold_valid)
  else $error("hfh_fld_norm: first slot overwrites a held one");
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_load |-> hold_valid == (n3_item.meta.action != ACT_IGNORE))
  else $error("hfh_fld_norm: book-bound message without its first slot");
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid |-> dec.action <= ACT_HALT)
  else $error("hfh_fld_norm: undefined action leaves the decoder");
`endif

endmodule
