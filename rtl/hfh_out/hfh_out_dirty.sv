// Dirty-instrument FIFO in single-port SRAM with a small flop head.
module hfh_out_dirty #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    localparam int unsigned DEPTH = CFG.instruments,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         push_valid,
    input  hfh_pkg::inst_t               push_instrument,
    output logic                         pop_valid,
    input  logic                         pop_ready,
    output hfh_pkg::inst_t               pop_instrument,
    output logic           [COUNT_W-1:0] count
);

  import hfh_pkg::*;

  localparam int unsigned HEAD_DEPTH = 2;

  // SRAM BODY
  logic  [  PTR_W-1:0] write_ptr;
  logic  [  PTR_W-1:0] read_ptr;
  logic  [COUNT_W-1:0] body_count;
  logic                ram_enable;
  logic                ram_write;
  logic  [  PTR_W-1:0] ram_addr;
  inst_t               ram_rdata;
  logic                fetch;
  logic                fetch_q;
  logic  [COUNT_W-1:0] head_count;
  logic                head_push;
  logic                head_room;

  // Push owns the port, so a fetch waits for a cycle without one. Pushes come at most every other cycle.
  assign fetch      = !push_valid && (body_count != '0) && (head_count + COUNT_W'(fetch_q) < COUNT_W'(HEAD_DEPTH));
  assign ram_enable = push_valid || fetch;
  assign ram_write = push_valid;
  assign ram_addr = push_valid ? write_ptr : read_ptr;

  hfh_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(INST_W)
  ) u_ram (
      .clk   (clk),
      .enable(ram_enable),
      .write (ram_write),
      .addr  (ram_addr),
      .wdata (push_instrument),
      .rdata (ram_rdata)
  );

  // HEAD REGISTERS
  assign head_push = fetch_q;

  hfh_fifo #(
      .item_t(inst_t),
      .DEPTH (HEAD_DEPTH)
  ) u_head (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (head_push),
      .in_ready (head_room),
      .in_item  (ram_rdata),
      .out_valid(pop_valid),
      .out_ready(pop_ready),
      .out_item (pop_instrument),
      .count    (head_count[$clog2(HEAD_DEPTH+1)-1:0])
  );

  assign head_count[COUNT_W-1:$clog2(HEAD_DEPTH+1)] = '0;

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr  <= '0;
      read_ptr   <= '0;
      body_count <= '0;
      fetch_q    <= 1'b0;
    end else begin
      fetch_q <= fetch;
      if (push_valid) begin
        write_ptr <= (write_ptr == PTR_W'(DEPTH - 1)) ? '0 : write_ptr + 1'b1;
      end
      if (fetch) begin
        read_ptr <= (read_ptr == PTR_W'(DEPTH - 1)) ? '0 : read_ptr + 1'b1;
      end
      body_count <= body_count + COUNT_W'(push_valid) - COUNT_W'(fetch);
    end
  end

  assign count = body_count + head_count + COUNT_W'(fetch_q);

  // ASSERTIONS
`ifdef HFH_ASSERT
  // The dirty bit admits an instrument once, so the FIFO can never hold more than every instrument
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> body_count < COUNT_W'(DEPTH))
  else $error("hfh_out_dirty: push into a full FIFO");
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |=> !push_valid)
  else $error("hfh_out_dirty: pushes on consecutive cycles");
  assert property (@(posedge clk) disable iff (!rst_n) head_push |-> head_room)
  else $error("hfh_out_dirty: head overflow");
`endif

endmodule
