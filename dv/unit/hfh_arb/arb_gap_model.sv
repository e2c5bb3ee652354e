// Gap unit model: wait timers to the exact expiry cycle, declarations and declared ranges.
module arb_gap_model (
    input logic clk,
    input logic rst_n,

    input  logic               hole_valid,
    output logic               hole_ready,
    input  hfh_pkg::hole_evt_t hole,

    output logic                  declare_valid,
    input  logic                  declare_ready,
    output hfh_pkg::declare_cmd_t declare,

    // Cycle in which each event entered the block's event FIFO, in order
    input logic   [1:0] event_push,
    input longint       now,

    input hfh_pkg::chan_cfg_t chan_cfg     [64],
    input int                 template_kind[64]
);

  import hfh_pkg::*;
  import arb_tb_pkg::*;

  typedef struct {
    hole_kind_e kind;
    int         channel;
    longint     lo;
    longint     hi;
    longint     t0;
    longint     seen;
  } record_t;

  longint      cycle;
  longint      stamps        [          $];
  bit          armed         [         64];
  longint      deadline      [         64];
  int          pending       [          $];
  hole_id_t    armed_hole    [         64];  // names of the armed holes and the pending ones
  hole_id_t    pending_hole  [          $];
  int          ready_percent;
  int unsigned seed;
  record_t     history       [          $];
  int          events_seen   [hole_kind_e];
  int          declared_now;
  bit          keep_history;

  initial begin
    ready_percent = 100;
    seed          = 32'hA11C_E5ED;
    keep_history  = 1;
    for (int c = 0; c < 64; c++) begin
      armed[c] = 0;
    end
  end

  function automatic void reset_model();
    stamps.delete();
    pending.delete();
    pending_hole.delete();
    for (int c = 0; c < 64; c++) begin
      armed[c] = 0;
    end
  endfunction

  function automatic void take(input hole_evt_t e, input longint t0);
    int      c;
    int      kind;
    record_t r;
    c    = int'(e.channel);
    kind = template_kind[c];
    events_seen[e.kind]++;
    r = '{
        kind: e.kind,
        channel: c,
        lo: longint'(e.lo),
        hi: longint'(e.hi),
        t0: t0,
        seen: cycle
    };
    if (keep_history) begin
      history.push_back(r);
    end
    case (e.kind)
      HOLE_OPEN: begin
        armed[c]      = 1;
        armed_hole[c] = e.hole_id;
        deadline[c]   = t0 + longint'(chan_cfg[c].wait_window);
      end
      HOLE_FILLED: armed[c] = 0;
      HOLE_DECLARED: begin
        armed[c] = 0;
        ledger.declare_range(c, session_number(kind, e.session), longint'(e.lo), longint'(e.hi));
      end
      HOLE_ABORT: begin
        if (e.declared_now) begin
          ledger.declare_range(c, session_number(kind, e.session), longint'(e.lo), longint'(e.hi));
        end else if (e.lo != e.hi) begin
          armed[c]      = 1;
          armed_hole[c] = e.hole_id;
          deadline[c]   = t0 + longint'(chan_cfg[c].wait_window);
        end
      end
      HOLE_SESSION: begin
        if (!e.token_sent) begin
          // A previous-session packet extends the abandoned range
          ledger.declare_range(c, session_number(kind, e.session), longint'(e.lo), longint'(e.hi));
        end else begin
          armed[c] = 0;
          if (e.lo != e.hi) begin
            ledger.declare_range(c, session_number(kind, e.session), longint'(e.lo),
                                 longint'(e.hi));
          end
        end
      end
      default: begin
      end
    endcase
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hole_ready    <= 1'b0;
      declare_valid <= 1'b0;
      declare       <= '0;
      reset_model();
    end else begin
      cycle = now;
      // Events enter the FIFO in the cycle their operation takes effect
      if (event_push[0]) begin
        stamps.push_back(now);
      end
      if (event_push[1]) begin
        stamps.push_back(now);
      end
      if (hole_valid && hole_ready) begin
        take(hole, stamps.pop_front());
      end
      hole_ready <= ($urandom(seed) % 100) < ready_percent;
      seed = seed + 3;

      // A window expires in cycle t0 + W, when the declaration is offered
      for (int c = 0; c < 64; c++) begin
        if (armed[c] && now + 1 >= deadline[c]) begin
          armed[c] = 0;
          pending.push_back(c);
          pending_hole.push_back(armed_hole[c]);
        end
      end
      if (declare_valid && declare_ready) begin
        void'(pending.pop_front());
        void'(pending_hole.pop_front());
      end
      if (pending.size() > 0) begin
        declare_valid   <= 1'b1;
        declare.channel <= chan_t'(pending[0]);
        declare.hole_id <= pending_hole[0];
      end else begin
        declare_valid <= 1'b0;
      end
    end
  end

  function automatic bit idle();
    bit any;
    any = 0;
    for (int c = 0; c < 64; c++) begin
      any |= armed[c];
    end
    return !any && pending.size() == 0 && !declare_valid && !hole_valid;
  endfunction

endmodule
