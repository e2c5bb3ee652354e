// S0 of the engine: picks one operation a cycle and gathers its fields.
module hfh_arb_engine_issue #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    parameter type declare_cmd_t = hfh_pkg::declare_cmd_t,
    parameter type abort_rpt_t = hfh_pkg::abort_rpt_t,
    localparam int unsigned PORTS = CFG.ports,
    localparam int unsigned CHANNELS = CFG.channels
) (
    input logic clk,
    input logic rst_n,

    input logic           alive,         // out of reset for a cycle
    input logic           room,          // a hole event pair and a token fit outside the reserve
    input logic           room_defer,    // and one deferred item
    input logic           room_defers,   // and two
    input logic           report_room,   // a pair and a token fit, the reserve included
    input logic           ahead_valid,   // an operation was issued in the cycle before
    // The reduced build indexes fewer channels than the field can name
    /* verilator lint_off UNUSEDSIGNAL */
    input hfh_pkg::chan_t ahead_channel,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic                  [PORTS-1:0] head_valid,
    output logic                  [PORTS-1:0] head_ready,
    input  hfh_arb_pkg::head_t                head           [PORTS],
    // A port's end carries the head it raised, which is read from head, and no pages
    /* verilator lint_off UNUSEDSIGNAL */
    input  hfh_arb_pkg::end_req_t             end_req        [PORTS],
    /* verilator lint_on UNUSEDSIGNAL */
    input  hfh_arb_pkg::end_req_t             store_end,  // one store end is shown at a time
    input  logic                  [PORTS-1:0] end_valid,
    output logic                  [PORTS-1:0] end_ready,
    input  logic                  [PORTS-1:0] store_end_valid,
    output logic                  [PORTS-1:0] store_end_ready,

    input  logic           abort_rpt_valid,
    output logic           abort_rpt_ready,
    input  abort_rpt_t     abort_rpt,
    input  logic           declare_cmd_valid,
    output logic           declare_cmd_ready,
    input  declare_cmd_t   declare_cmd,
    input  logic           chan_read_valid,
    output logic           chan_read_ready,
    input  hfh_pkg::chan_t chan_read_channel,

    output logic                      issue,
    output hfh_arb_pkg::engine_op_t   op,
    output hfh_arb_pkg::engine_need_t need
);

  import hfh_pkg::*;
  import hfh_arb_pkg::*;

  localparam int unsigned CHAN_IDX_W = clog2_min1(CHANNELS);
  localparam int unsigned PORT_IDX_W = clog2_min1(PORTS);
  localparam int unsigned ENDS = 2 * PORTS;
  localparam int unsigned END_IDX_W = clog2_min1(ENDS);
  localparam int unsigned OP_W = $bits(engine_op_t);

  // An operation never names the channel of the one issued in the cycle before, so operations
  // of one channel are at least two cycles apart.
  // The reduced build indexes fewer channels than the field can name
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic clash(input chan_t channel);
    return ahead_valid && (channel[CHAN_IDX_W-1:0] == ahead_channel[CHAN_IDX_W-1:0]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // INPUTS FROM OTHER UNITS
  // A report, declaration or host read that is not issued in the cycle it arrives waits in a
  // one-entry register, and each ready is a flop that is set while that register is empty. No
  // ready path then runs from the engine's choice back into hfh_split, hfh_gap or hfh_csr, and an
  // input that is issued at once loses no cycle.
  logic         report_held;
  logic         declare_held;
  logic         read_held;
  abort_rpt_t   report_hold;
  declare_cmd_t declare_hold;
  chan_t        read_hold;
  logic         report_valid;
  logic         declare_valid;
  logic         read_valid;
  abort_rpt_t   report;
  declare_cmd_t declare;
  chan_t        read_channel;
  logic         report_take;
  logic         declare_take;
  logic         read_take;

  assign report_valid  = report_held || abort_rpt_valid && abort_rpt_ready;
  assign declare_valid = declare_held || declare_cmd_valid && declare_cmd_ready;
  assign read_valid    = read_held || chan_read_valid && chan_read_ready;
  assign report        = report_held ? report_hold : abort_rpt;
  assign declare       = declare_held ? declare_hold : declare_cmd;
  assign read_channel  = read_held ? read_hold : chan_read_channel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_held       <= 1'b0;
      declare_held      <= 1'b0;
      read_held         <= 1'b0;
      abort_rpt_ready   <= 1'b0;
      declare_cmd_ready <= 1'b0;
      chan_read_ready   <= 1'b0;
    end else begin
      report_held       <= report_valid && !report_take;
      declare_held      <= declare_valid && !declare_take;
      read_held         <= read_valid && !read_take;
      abort_rpt_ready   <= !(report_valid && !report_take);
      declare_cmd_ready <= !(declare_valid && !declare_take);
      chan_read_ready   <= !(read_valid && !read_take);
    end
  end

  always_ff @(posedge clk) begin
    if (!report_held) begin
      report_hold <= abort_rpt;
    end
    if (!declare_held) begin
      declare_hold <= declare_cmd;
    end
    if (!read_held) begin
      read_hold <= chan_read_channel;
    end
  end

  // HOST READ AGE
  // A read that has waited 15 cycles goes ahead of every other operation.
  logic [3:0] read_wait;
  logic       read_urgent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_wait <= '0;
    end else if (!read_valid || read_take) begin
      read_wait <= '0;
    end else if (!read_urgent) begin
      read_wait <= read_wait + 1'b1;
    end
  end

  assign read_urgent = (read_wait == 4'd15);

  // CHOICE
  // Headers first, round robin among the ports, then port and writer ends, round robin, then
  // reports, declarations and host reads. A kind waits only for room for its own results and
  // otherwise lets the next one go. Reports may also take the reserved token slots and event
  // pairs, because hfh_split stops framing while a report waits and the queues drain through it.
  logic [     PORTS-1:0] head_ok;
  logic [      ENDS-1:0] end_ok;
  logic                  report_ok;
  logic                  declare_ok;
  logic                  read_ok;
  logic [PORT_IDX_W-1:0] head_rr;
  logic [ END_IDX_W-1:0] end_rr;
  logic [PORT_IDX_W-1:0] head_pick;
  logic [ END_IDX_W-1:0] end_pick;
  logic                  any_head;
  logic                  any_end;
  logic                  read_first;
  logic                  take_head;
  logic                  take_end;
  logic [     PORTS-1:0] head_taken;
  logic [     PORTS-1:0] end_taken;
  logic [     PORTS-1:0] store_end_taken;

  always_comb begin
    for (int p = 0; p < int'(PORTS); p++) begin
      head_ok[p]      = head_valid[p] && !clash(head[p].channel);
      end_ok[p]       = end_valid[p] && !clash(head[p].channel);
      end_ok[PORTS+p] = store_end_valid[p] && !clash(store_end.head.channel) && room_defers;
    end
    report_ok  = report_valid && !clash(report.channel);
    declare_ok = declare_valid && !clash(declare.channel);
    read_ok    = read_valid && !clash(read_channel);

    any_head   = 1'b0;
    head_pick  = head_rr;
    for (int offset = int'(PORTS) - 1; offset >= 0; offset--) begin
      if (head_ok[PORT_IDX_W'(unsigned'(int'(head_rr)+offset))]) begin
        any_head  = 1'b1;
        head_pick = PORT_IDX_W'(unsigned'(int'(head_rr) + offset));
      end
    end
    any_end  = 1'b0;
    end_pick = end_rr;
    for (int offset = int'(ENDS) - 1; offset >= 0; offset--) begin
      if (end_ok[END_IDX_W'(unsigned'(int'(end_rr)+offset))]) begin
        any_end  = 1'b1;
        end_pick = END_IDX_W'(unsigned'(int'(end_rr) + offset));
      end
    end

    read_first = alive && read_urgent && read_ok;
    take_head = !read_first && room && room_defers && any_head;
    take_end = !read_first && !take_head && room && any_end;
    report_take = !read_first && !take_head && !take_end && report_room && report_ok;
    declare_take = !read_first && !take_head && !take_end && !report_take && room && room_defer &&
        declare_ok;
    read_take = read_first ||
        (alive && !take_head && !take_end && !report_take && !declare_take && read_ok);
    issue = take_head || take_end || report_take || declare_take || read_take;

    for (int p = 0; p < int'(PORTS); p++) begin
      head_taken[p]      = take_head && (head_pick == PORT_IDX_W'(p));
      end_taken[p]       = take_end && (end_pick == END_IDX_W'(p));
      store_end_taken[p] = take_end && (end_pick == END_IDX_W'(PORTS + p));
    end
  end

  // Readies of headers and ends leave from flops a cycle after the take, so no path runs from
  // one port through the choice into another. The source still offers its request in that cycle,
  // and the clash with the operation now in S1 keeps it from being taken twice.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_rr         <= '0;
      end_rr          <= '0;
      head_ready      <= '0;
      end_ready       <= '0;
      store_end_ready <= '0;
    end else begin
      if (take_head) begin
        head_rr <= head_pick + 1'b1;
      end
      if (take_end) begin
        end_rr <= end_pick + 1'b1;
      end
      head_ready      <= head_taken;
      end_ready       <= end_taken;
      store_end_ready <= store_end_taken;
    end
  end

  // RESULTS THE OPERATION MAY PRODUCE
  // A header or a store end can push two deferred items and a declaration one. A report or a
  // port's end, which has no pages, pushes none, and a host read produces nothing.
  always_comb begin
    logic stores;
    stores          = take_head || (store_end_taken != '0);
    need.event_pair = take_head || take_end || report_take || declare_take;
    need.token      = need.event_pair;
    need.defers     = stores ? 2'd2 : {1'b0, declare_take};
  end

  // FIELDS
  // The operation is gathered from the one source taken by a one-hot AND-OR, which maps to
  // fewer cells than a priority chain of twelve wide sources. A port's header and end share
  // one term, because both carry the head the port raised.
  function automatic engine_op_t head_op(input head_t source, input port_t port);
    engine_op_t result;
    result              = '0;
    result.kind         = OP_HEAD;
    result.port         = port;
    result.channel      = source.channel;
    result.line         = source.line;
    result.template_id  = source.template_id;
    result.short_packet = source.short_packet;
    result.first        = source.first;
    result.count        = source.count;
    result.session      = source.session;
    return result;
  endfunction

  function automatic engine_op_t end_op(input end_req_t source, input port_t port);
    engine_op_t result;
    result             = '0;
    result.kind        = OP_END;
    result.port        = port;
    result.channel     = source.head.channel;
    result.line        = source.head.line;
    result.template_id = source.head.template_id;
    result.first       = source.head.first;
    result.count       = source.head.count;
    result.session     = source.head.session;
    result.end_kind    = source.kind;
    result.aborted     = source.aborted;
    result.no_page     = source.no_page;
    result.first_page  = source.first_page;
    result.last_page   = source.last_page;
    result.pages       = source.pages;
    return result;
  endfunction

  always_comb begin
    engine_op_t report_op;
    engine_op_t declare_op;
    engine_op_t read_op;
    port_t      store_port;
    report_op = '0;
    report_op.kind = OP_REPORT;
    report_op.channel = report.channel;
    report_op.first = report.first_missing;
    report_op.last = report.packet_end;
    report_op.delivered_any = report.delivered_any;
    report_op.malformed = report.malformed;
    report_op.replay = report.replay;
    report_op.epoch = report.epoch;
    declare_op = '0;
    declare_op.kind = OP_DECLARE;
    declare_op.channel = declare.channel;
    declare_op.hole_id = declare.hole_id;
    read_op = '0;
    read_op.kind = OP_READ;
    read_op.channel = read_channel;

    store_port = '0;
    for (int p = 0; p < int'(PORTS); p++) begin
      store_port |= store_end_taken[p] ? port_t'(p) : '0;
    end
    op = (report_op & {OP_W{report_take}}) | (declare_op & {OP_W{declare_take}}) |
        (read_op & {OP_W{read_take}}) |
        (end_op(store_end, store_port) & {OP_W{store_end_taken != '0}});
    for (int p = 0; p < int'(PORTS); p++) begin
      engine_op_t port_op;
      port_op = head_op(head[p], port_t'(p));
      if (!head_taken[p]) begin
        port_op.kind         = OP_END;
        port_op.short_packet = 1'b0;
        port_op.end_kind     = end_req[p].kind;
        port_op.aborted      = end_req[p].aborted;
      end
      op = op | (port_op & {OP_W{head_taken[p] || end_taken[p]}});
    end
  end

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {head_taken, end_taken, store_end_taken, report_take, declare_take, read_take}
  ))
  else $error("hfh_arb_engine_issue: two operations issued in one cycle");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(store_end_valid))
  else $error("hfh_arb_engine_issue: two store ends shown at once");
  assert property (@(posedge clk) disable iff (!rst_n)
                   ((head_ready & ~head_valid) | (end_ready & ~end_valid) |
                    (store_end_ready & ~store_end_valid)) == '0)
  else $error("hfh_arb_engine_issue: a request withdrawn before its ready");
  assert property (@(posedge clk) disable iff (!rst_n)
                   ((head_ready & head_taken) | (end_ready & end_taken) |
                    (store_end_ready & store_end_taken)) == '0)
  else $error("hfh_arb_engine_issue: a request taken twice");
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(report_held && abort_rpt_ready) && !(declare_held && declare_cmd_ready) &&
                   !(read_held && chan_read_ready))
  else $error("hfh_arb_engine_issue: an input taken while its register is full");
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !clash(op.channel))
  else $error("hfh_arb_engine_issue: an operation issued behind one of its channel");
`endif

endmodule
