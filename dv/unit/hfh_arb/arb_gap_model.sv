// Gap unit model: wait timers per named hole, declarations and the declared ranges of the ledger.
module arb_gap_model (
    input logic clk,
    input logic rst_n,

    input  logic               hole_valid,
    output logic               hole_ready,
    input  hfh_pkg::hole_evt_t hole,

    output logic                  declare_valid,
    input  logic                  declare_ready,
    output hfh_pkg::declare_cmd_t declare,

    input longint now
);

  import hfh_pkg::*;
  import arb_tb_pkg::*;

  typedef struct {
    hole_kind_e kind;
    int         channel;
    longint     lo;
    longint     hi;
    hole_id_t   hole_id;
    int         session;
    bit         token_sent;
    bit         declared_now;
    bit         delivered_any;
    bit         at_cap;
    int         new_session;    // HOLE_SESSION: the session that takes over
    longint     new_first;
    longint     seen;
  } record_t;

  typedef struct {
    hole_id_t hole_id;
    longint   deadline;
  } timer_t;

  timer_t timers[64][$];
  int pending[$];
  hole_id_t pending_hole[$];
  int ready_percent;
  int extra_delay;  // cycles added to every window, as the timer scan can
  bit keep_stale;  // a resolved hole's timer still runs and sends its command
  int unsigned seed;
  record_t history[$];
  int events_seen[hole_kind_e];
  int commands_sent;
  bit keep_history;

  initial begin
    ready_percent = 100;
    extra_delay   = 0;
    keep_stale    = 0;
    seed          = 32'hA11C_E5ED;
    keep_history  = 1;
    commands_sent = 0;
  end

  function automatic void reset_model();
    pending.delete();
    pending_hole.delete();
    for (int c = 0; c < 64; c++) begin
      timers[c].delete();
    end
  endfunction

  function automatic void arm(input int c, input hole_id_t id);
    if (!keep_stale) begin
      timers[c].delete();
    end
    timers[c].push_back('{hole_id: id,
                        deadline: now + longint'(chan_cfg[c].wait_window) + longint'(extra_delay)
                        });
  endfunction

  function automatic void disarm(input int c);
    if (!keep_stale) begin
      timers[c].delete();
    end
  endfunction

  // Sets every timer of a channel to expire in a given cycle
  function automatic void set_deadline(input int c, input longint deadline);
    foreach (timers[c][i]) timers[c][i].deadline = deadline;
  endfunction

  function automatic bit armed(input int c);
    return timers[c].size() != 0;
  endfunction

  function automatic void take(input hole_evt_t e);
    int      c;
    int      session;
    record_t r;
    c       = int'(e.channel);
    session = session_number(template_kind[c], e.session);
    events_seen[e.kind]++;
    r = '{
        kind: e.kind,
        channel: c,
        lo: longint'(e.lo),
        hi: longint'(e.hi),
        hole_id: e.hole_id,
        session: session,
        token_sent: e.token_sent,
        declared_now: e.declared_now,
        delivered_any: e.delivered_any,
        at_cap: e.at_cap,
        new_session: session_number(template_kind[c], e.new_session),
        new_first: longint'(e.new_first),
        seen: now
    };
    if (keep_history) begin
      history.push_back(r);
    end
    if (e.lo > e.hi) begin
      $display("GAP ERROR: channel %0d event %s with lo %0d above hi %0d", c, e.kind.name(), e.lo,
               e.hi);
      ledger.errors++;
    end
    if (e.hi - e.lo > 64'd1_000_000 && (e.kind == HOLE_ABORT || e.kind == HOLE_REPLAY)) begin
      $display("GAP ERROR: channel %0d event %s [%0d, %0d) is too long", c, e.kind.name(), e.lo,
               e.hi);
      ledger.errors++;
    end
    case (e.kind)
      HOLE_OPEN:   arm(c, e.hole_id);
      HOLE_FILLED: disarm(c);
      HOLE_DECLARED: begin
        disarm(c);
        ledger.declare_range(c, session, longint'(e.lo), longint'(e.hi));
      end
      HOLE_ABORT: begin
        if (e.declared_now) begin
          ledger.declare_range(c, session, longint'(e.lo), longint'(e.hi));
        end else if (e.lo != e.hi) begin
          arm(c, e.hole_id);
        end
      end
      HOLE_SESSION: begin
        if (e.token_sent) begin
          disarm(c);
        end
        ledger.declare_range(c, session, longint'(e.lo), longint'(e.hi));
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
      if (hole_valid && hole_ready) begin
        take(hole);
      end
      hole_ready <= ($urandom(seed) % 100) < ready_percent;
      seed = seed + 3;

      // A window expires in its deadline cycle, when the declaration is offered
      for (int c = 0; c < 64; c++) begin
        for (int i = 0; i < timers[c].size(); i++) begin
          if (now + 1 >= timers[c][i].deadline) begin
            pending.push_back(c);
            pending_hole.push_back(timers[c][i].hole_id);
            timers[c].delete(i);
            i--;
          end
        end
      end
      if (declare_valid && declare_ready) begin
        void'(pending.pop_front());
        void'(pending_hole.pop_front());
        commands_sent++;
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
      any |= armed(c);
    end
    return !any && pending.size() == 0 && !declare_valid && !hole_valid;
  endfunction

endmodule
