// S2 compares of the engine: a packet's s and e against the channel state, as single bits.
module hfh_arb_engine_compare (
    // The compares read a few fields of each input
    /* verilator lint_off UNUSEDSIGNAL */
    input  hfh_arb_pkg::engine_op_t    op,
    input  hfh_arb_pkg::cfg_word_t     cfg,
    input  hfh_arb_pkg::chan_state_t   state,
    /* verilator lint_on UNUSEDSIGNAL */
    input  hfh_pkg::hole_id_t          now_late,  // the count in S3 plus two
    output hfh_arb_pkg::engine_flags_t flags,
    output logic                       line_ok
);

  import hfh_pkg::*;
  import hfh_arb_pkg::*;

  // SEQUENCE ARITHMETIC
  // Compares are written as trees and short sums as ripple chains, which map to fewer cells than
  // the subtracters the adder library builds for them.

  // {a < b, a == b}
  function automatic logic [1:0] order(input seq_t a, input seq_t b);
    logic [SEQ_W-1:0] below;
    logic [SEQ_W-1:0] same;
    below = ~a & b;
    same  = ~(a ^ b);
    for (int span = 1; span < int'(SEQ_W); span = 2 * span) begin
      for (int low = 0; low + span < int'(SEQ_W); low = low + 2 * span) begin
        below[low] = below[low+span] || (same[low+span] && below[low]);
        same[low]  = same[low+span] && same[low];
      end
    end
    return {below[0], same[0]};
  endfunction

  function automatic count_t difference(input count_t a, input count_t b);
    count_t result;
    logic   carry;
    carry = 1'b1;
    for (int i = 0; i < int'(COUNT_W); i++) begin
      result[i] = a[i] ^ ~b[i] ^ carry;
      carry     = (a[i] && ~b[i]) || (carry && (a[i] ^ ~b[i]));
    end
    return result;
  endfunction

  // next + 2^31, or all ones where that passes the top of the sequence space
  function automatic seq_t far_mark(input seq_t next);
    seq_t result;
    logic carry;
    result = next;
    carry  = 1'b1;
    for (int i = 31; i < int'(SEQ_W); i++) begin
      result[i] = next[i] ^ carry;
      carry     = carry && next[i];
    end
    return carry ? '1 : result;
  endfunction

  // {base - 2^31 lies in the sequence space, base - 2^31}
  function automatic logic [SEQ_W:0] far_below_mark(input seq_t base);
    seq_t result;
    logic borrow;
    result = base;
    borrow = 1'b1;
    for (int i = 31; i < int'(SEQ_W); i++) begin
      result[i] = base[i] ^ borrow;
      borrow    = borrow && !base[i];
    end
    return {!borrow, result};
  endfunction

  // CONFIGURATION
  logic [6:0] cap;

  assign line_ok = cfg.enable && ((cfg.arb_mode == ARB_FIRST) ||
                                  (cfg.arb_mode == ARB_A_ONLY && !op.line) ||
                                  (cfg.arb_mode == ARB_B_ONLY && op.line));
  assign cap = (cfg.ahead_cap > 16'(AHEAD_SHARE)) ? 7'(AHEAD_SHARE) : cfg.ahead_cap[6:0];

  // COMPARES
  // A heartbeat has s == e, so its s against high is read from e against high.
  always_comb begin
    seq_t                     s;
    seq_t                     e;
    logic     [          1:0] s_next;
    logic     [          1:0] e_next;
    logic     [          1:0] e_high;
    logic     [          1:0] e_run_lo;
    logic     [          1:0] s_run_hi;
    logic     [          1:0] e_run_hi;
    logic     [          1:0] high_run_hi;
    logic     [          1:0] e_below;
    logic     [      SEQ_W:0] below_mark;
    logic     [          1:0] e_prev_end;
    logic     [          1:0] s_prev_end;
    // Only the less-than half of these is read
    /* verilator lint_off UNUSEDSIGNAL */
    logic     [          1:0] s_run_lo;
    logic     [          1:0] s_far;
    logic     [          1:0] next_high;
    /* verilator lint_on UNUSEDSIGNAL */
    hole_id_t                 window;
    hole_id_t                 sum;
    logic     [HOLE_ID_W-2:0] carry;
    hole_id_t                 margin;

    s = op.first;
    e = op.last;
    s_next = order(s, state.next);
    e_next = order(e, state.next);
    e_high = order(e, state.high);
    e_run_lo = order(e, state.run_lo);
    s_run_lo = order(s, state.run_lo);
    s_run_hi = order(s, state.run_hi);
    e_run_hi = order(e, state.run_hi);
    high_run_hi = order(state.high, state.run_hi);
    below_mark = far_below_mark(state.base);
    e_below = order(e, below_mark[SEQ_W-1:0]);
    e_prev_end = order(e, state.prev_end);
    s_prev_end = order(s, state.prev_end);
    s_far = order(s, far_mark(state.next));
    next_high = order(state.next, state.high);

    // Count in S3 less the hole's name less the window, one carry-save step ahead of the add
    window = ~hole_id_t'(cfg.wait_window);
    sum = now_late ^ ~state.hole_id ^ window;
    carry       = (HOLE_ID_W - 1)'((now_late & ~state.hole_id) | (now_late & window) |
                                   (~state.hole_id & window));
    margin = sum + {carry, 1'b0};

    flags = '0;
    flags.s_lt_next = s_next[1];
    flags.s_eq_next = s_next[0];
    flags.e_lt_next = e_next[1];
    flags.e_eq_next = e_next[0];
    flags.e_lt_high = e_high[1];
    flags.e_eq_high = e_high[0];
    flags.s_gt_high = !e_high[1] && !e_high[0];
    flags.hole = next_high[1];
    flags.e_lt_run_lo = e_run_lo[1];
    flags.e_eq_run_lo = e_run_lo[0];
    flags.s_lt_run_lo = s_run_lo[1];
    flags.s_gt_run_hi = !s_run_hi[1] && !s_run_hi[0];
    flags.e_gt_run_hi = !e_run_hi[1] && !e_run_hi[0];
    flags.high_gt_run_hi = !high_run_hi[1] && !high_run_hi[0];
    flags.e_far_below = below_mark[SEQ_W] && (e_below[1] || e_below[0]);
    flags.s_eq_base = (s == state.base);
    flags.e_gt_prev_end = !e_prev_end[1] && !e_prev_end[0];
    flags.s_lt_prev_end = s_prev_end[1];
    flags.s_gt_prev_end = !s_prev_end[1] && !s_prev_end[0];
    flags.current = state.started && (op.session == state.session);
    flags.previous = state.prev_valid && (op.session == state.prev_session);
    flags.far_ahead = !s_far[1];
    // Ages past 2^23 cycles read as not late, long after hfh_gap has declared such a hole
    flags.late = !margin[HOLE_ID_W-1];
    flags.hole_match = (op.hole_id == state.hole_id);
    flags.run_pages_sum = state.run_pages + op.pages;
    flags.cap_new = (7'(op.pages) >= cap);
    flags.cap_ext = (7'(flags.run_pages_sum) >= cap);
    flags.next_minus_s = difference(state.next[COUNT_W-1:0], s[COUNT_W-1:0]);
    flags.e_minus_next = difference(e[COUNT_W-1:0], state.next[COUNT_W-1:0]);
    flags.run_lo_minus_next = difference(state.run_lo[COUNT_W-1:0], state.next[COUNT_W-1:0]);
    flags.run_hi_minus_s = difference(state.run_hi[COUNT_W-1:0], s[COUNT_W-1:0]);
    flags.e_minus_run_hi = difference(e[COUNT_W-1:0], state.run_hi[COUNT_W-1:0]);
    flags.prev_end_minus_s = difference(state.prev_end[COUNT_W-1:0], s[COUNT_W-1:0]);
    flags.e_minus_prev_end = difference(e[COUNT_W-1:0], state.prev_end[COUNT_W-1:0]);
  end

endmodule
