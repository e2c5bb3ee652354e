// Ahead buffer: page RAM, free list, store writers, packet tables and the deferred reader.
module hfh_arb_buffer #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    localparam int unsigned PORTS = CFG.ports,
    localparam int unsigned DEFER_FREE_W = $clog2(hfh_arb_pkg::DEFER_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Stored packets from the ports
    input  logic                     [PORTS-1:0] store_valid,
    output logic                     [PORTS-1:0] store_ready,
    input  hfh_arb_pkg::store_beat_t             store          [PORTS],
    output logic                     [PORTS-1:0] store_end_valid,
    input  logic                     [PORTS-1:0] store_end_ready,
    output hfh_arb_pkg::end_req_t                store_end,  // of the port with store_end_valid

    // Free list head to the engine
    output logic                free_valid,
    output hfh_arb_pkg::page_t  free_page,
    output hfh_arb_pkg::pages_t free_count,
    input  logic                page_take,

    // Engine commands
    input logic                 keep_write,
    input logic                 keep_taken,    // write at free_page instead of keep_page
    input hfh_arb_pkg::page_t   keep_page,
    input hfh_arb_pkg::keep_t   keep,
    input logic                 link_valid,
    input hfh_arb_pkg::link_t   link,
    input logic                 splice_valid,
    input hfh_arb_pkg::splice_t splice,

    // Deferred items
    input  logic                     [             1:0] defer_push,
    input  hfh_arb_pkg::defer_item_t                    defer_item [2],
    input  logic                     [             1:0] defer_taken,     // first page is free_page
    output logic                     [DEFER_FREE_W-1:0] defer_free,

    // Deferred source of the merge
    output logic                   deferred_valid,
    input  logic                   deferred_ready,
    output hfh_arb_pkg::src_beat_t deferred
);

  import hfh_pkg::*;
  import hfh_arb_pkg::*;

  localparam int unsigned PORT_INDEX_W = (PORTS > 1) ? $clog2(PORTS) : 1;
  localparam int unsigned KEEP_W = $bits(keep_t);
  localparam int unsigned HEAD_W = $bits(head_t);

  // Packet start and end as the tables hold them: the start is written with the first beat and
  // the end with the last row
  typedef struct packed {
    time_t      stamp;
    logic [3:0] lead;
  } pkt_start_t;

  typedef struct packed {
    beats_t     beats;
    logic [4:0] last_bytes;
    logic       aborted;
  } pkt_tail_t;

  localparam int unsigned START_W = $bits(pkt_start_t);
  localparam int unsigned TAIL_W = $bits(pkt_tail_t);

  typedef logic [PORT_INDEX_W-1:0] port_index_t;

  // Round robin from the requester after the last one granted
  function automatic logic [PORTS-1:0] pick(input logic [PORTS-1:0] request,
                                            input port_index_t last);
    logic [PORTS-1:0] grant;
    grant = '0;
    for (int step = PORTS; step >= 1; step--) begin
      if (request[(int'(last)+step)%PORTS]) begin
        grant = '0;
        grant[(int'(last)+step)%PORTS] = 1'b1;
      end
    end
    return grant;
  endfunction

  function automatic port_index_t index_of(input logic [PORTS-1:0] onehot);
    port_index_t index;
    index = '0;
    for (int port = 0; port < int'(PORTS); port++) begin
      if (onehot[port]) begin
        index = port_index_t'(port);
      end
    end
    return index;
  endfunction

  // STORE SKIDS
  // The ready to a port is a flop, set while its one-entry skid is empty. A beat taken while the
  // ready is up goes to the writer at once or waits in the skid, which the writer then sees in
  // its place, so no path runs from one port's beat through the grants into another's ready.
  logic        [PORTS-1:0] store_open;
  logic        [PORTS-1:0] store_held;
  store_beat_t             store_skid [PORTS];
  logic        [PORTS-1:0] beat_valid;
  logic        [PORTS-1:0] beat_ready;
  store_beat_t             beat       [PORTS];

  assign store_ready = store_open;

  always_comb begin
    for (int port = 0; port < int'(PORTS); port++) begin
      beat_valid[port] = store_held[port] || (store_valid[port] && store_open[port]);
      beat[port]       = store_held[port] ? store_skid[port] : store[port];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_open <= '0;
      store_held <= '0;
    end else begin
      store_held <= beat_valid & ~beat_ready;
      store_open <= ~(beat_valid & ~beat_ready);
    end
  end

  // Loaded every cycle from the writer's beat, which is the skid itself while it holds one
  always_ff @(posedge clk) begin
    store_skid <= beat;
  end

  // WRITERS
  logic           [     PORTS-1:0] start_request;
  logic           [     PORTS-1:0] start_grant;
  logic           [     PORTS-1:0] writer_end_valid;
  end_req_t                        writer_end       [PORTS];
  logic           [     PORTS-1:0] page_request;
  logic           [     PORTS-1:0] page_grant;
  page_t                           link_page        [PORTS];
  logic           [     PORTS-1:0] writer_request;
  logic           [     PORTS-1:0] writer_grant;
  logic           [     PORTS-1:0] writer_write;
  logic           [ROW_ADDR_W-1:0] writer_addr      [PORTS];
  logic           [ROW_DATA_W-1:0] writer_wdata     [PORTS];
  logic           [     PORTS-1:0] end_write;
  pkt_tail_t                       end_entry        [PORTS];
  writer_status_t                  writer_status    [PORTS];
  logic           [           4:0] writer_last_bytes[PORTS];
  logic           [     PORTS-1:0] writer_aborted;

  for (genvar port = 0; port < PORTS; port++) begin : g_writer
    hfh_arb_writer u_writer (
        .clk            (clk),
        .rst_n          (rst_n),
        .store_valid    (beat_valid[port]),
        .store_ready    (beat_ready[port]),
        .store          (beat[port]),
        .start_request  (start_request[port]),
        .start_grant    (start_grant[port]),
        .store_end_valid(writer_end_valid[port]),
        .store_end_ready(store_end_ready[port] && store_end_valid[port]),
        .store_end      (writer_end[port]),
        .free_valid     (free_valid),
        .free_count     (free_count),
        .free_page      (free_page),
        .page_take      (page_take),
        .page_request   (page_request[port]),
        .page_grant     (page_grant[port]),
        .link_page      (link_page[port]),
        .ram_request    (writer_request[port]),
        .ram_grant      (writer_grant[port]),
        .ram_write      (writer_write[port]),
        .ram_addr       (writer_addr[port]),
        .ram_wdata      (writer_wdata[port]),
        .end_write      (end_write[port]),
        .end_beats      (end_entry[port].beats),
        .end_last_bytes (end_entry[port].last_bytes),
        .end_aborted    (end_entry[port].aborted),
        .status         (writer_status[port]),
        .last_bytes     (writer_last_bytes[port]),
        .aborted        (writer_aborted[port])
    );
  end

  // HEADS AND STORE ENDS
  // A packet's head, stamp and lead go into tables by first page with its first beat, one port a
  // cycle, and store ends are sent one at a time with the head read back, so no writer holds them
  // in flops.
  port_index_t              start_last;
  port_index_t              start_index;
  logic                     end_shown;
  port_index_t              end_port;
  logic                     end_taken;
  logic        [ PORTS-1:0] end_waiting;
  logic        [ PORTS-1:0] end_pick;
  logic        [HEAD_W-1:0] head_data;

  assign start_grant = pick(start_request, start_last);
  assign start_index = index_of(start_grant);

  assign end_taken   = end_shown && store_end_ready[end_port];
  always_comb begin
    end_waiting = writer_end_valid;
    if (end_shown) begin
      end_waiting[end_port] = 1'b0;
    end
  end
  assign end_pick = (!end_shown || end_taken) ? pick(end_waiting, end_port) : '0;

  hfh_ram_rf #(
      .DEPTH(PAGES),
      .WIDTH(HEAD_W)
  ) u_heads (
      .write_clk (clk),
      .write     (|start_grant),
      .write_addr(beat[start_index].page),
      .wdata     (beat[start_index].head),
      .read_clk  (clk),
      .read      (|end_pick),
      .read_addr (writer_end[index_of(end_pick)].first_page),
      .rdata     (head_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_last <= '0;
      end_shown  <= 1'b0;
      end_port   <= '0;
    end else begin
      if (|start_grant) begin
        start_last <= start_index;
      end
      if (|end_pick) begin
        end_shown <= 1'b1;
        end_port  <= index_of(end_pick);
      end else if (end_taken) begin
        end_shown <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int port = 0; port < int'(PORTS); port++) begin
      store_end_valid[port] = end_shown && end_port == port_index_t'(port);
    end
    store_end      = writer_end[end_port];
    store_end.head = head_t'(head_data);
  end

  // PAGE GRANTS
  // The engine's take is a pulse and goes first. Writers take one page a cycle between them, and
  // none while the engine writes a link, because the two share the link write port.
  port_index_t page_last;
  logic        page_granted;
  logic        take;
  port_index_t page_index;

  assign page_grant   = (page_take || link_valid) ? '0 : pick(page_request, page_last);
  assign page_granted = |page_grant;
  assign page_index   = index_of(page_grant);
  assign take         = page_take || page_granted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_last <= '0;
    end else if (page_granted) begin
      page_last <= page_index;
    end
  end

  // FREE LIST
  logic  reader_spent_valid;
  page_t reader_spent_page;
  page_t reader_link_page;
  logic  reader_link_ready;
  page_t reader_link_next;

  hfh_arb_pages u_pages (
      .clk              (clk),
      .rst_n            (rst_n),
      .free_valid       (free_valid),
      .free_page        (free_page),
      .free_count       (free_count),
      .take             (take),
      .spent_valid      (reader_spent_valid && !splice_valid),
      .spent_page       (reader_spent_page),
      .splice_valid     (splice_valid),
      .splice           (splice),
      .writer_link_valid(page_granted),
      .writer_link_page (link_page[page_index]),
      .link_valid       (link_valid),
      .link             (link),
      .read_page        (reader_link_page),
      .read_ready       (reader_link_ready),
      .read_link        (reader_link_next)
  );

  // RAM GRANTS
  // The reader and the writers take turns whenever both ask, so the reader keeps at least every
  // other cycle.
  logic                         reader_request;
  logic                         reader_grant;
  logic        [ROW_ADDR_W-1:0] reader_addr;
  logic                         reader_turn;
  port_index_t                  writer_last;
  port_index_t                  writer_index;
  logic                         writer_granted;
  logic                         ram_enable;
  logic                         ram_write;
  logic        [ROW_ADDR_W-1:0] ram_addr;
  logic        [ROW_DATA_W-1:0] ram_rdata;

  assign reader_grant   = reader_request && (reader_turn || !(|writer_request));
  assign writer_grant   = reader_grant ? '0 : pick(writer_request, writer_last);
  assign writer_granted = |writer_grant;
  assign writer_index   = index_of(writer_grant);

  assign ram_write      = writer_granted && writer_write[writer_index];
  assign ram_enable     = reader_grant || ram_write;
  assign ram_addr       = reader_grant ? reader_addr : writer_addr[writer_index];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reader_turn <= 1'b0;
      writer_last <= '0;
    end else begin
      if (reader_grant) begin
        reader_turn <= 1'b0;
      end else if (writer_granted) begin
        reader_turn <= 1'b1;
        writer_last <= writer_index;
      end
    end
  end

  hfh_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(ROW_DATA_W)
  ) u_rows (
      .clk   (clk),
      .enable(ram_enable),
      .write (ram_write),
      .addr  (ram_addr),
      .wdata (writer_wdata[writer_index]),
      .rdata (ram_rdata)
  );

  // PAGES TAKEN BY THE ENGINE
  // A store decided behind a deferred item starts on the free list head of its decision cycle.
  // The engine flags it rather than passing the head back, so the page comes from the register here.
  page_t       keep_addr;
  defer_item_t defer_pushed[2];

  assign keep_addr = keep_taken ? free_page : keep_page;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      defer_pushed[i] = defer_item[i];
      if (defer_taken[i]) begin
        defer_pushed[i].first_page = free_page;
      end
    end
  end

  // PACKET TABLES
  // Packet ends are written with the writer's RAM grant, so one arrives a cycle at most. The end
  // of a packet whose first page was already read and is taken again, in this cycle or before,
  // is not written, because the entry then belongs to the page's new packet.
  logic                    end_table_write;
  logic       [ PAGES-1:0] ended;
  logic                    table_read;
  page_t                   table_page;
  logic       [KEEP_W-1:0] keep_data;
  pkt_start_t              start_data;
  pkt_start_t              start_entry;
  pkt_tail_t               end_data;

  assign end_table_write = writer_granted && end_write[writer_index] &&
      writer_status[writer_index].active &&
      !(page_take && free_page == writer_status[writer_index].first_page);

  hfh_ram_rf #(
      .DEPTH(PAGES),
      .WIDTH(KEEP_W)
  ) u_keep (
      .write_clk (clk),
      .write     (keep_write),
      .write_addr(keep_addr),
      .wdata     (keep),
      .read_clk  (clk),
      .read      (table_read),
      .read_addr (table_page),
      .rdata     (keep_data)
  );

  assign start_entry = '{stamp: beat[start_index].stamp, lead: beat[start_index].lead};

  hfh_ram_rf #(
      .DEPTH(PAGES),
      .WIDTH(START_W)
  ) u_start (
      .write_clk (clk),
      .write     (|start_grant),
      .write_addr(beat[start_index].page),
      .wdata     (start_entry),
      .read_clk  (clk),
      .read      (table_read),
      .read_addr (table_page),
      .rdata     (start_data)
  );

  hfh_ram_rf #(
      .DEPTH(PAGES),
      .WIDTH(TAIL_W)
  ) u_end (
      .write_clk (clk),
      .write     (end_table_write),
      .write_addr(writer_status[writer_index].first_page),
      .wdata     (end_entry[writer_index]),
      .read_clk  (clk),
      .read      (table_read),
      .read_addr (table_page),
      .rdata     (end_data)
  );

  // A first page's packet end is readable from the cycle after its write until the engine takes
  // the page again, so the reader never takes a stale entry for a packet not yet written.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ended <= '0;
    end else begin
      if (page_take) begin
        ended[free_page] <= 1'b0;
      end
      if (end_table_write) begin
        ended[writer_status[writer_index].first_page] <= 1'b1;
      end
    end
  end

  // DEFERRED READER
  hfh_arb_reader #(
      .PORTS(PORTS)
  ) u_reader (
      .clk              (clk),
      .rst_n            (rst_n),
      .defer_push       (defer_push),
      .defer_item       (defer_pushed),
      .defer_free       (defer_free),
      .writer_status    (writer_status),
      .writer_last_bytes(writer_last_bytes),
      .writer_aborted   (writer_aborted),
      .ended            (ended),
      .table_read       (table_read),
      .table_page       (table_page),
      .keep_data        (keep_t'(keep_data)),
      .stamp_data       (start_data.stamp),
      .lead_data        (start_data.lead),
      .end_beats        (end_data.beats),
      .end_last_bytes   (end_data.last_bytes),
      .end_aborted      (end_data.aborted),
      .ram_request      (reader_request),
      .ram_grant        (reader_grant),
      .ram_addr         (reader_addr),
      .ram_rdata        (ram_rdata),
      .link_page        (reader_link_page),
      .link_ready       (reader_link_ready),
      .link_next        (reader_link_next),
      .spent_valid      (reader_spent_valid),
      .spent_page       (reader_spent_page),
      .spent_ready      (!splice_valid),
      .deferred_valid   (deferred_valid),
      .deferred_ready   (deferred_ready),
      .deferred         (deferred)
  );

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n) (store_held & store_open) == '0)
  else $error("hfh_arb_buffer: store ready with a beat in the skid");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({reader_grant, writer_grant}))
  else $error("hfh_arb_buffer: two RAM grants in one cycle");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({page_take, page_grant}))
  else $error("hfh_arb_buffer: two pages taken in one cycle");
  assert property (@(posedge clk) disable iff (!rst_n) end_shown |-> writer_end_valid[end_port])
  else $error("hfh_arb_buffer: a store end shown for a writer with none");
  assert property (@(posedge clk) disable iff (!rst_n)
      end_shown && !end_taken |=> end_shown && $stable(
      end_port
  ) && $stable(
      head_data
  ))
  else $error("hfh_arb_buffer: store end changed before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n) page_granted |-> free_valid)
  else $error("hfh_arb_buffer: a writer took a page from an empty free list");
  assert property (@(posedge clk) disable iff (!rst_n) keep_write |-> !free_valid ||
      keep_addr != free_page || page_take)
  else $error("hfh_arb_buffer: kept range written for a free page");
`endif

endmodule
