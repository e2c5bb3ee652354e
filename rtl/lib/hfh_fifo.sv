// Synchronous first-word-fall-through FIFO with valid/ready on both sides.
module hfh_fifo #(
    parameter type item_t = logic [7:0],
    parameter int unsigned DEPTH = 4,
    parameter bit IN_RAM = 1'b0,  // register file whatever the size, for wide items that wait rarely
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                flush,
    input  logic                in_valid,
    output logic                in_ready,
    input  item_t               in_item,
    output logic                out_valid,
    input  logic                out_ready,
    output item_t               out_item,
    output logic  [COUNT_W-1:0] count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned ITEM_W = $bits(item_t);
  localparam longint unsigned BITS = longint'(DEPTH) * longint'(ITEM_W);
  localparam bit IN_FLOPS = !IN_RAM && BITS <= hfh_ram_pkg::FLOP_LIMIT_BITS &&
      (DEPTH < hfh_ram_pkg::FIFO_RAM_MIN_DEPTH || BITS <= hfh_ram_pkg::FIFO_RAM_MIN_BITS);

  logic push;
  logic pop;

  assign in_ready = (count != COUNT_W'(DEPTH));
  assign push     = in_valid && in_ready;
  assign pop      = out_valid && out_ready;

  function automatic logic [PTR_W-1:0] advance(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // OCCUPANCY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (flush) begin
      count <= '0;
    end else begin
      count <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // FLOP STORAGE
  if (IN_FLOPS) begin : g_flops
    item_t             cells     [DEPTH];
    logic  [PTR_W-1:0] read_ptr;
    logic  [PTR_W-1:0] write_ptr;

    assign out_valid = (count != '0);
    assign out_item  = cells[read_ptr];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_ptr  <= '0;
        write_ptr <= '0;
      end else if (flush) begin
        read_ptr  <= '0;
        write_ptr <= '0;
      end else begin
        if (push) begin
          write_ptr <= advance(write_ptr);
        end
        if (pop) begin
          read_ptr <= advance(read_ptr);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (push) begin
        cells[write_ptr] <= in_item;
      end
    end

  end else begin : g_ram
    // REGISTER FILE STORAGE
    // Past the flop limit the items sit in a register file, whose read takes a cycle. The oldest
    // two are held in a head and a spare register, so the head comes from a flop. A push goes
    // straight to these registers while the RAM holds nothing, behind any item being fetched,
    // and a fetch is started whenever they would otherwise run short. The FIFO then behaves
    // cycle for cycle like the flop version.
    logic  [  PTR_W-1:0] read_ptr;
    logic  [  PTR_W-1:0] write_ptr;
    logic  [COUNT_W-1:0] stored;  // items in the register file
    logic                fetching;  // a read returns this cycle
    logic                head_valid;
    logic                spare_valid;
    item_t               head;
    item_t               spare;
    item_t               fetched;
    item_t               kept_first;
    item_t               arrival_first;
    logic  [        1:0] kept;  // head and spare items left after a pop
    logic  [        1:0] buffered;  // head and spare items at the end of the cycle
    logic                bypass;
    logic                store;
    logic                fetch;

    assign out_valid = head_valid;
    assign out_item = head;

    // ROUTING
    assign kept = 2'(head_valid) + 2'(spare_valid) - 2'(pop);
    assign bypass = push && (stored == '0) && (kept + 2'(fetching) < 2'd2);
    assign store = push && !bypass;
    assign fetch = (stored != '0) && (kept + 2'(fetching) < 2'd2);
    assign buffered = kept + 2'(fetching) + 2'(bypass);
    assign kept_first = pop ? spare : head;
    assign arrival_first = fetching ? fetched : in_item;

    hfh_ram_rf #(
        .DEPTH(DEPTH),
        .WIDTH(ITEM_W)
    ) u_ram (
        .write_clk (clk),
        .write     (store && !flush),
        .write_addr(write_ptr),
        .wdata     (in_item),
        .read_clk  (clk),
        .read      (fetch && !flush),
        .read_addr (read_ptr),
        .rdata     (fetched)
    );

    // POINTERS
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_ptr    <= '0;
        write_ptr   <= '0;
        stored      <= '0;
        fetching    <= 1'b0;
        head_valid  <= 1'b0;
        spare_valid <= 1'b0;
      end else if (flush) begin
        read_ptr    <= '0;
        write_ptr   <= '0;
        stored      <= '0;
        fetching    <= 1'b0;
        head_valid  <= 1'b0;
        spare_valid <= 1'b0;
      end else begin
        if (store) begin
          write_ptr <= advance(write_ptr);
        end
        if (fetch) begin
          read_ptr <= advance(read_ptr);
        end
        stored      <= stored + COUNT_W'(store) - COUNT_W'(fetch);
        fetching    <= fetch;
        head_valid  <= (buffered != '0);
        spare_valid <= (buffered == 2'd2);
      end
    end

    // HEAD AND SPARE
    // Kept items come first, then the fetched item, then the bypassed push.
    always_ff @(posedge clk) begin
      head <= (kept != '0) ? kept_first : arrival_first;
      case (kept)
        2'd2: spare <= spare;
        2'd1: spare <= arrival_first;
        default: spare <= in_item;
      endcase
    end
  end

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
  else $error("hfh_fifo: count past depth");
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready && !flush |=> out_valid
                   && $stable(
      out_item
  ))
  else $error("hfh_fifo: head changed while stalled");
  if (!IN_FLOPS) begin : g_ram_checks
    assert property (@(posedge clk) disable iff (!rst_n) count == g_ram.stored +
                     COUNT_W'(g_ram.fetching) + COUNT_W'(g_ram.head_valid) + COUNT_W'(g_ram.spare_valid))
    else $error("hfh_fifo: register file and head registers disagree with the count");
    assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != '0))
    else $error("hfh_fifo: head empty while items are stored");
    assert property (@(posedge clk) disable iff (!rst_n) g_ram.spare_valid |-> g_ram.head_valid)
    else $error("hfh_fifo: spare held without a head");
  end
`endif

endmodule
