// Ahead buffer: 16 KiB of 256-bit single-port RAM in linked pages, its writers and overflow queues.
module hfh_arb_buffer #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    localparam int unsigned PORTS = CFG.ports,
    localparam int unsigned CHANNELS = CFG.channels
) (
    input logic clk,
    input logic rst_n,

    // Stored packets from the ports
    input  logic                     [PORTS-1:0] write_valid,
    output logic                     [PORTS-1:0] write_ready,
    input  hfh_arb_pkg::write_beat_t             write           [PORTS],
    output logic                     [PORTS-1:0] write_done_valid,
    output hfh_arb_pkg::write_done_t             write_done      [PORTS],

    // Staging overflow of each port, one row of two items at a time
    input  logic [                  PORTS-1:0] spill_valid,
    output logic [                  PORTS-1:0] spill_ready,
    input  logic [hfh_arb_pkg::ROW_DATA_W-1:0] spill_row  [PORTS],
    input  logic [                  PORTS-1:0] fetch_valid,
    output logic [                  PORTS-1:0] fetch_ready,
    output logic [                  PORTS-1:0] fetch_done,
    output logic [hfh_arb_pkg::ROW_DATA_W-1:0] fetch_row,

    // Engine commands
    input  logic                  [1:0] park_valid,
    input  hfh_arb_pkg::park_t          parks             [2],
    input  logic                  [2:0] relabel_valid,
    input  hfh_arb_pkg::relabel_t       relabels          [3],
    input  logic                  [1:0] link_valid,
    input  hfh_arb_pkg::link_t          links             [2],
    output logic                  [4:0] park_free,
    output logic                        session_sent_valid,
    output hfh_pkg::chan_t              session_sent,

    // Turn of each channel, and the turns that advance this cycle
    input hfh_arb_pkg::ticket_t       serving        [CHANNELS],
    input logic                 [1:0] advance_valid,
    input hfh_pkg::chan_t             advance_channel[       2],

    // Releases to the deferred source
    output logic                   release_valid,
    input  logic                   release_ready,
    output hfh_arb_pkg::src_beat_t release_beat,
    output logic                   skip_valid,
    output hfh_pkg::chan_t         skip_channel,
    output logic                   page_freed_valid,   // the reader left a page of a parked item
    output hfh_pkg::chan_t         page_freed_channel
);

  import hfh_pkg::*;
  import hfh_arb_pkg::*;

  localparam int unsigned ROWS = CFG.buffer_bytes / ROW_BYTES;
  localparam int unsigned ROW_ADDR_W = $clog2(ROWS);
  localparam int unsigned FREE_W = $clog2(PAGES + 1);
  localparam int unsigned USERS = 2 * PORTS;  // page users: store writers, then overflow queues
  localparam int unsigned USER_W = $clog2(USERS);
  localparam int unsigned PORT_SEL_W = $clog2(2 * PORTS);
  localparam int unsigned OTHER_SEL_W = $clog2(PORTS + 1);

  typedef struct packed {
    page_t                 page;
    row_t                  row;
    logic [ROW_DATA_W-1:0] data;
  } row_write_t;

  typedef enum logic [1:0] {
    WRITER_IDLE   = 2'd0,
    WRITER_ACTIVE = 2'd1,
    WRITER_CLOSE  = 2'd2,  // the descriptor row is next
    WRITER_SETTLE = 2'd3   // the descriptor row is on its way to the RAM
  } writer_state_e;

  typedef struct packed {
    writer_state_e state;
    logic          full;
    logic          need_page;
    logic          queued;     // in-sequence data, allowed into the reserve
    logic [1:0]    gen;
  } writer_control_t;

  typedef struct packed {
    page_t                 first;
    page_t                 page;
    row_t                  row;
    pages_t                pages;
    logic                  half;
    logic [MRG_DATA_W-1:0] low;
    pos_t                  bytes;
    desc_t                 desc;
    stored_desc_t          stored;
  } writer_t;

  // Staging overflow queue of one port
  typedef struct packed {
    logic has_page;
    logic tail_full;  // every row of the tail page is written
  } queue_flags_t;

  typedef struct packed {
    page_t head;
    row_t  head_row;
    page_t tail;
    row_t  tail_row;
  } overflow_t;

  // PAGES
  owner_t owners[PAGES];
  page_t link_table[PAGES];
  logic [PAGES-1:0] free_pages;
  logic [FREE_W-1:0] free_count;
  page_t alloc_page;
  logic [USERS-1:0] alloc_want;
  logic [USERS-1:0] alloc_ok;
  logic [USERS-1:0] alloc_grant;
  logic [USER_W-1:0] alloc_rr;

  // WRITERS AND OVERFLOW QUEUES
  writer_control_t control[PORTS];
  writer_t writers[PORTS];
  logic [PORTS-1:0] row_valid;
  logic [PORTS-1:0] writer_queued;
  row_write_t row_queue[PORTS];
  logic [PORTS-1:0] row_take;
  queue_flags_t flags[PORTS];
  overflow_t queues[PORTS];
  logic [PORTS-1:0] spill_take;
  logic [PORTS-1:0] fetch_take;
  logic [PORTS-1:0] queue_free;  // a fetch leaves the queue's head page
  logic [PORTS-1:0] queue_empty;  // ... and the queue holds no page after it

  // RAM
  logic ram_enable;
  logic ram_write;
  logic [ROW_ADDR_W-1:0] ram_addr;
  logic [ROW_DATA_W-1:0] ram_wdata;
  logic [ROW_DATA_W-1:0] ram_rdata;
  logic [PORT_SEL_W-1:0] port_rr;
  logic [OTHER_SEL_W-1:0] other_rr;
  logic port_last;
  logic read_grant;

  // RELEASES
  logic read_request;
  page_t read_page;
  row_t read_row;
  page_t read_link;
  logic desc_waits;
  logic [PORTS-1:0] fetch_pending;

  function automatic owner_t writer_owner(input logic [1:0] port, input logic [1:0] gen);
    return '{kind: OWN_WRITER, id: 7'({port, gen})};
  endfunction

  // PAGE ALLOCATION
  // One page a cycle, the lowest free one. Ahead stores leave the reserve to in-sequence data.
  always_comb begin
    free_count = '0;
    for (int page = 0; page < int'(PAGES); page++) begin
      free_pages[page] = (owners[page].kind == OWN_FREE);
      free_count       = free_count + FREE_W'(free_pages[page]);
    end
    alloc_page = '0;
    for (int page = PAGES - 1; page >= 0; page--) begin
      if (free_pages[page]) begin
        alloc_page = page_t'(page);
      end
    end
    for (int port = 0; port < int'(PORTS); port++) begin
      alloc_ok[port] = (free_count > FREE_W'(RESERVE_PAGES)) ||
          (writer_queued[port] && free_count != '0);
      alloc_ok[PORTS+port] = (free_count != '0);
    end
    alloc_grant = '0;
    for (int offset = USERS - 1; offset >= 0; offset--) begin
      logic [USER_W-1:0] user;
      user = USER_W'((int'(alloc_rr) + offset) % USERS);
      if (alloc_want[user] && alloc_ok[user]) begin
        alloc_grant       = '0;
        alloc_grant[user] = 1'b1;
      end
    end
  end

  // STORE WRITERS
  // A stored packet fills data rows from row 1 of its first page and writes its descriptor into
  // row 0 last, once its length and abort mark are known. A packet that finds no page is
  // taken and dropped.
  for (genvar port = 0; port < PORTS; port++) begin : g_writer
    write_beat_t in;
    logic        opening;
    logic        accept;
    logic        push_row;
    logic        push_desc;
    logic        row_room;
    logic        grow;
    logic        settled;

    assign in = write[port];
    assign row_room = !row_valid[port] || row_take[port];
    assign opening = (control[port].state == WRITER_IDLE) && write_valid[port];
    assign grow = control[port].need_page && alloc_grant[port];
    assign settled = (control[port].state == WRITER_SETTLE) && (!row_valid[port] || row_take[port]);
    assign writer_queued[port] = opening ? in.source.queued : control[port].queued;

    always_comb begin
      alloc_want[port] = opening || (control[port].state == WRITER_ACTIVE &&
                                     control[port].need_page && !control[port].full &&
                                     write_valid[port]);
      accept = 1'b0;
      if (control[port].state == WRITER_ACTIVE && row_room) begin
        accept = control[port].full || !control[port].need_page || alloc_grant[port] ||
            !alloc_ok[port];
      end
    end
    assign write_ready[port] = accept;

    assign push_row  = accept && write_valid[port] && !control[port].full &&
        !(control[port].need_page && !grow) && (writers[port].half || in.source.beat.last);
    assign push_desc = (control[port].state == WRITER_CLOSE) && row_room;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        control[port].state     <= WRITER_IDLE;
        control[port].gen       <= '0;
        control[port].full      <= 1'b0;
        control[port].need_page <= 1'b0;
        control[port].queued    <= 1'b0;
        row_valid[port]         <= 1'b0;
      end else begin
        if (row_take[port]) begin
          row_valid[port] <= 1'b0;
        end
        unique case (control[port].state)
          WRITER_IDLE: begin
            if (opening && (alloc_grant[port] || !alloc_ok[port])) begin
              control[port].state     <= WRITER_ACTIVE;
              control[port].full      <= !alloc_grant[port];
              control[port].need_page <= 1'b0;
              control[port].queued    <= in.source.queued;
            end
          end

          WRITER_ACTIVE: begin
            if (accept && write_valid[port]) begin
              if (control[port].need_page && !control[port].full) begin
                if (grow) begin
                  control[port].need_page <= 1'b0;
                end else begin
                  control[port].full <= 1'b1;
                end
              end
              if (push_row && writers[port].row == row_t'(PAGE_ROWS - 1) &&
                  !in.source.beat.last && !grow) begin
                control[port].need_page <= 1'b1;
              end
              if (push_row) begin
                row_valid[port] <= 1'b1;
              end
              if (in.source.beat.last) begin
                control[port].state <= WRITER_CLOSE;
              end
            end
          end

          WRITER_CLOSE: begin
            if (push_desc) begin
              row_valid[port]     <= !control[port].full;
              control[port].state <= WRITER_SETTLE;
            end
          end

          WRITER_SETTLE: begin
            if (settled) begin
              control[port].state <= WRITER_IDLE;
              control[port].gen   <= control[port].gen + 1'b1;
            end
          end

        endcase
      end
    end

    always_ff @(posedge clk) begin
      stored_desc_t stored;
      if (opening) begin
        writers[port].first <= alloc_page;
        writers[port].page  <= alloc_page;
        writers[port].row   <= row_t'(1);
        writers[port].pages <= alloc_grant[port] ? pages_t'(1) : '0;
        writers[port].half  <= 1'b0;
        writers[port].bytes <= '0;
        writers[port].desc  <= in.source.beat.desc;
      end else if (control[port].state == WRITER_ACTIVE && accept && write_valid[port]) begin
        writers[port].bytes <= writers[port].bytes + pos_t'(in.source.beat.bytes);
        if (grow) begin
          writers[port].page  <= alloc_page;
          writers[port].row   <= '0;
          writers[port].pages <= writers[port].pages + 1'b1;
        end
        if (!writers[port].half && !in.source.beat.last) begin
          writers[port].half <= 1'b1;
          writers[port].low  <= in.source.beat.data;
        end else begin
          writers[port].half <= 1'b0;
        end
        if (push_row) begin
          row_queue[port].page <= grow ? alloc_page : writers[port].page;
          row_queue[port].row <= grow ? '0 : writers[port].row;
          row_queue[port].data <= writers[port].half ? {in.source.beat.data, writers[port].low} :
              {{MRG_DATA_W{1'b0}}, in.source.beat.data};
          writers[port].row <= grow ? row_t'(1) : writers[port].row + 1'b1;
        end
        if (in.source.beat.last) begin
          stored          = '0;
          stored.desc     = writers[port].desc;
          stored.bytes    = writers[port].bytes + pos_t'(in.source.beat.bytes);
          stored.aborted  = in.source.beat.aborted;
          stored.reported = in.source.reported;
          writers[port].stored <= stored;
        end
      end
      if (push_desc) begin
        row_queue[port].page <= writers[port].first;
        row_queue[port].row  <= '0;
        row_queue[port].data <= ROW_DATA_W'(writers[port].stored);
      end
    end

    // The packet is done once its last row is in the RAM. Its pages may be freed right after,
    // so no write of this writer may still be pending then.
    assign write_done_valid[port] = settled;
    assign write_done[port] = '{
            chain: '{
                tag: {2'(port), control[port].gen},
                first: writers[port].first,
                last: writers[port].page,
                pages: writers[port].pages
            },
            full: control[port].full
        };
  end

  // OVERFLOW QUEUES
  // Each port's staging continues in a chain of pages of its own, read back in order. A page is
  // freed when its last row has been fetched, or when the queue empties on it.
  for (genvar port = 0; port < PORTS; port++) begin : g_queue
    logic need;
    assign need = !flags[port].has_page || flags[port].tail_full;
    assign alloc_want[PORTS+port] = spill_valid[port] && need;
    assign spill_ready[port] = spill_take[port];
    assign fetch_ready[port] = fetch_take[port];
    assign queue_free[port] = fetch_take[port] && (queues[port].head_row == row_t'(PAGE_ROWS - 1));
    assign queue_empty[port] = queue_free[port] && flags[port].tail_full &&
        (queues[port].tail == queues[port].head);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flags[port].has_page  <= 1'b0;
        flags[port].tail_full <= 1'b0;
      end else begin
        if (spill_take[port] && queues[port].tail_row == row_t'(PAGE_ROWS - 1)) begin
          flags[port].tail_full <= 1'b1;
        end
        if (queue_empty[port]) begin
          flags[port].has_page <= 1'b0;
        end
        if (alloc_grant[PORTS+port]) begin
          flags[port].has_page  <= 1'b1;
          flags[port].tail_full <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (spill_take[port]) begin
        queues[port].tail_row <= queues[port].tail_row + 1'b1;
      end
      if (fetch_take[port]) begin
        queues[port].head_row <= queues[port].head_row + 1'b1;
        if (queue_free[port] && !queue_empty[port]) begin
          queues[port].head <= link_table[queues[port].head];
        end
      end
      if (alloc_grant[PORTS+port]) begin
        queues[port].tail     <= alloc_page;
        queues[port].tail_row <= '0;
        if (!flags[port].has_page || queue_empty[port]) begin
          queues[port].head     <= alloc_page;
          queues[port].head_row <= '0;
        end
      end
    end
  end

  // RAM
  // One access a cycle. Staging rows of the ports (fetches and spills) alternate with the other
  // users (the reader and the store writers), each class in turn among its members.
  always_comb begin
    logic        [2*PORTS-1:0] port_want;
    logic        [    PORTS:0] other_want;
    int unsigned               port_pick;
    int unsigned               other_pick;
    logic                      port_any;
    logic                      other_any;
    logic                      use_port;
    for (int port = 0; port < int'(PORTS); port++) begin
      port_want[port]       = fetch_valid[port];
      port_want[PORTS+port] = spill_valid[port] && flags[port].has_page && !flags[port].tail_full;
      other_want[1+port]    = row_valid[port];
    end
    other_want[0] = read_request;
    port_any = 1'b0;
    port_pick = 0;
    for (int offset = 0; offset < 2 * int'(PORTS); offset++) begin
      int unsigned index;
      index = (int'(port_rr) + offset) % (2 * PORTS);
      if (port_want[index] && !port_any) begin
        port_any  = 1'b1;
        port_pick = index;
      end
    end
    other_any  = 1'b0;
    other_pick = 0;
    for (int offset = 0; offset < int'(PORTS) + 1; offset++) begin
      int unsigned index;
      index = (int'(other_rr) + offset) % (PORTS + 1);
      if (other_want[index] && !other_any) begin
        other_any  = 1'b1;
        other_pick = index;
      end
    end
    use_port   = port_any && (!other_any || !port_last);

    read_grant = other_any && !use_port && (other_pick == 0);
    for (int port = 0; port < int'(PORTS); port++) begin
      row_take[port]   = other_any && !use_port && (other_pick == 1 + port);
      fetch_take[port] = use_port && (port_pick == port);
      spill_take[port] = use_port && (port_pick == PORTS + port);
    end

    ram_enable = port_any || other_any;
    ram_write  = 1'b0;
    ram_addr   = {read_page, read_row};
    ram_wdata  = row_queue[0].data;
    for (int port = 0; port < int'(PORTS); port++) begin
      if (row_take[port]) begin
        ram_write = 1'b1;
        ram_addr  = {row_queue[port].page, row_queue[port].row};
        ram_wdata = row_queue[port].data;
      end
      if (spill_take[port]) begin
        ram_write = 1'b1;
        ram_addr  = {queues[port].tail, queues[port].tail_row};
        ram_wdata = spill_row[port];
      end
      if (fetch_take[port]) begin
        ram_addr = {queues[port].head, queues[port].head_row};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_rr       <= '0;
      other_rr      <= '0;
      port_last     <= 1'b0;
      alloc_rr      <= '0;
      fetch_pending <= '0;
    end else begin
      if (ram_enable) begin
        port_last <= (fetch_take != '0) || (spill_take != '0);
      end
      if ((fetch_take != '0) || (spill_take != '0)) begin
        port_rr <= PORT_SEL_W'((32'(port_rr) + 1) % (2 * PORTS));
      end
      if (read_grant || (row_take != '0)) begin
        other_rr <= OTHER_SEL_W'((32'(other_rr) + 1) % (PORTS + 1));
      end
      if (alloc_grant != '0) begin
        alloc_rr <= USER_W'((32'(alloc_rr) + 1) % USERS);
      end
      fetch_pending <= fetch_take;
    end
  end

  assign fetch_done = fetch_pending;
  assign fetch_row  = ram_rdata;

  hfh_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(ROW_DATA_W)
  ) u_rows (
      .clk   (clk),
      .enable(ram_enable),
      .write (ram_write),
      .addr  (ram_addr),
      .wdata (ram_wdata),
      .rdata (ram_rdata)
  );

  // OWNERS AND LINKS
  // Relabels apply in order, so a run can move down and be admitted in one operation.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int page = 0; page < int'(PAGES); page++) begin
        owners[page] <= '{kind: OWN_FREE, id: '0};
      end
    end else begin
      for (int page = 0; page < int'(PAGES); page++) begin
        owner_t owner;
        owner = owners[page];
        for (int index = 0; index < 3; index++) begin
          if (relabel_valid[index] && owner == relabels[index].from) begin
            owner = relabels[index].to;
          end
        end
        if (page_freed_valid && read_page == page_t'(page)) begin
          owner = '{kind: OWN_FREE, id: '0};
        end
        for (int port = 0; port < int'(PORTS); port++) begin
          if (queue_free[port] && queues[port].head == page_t'(page)) begin
            owner = '{kind: OWN_FREE, id: '0};
          end
        end
        for (int user = 0; user < int'(USERS); user++) begin
          if (alloc_grant[user] && alloc_page == page_t'(page)) begin
            owner = (user < int'(PORTS)) ?
                writer_owner(2'(user), control[user].gen) : '{kind: OWN_QUEUED, id: '0};
          end
        end
        owners[page] <= owner;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < int'(PORTS); port++) begin
      if (alloc_grant[port] && control[port].state == WRITER_ACTIVE) begin
        link_table[writers[port].page] <= alloc_page;
      end
      if (alloc_grant[PORTS+port] && flags[port].has_page) begin
        link_table[queues[port].tail] <= alloc_page;
      end
    end
    for (int index = 0; index < 2; index++) begin
      if (link_valid[index]) begin
        link_table[links[index].page] <= links[index].target;
      end
    end
  end

  // RELEASES
  // The descriptor row of a packet still on its way to the RAM is waited for.
  always_comb begin
    desc_waits = 1'b0;
    for (int port = 0; port < int'(PORTS); port++) begin
      if ((row_valid[port] && row_queue[port].page == read_page && row_queue[port].row == '0) ||
          (control[port].state == WRITER_CLOSE && writers[port].first == read_page)) begin
        desc_waits = 1'b1;
      end
    end
  end

  assign read_link = link_table[read_page];

  hfh_arb_release #(
      .CFG(CFG)
  ) u_release (
      .clk               (clk),
      .rst_n             (rst_n),
      .park_valid        (park_valid),
      .parks             (parks),
      .park_free         (park_free),
      .session_sent_valid(session_sent_valid),
      .session_sent      (session_sent),
      .serving           (serving),
      .advance_valid     (advance_valid),
      .advance_channel   (advance_channel),
      .read_request      (read_request),
      .read_grant        (read_grant),
      .read_page         (read_page),
      .read_row          (read_row),
      .read_data         (ram_rdata),
      .read_link         (read_link),
      .desc_waits        (desc_waits),
      .release_valid     (release_valid),
      .release_ready     (release_ready),
      .release_beat      (release_beat),
      .skip_valid        (skip_valid),
      .skip_channel      (skip_channel),
      .page_freed_valid  (page_freed_valid),
      .page_freed_channel(page_freed_channel)
  );

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(alloc_grant))
  else $error("hfh_arb_buffer: two pages granted in one cycle");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {read_grant, row_take, spill_take, fetch_take}
  ))
  else $error("hfh_arb_buffer: two RAM accesses in one cycle");
`endif

endmodule
