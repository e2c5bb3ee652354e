// Ahead buffer: 16 KiB of 256-bit single-port RAM in linked pages, its writers, parking and releases.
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
  localparam int unsigned CHAN_IDX_W = clog2_min1(CHANNELS);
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

  typedef struct packed {
    logic  valid;
    logic  ready;
    logic  busy;   // being read
    park_t item;
  } park_entry_t;

  typedef enum logic [1:0] {
    READ_IDLE = 2'd0,
    READ_DESC = 2'd1,
    READ_DATA = 2'd2
  } read_state_e;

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

  // PARKING
  park_entry_t park_table[PARK_ENTRIES];
  logic [PARK_ENTRIES-1:0] park_ready_mask;
  logic pick_any;
  logic [PARK_W-1:0] pick;
  logic [PARK_W-1:0] pick_rr;
  logic [PARK_W-1:0] engine_slot[2];

  // READER
  read_state_e read_state;
  logic read_request;
  logic read_pending;
  logic take_item;
  // The page count of an item is for the engine's release count only
  /* verilator lint_off UNUSEDSIGNAL */
  park_t item;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PARK_W-1:0] read_slot;
  chan_t read_channel;
  ticket_t read_ticket;
  page_t read_page;
  row_t read_row;
  logic read_follow;  // the next row is on the page linked from this one
  logic follow_now;
  logic [6:0] read_packets;
  stored_desc_t read_desc;
  pos_t read_left;
  logic read_first;
  logic desc_waits;
  logic [ROW_DATA_W-1:0] row_data;
  logic [1:0] row_beats;
  logic row_index;
  logic token_valid;
  src_beat_t token_beat;
  logic beat_go;
  logic packet_end;
  logic read_yield;
  logic read_done;
  logic free_read_page;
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
        if (free_read_page && read_page == page_t'(page)) begin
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

  // PARKING
  // An item becomes ready when its ticket is the channel's turn, checked at entry and on every
  // advance.
  always_comb begin
    logic found;
    park_free = '0;
    for (int index = 0; index < int'(PARK_ENTRIES); index++) begin
      park_free = park_free + 5'(!park_table[index].valid);
    end
    engine_slot[0] = '0;
    engine_slot[1] = '0;
    for (int index = PARK_ENTRIES - 1; index >= 0; index--) begin
      if (!park_table[index].valid) begin
        engine_slot[0] = PARK_W'(index);
      end
    end
    found = 1'b0;
    for (int index = 0; index < int'(PARK_ENTRIES); index++) begin
      if (!park_table[index].valid && PARK_W'(index) != engine_slot[0] && !found) begin
        engine_slot[1] = PARK_W'(index);
        found = 1'b1;
      end
    end
    for (int index = 0; index < int'(PARK_ENTRIES); index++) begin
      park_ready_mask[index] = park_table[index].valid && park_table[index].ready &&
          !park_table[index].busy;
    end
    // Round robin over ready items, so one long run does not hold the others back
    pick_any = 1'b0;
    pick     = pick_rr;
    for (int offset = PARK_ENTRIES - 1; offset >= 0; offset--) begin
      if (park_ready_mask[PARK_W'(int'(pick_rr)+offset)]) begin
        pick_any = 1'b1;
        pick     = PARK_W'(int'(pick_rr) + offset);
      end
    end
  end

  function automatic logic ready_now(input chan_t channel, input ticket_t ticket,
                                     input ticket_t turn, input logic [1:0] adv,
                                     input chan_t adv_chan[2]);
    logic result;
    result = (turn == ticket);
    for (int index = 0; index < 2; index++) begin
      if (adv[index] && adv_chan[index] == channel && turn + 1'b1 == ticket) begin
        result = 1'b1;
      end
    end
    return result;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < int'(PARK_ENTRIES); index++) begin
        park_table[index].valid <= 1'b0;
        park_table[index].ready <= 1'b0;
        park_table[index].busy  <= 1'b0;
      end
      pick_rr <= '0;
    end else begin
      for (int index = 0; index < int'(PARK_ENTRIES); index++) begin
        for (int adv = 0; adv < 2; adv++) begin
          if (advance_valid[adv] && park_table[index].valid &&
              park_table[index].item.channel == advance_channel[adv] &&
              serving[advance_channel[adv][CHAN_IDX_W-1:0]] + 1'b1 == park_table[index].item.ticket)
          begin
            park_table[index].ready <= 1'b1;
          end
        end
      end
      if (take_item) begin
        park_table[pick].busy <= 1'b1;
        pick_rr               <= pick + 1'b1;
        if (item.kind != PARK_LIST) begin
          park_table[pick].valid <= 1'b0;
        end
      end
      // A run of several packets goes back to its place after each one
      if (read_yield) begin
        park_table[read_slot].busy         <= 1'b0;
        park_table[read_slot].item.page    <= link_table[read_page];
        park_table[read_slot].item.packets <= read_packets - 1'b1;
      end
      if (read_done) begin
        park_table[read_slot].valid <= 1'b0;
        park_table[read_slot].busy  <= 1'b0;
      end
      for (int index = 0; index < 2; index++) begin
        if (park_valid[index]) begin
          park_table[engine_slot[index]].valid <= 1'b1;
          park_table[engine_slot[index]].busy <= 1'b0;
          park_table[engine_slot[index]].item <= parks[index];
          park_table[engine_slot[index]].ready <= ready_now(
              parks[index].channel,
              parks[index].ticket,
              serving[parks[index].channel[CHAN_IDX_W-1:0]],
              advance_valid,
              advance_channel
          );
        end
      end
    end
  end

  // READER
  // One packet at a time. A row is read when the row register empties, and leaves as two beats.
  // A descriptor row still on its way to the RAM is waited for.
  assign item      = park_table[pick].item;
  assign take_item = (read_state == READ_IDLE) && pick_any && !token_valid && (row_beats == '0);

  always_comb begin
    desc_waits = 1'b0;
    for (int port = 0; port < int'(PORTS); port++) begin
      if ((row_valid[port] && row_queue[port].page == read_page && row_queue[port].row == '0) ||
          (control[port].state == WRITER_CLOSE && writers[port].first == read_page)) begin
        desc_waits = 1'b1;
      end
    end
  end

  assign read_left = read_desc.bytes;
  assign follow_now = (read_state == READ_DATA) && read_follow && (row_beats == '0) && !read_pending;

  always_comb begin
    read_request = 1'b0;
    if (read_state == READ_DESC && !read_pending && !desc_waits) begin
      read_request = 1'b1;
    end else if (read_state == READ_DATA && !read_pending && !read_follow &&
                 read_left > pos_t'(row_beats) * 16 &&
                 (row_beats == '0 || (row_beats == 2'd1 && beat_go))) begin
      read_request = 1'b1;
    end
  end

  assign beat_go    = (row_beats != '0) && release_ready && !token_valid;
  assign packet_end = beat_go && (read_left <= pos_t'(16));
  assign read_yield = (read_state == READ_DATA) && packet_end && (read_packets != 7'd1);
  assign read_done  = (read_state == READ_DATA) && packet_end && (read_packets == 7'd1);

  // A page is freed when the reader leaves it or its packet ends in it
  assign free_read_page = follow_now || packet_end;
  assign page_freed_valid   = free_read_page;
  assign page_freed_channel = read_channel;

  always_comb begin
    src_beat_t beat;
    beat              = '0;
    beat.channel      = read_channel;
    beat.ticket       = read_ticket;
    beat.beat.source  = 3'(DEFERRED_SOURCE);
    beat.beat.first   = read_first;
    beat.beat.desc    = read_desc.desc;
    beat.beat.data    = row_index ? row_data[ROW_DATA_W-1:MRG_DATA_W] : row_data[MRG_DATA_W-1:0];
    beat.beat.bytes   = (read_left >= pos_t'(16)) ? 5'd16 : 5'(read_left);
    beat.beat.last    = (read_left <= pos_t'(16));
    beat.beat.aborted = beat.beat.last && read_desc.aborted;
    beat.reported     = beat.beat.last && read_desc.reported;
    beat.advance      = beat.beat.last && (read_packets == 7'd1);
    release_valid     = token_valid || (row_beats != '0);
    release_beat      = token_valid ? token_beat : beat;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_state         <= READ_IDLE;
      read_pending       <= 1'b0;
      read_follow        <= 1'b0;
      row_beats          <= '0;
      row_index          <= 1'b0;
      token_valid        <= 1'b0;
      skip_valid         <= 1'b0;
      session_sent_valid <= 1'b0;
    end else begin
      skip_valid         <= 1'b0;
      session_sent_valid <= 1'b0;
      read_pending       <= read_grant;
      if (token_valid && release_ready) begin
        token_valid <= 1'b0;
      end
      if (read_grant && read_state == READ_DATA && read_row == row_t'(PAGE_ROWS - 1)) begin
        read_follow <= 1'b1;
      end
      if (follow_now) begin
        read_follow <= 1'b0;
      end

      unique case (read_state)
        READ_IDLE: begin
          if (take_item) begin
            read_follow <= 1'b0;
            unique case (item.kind)
              PARK_LIST: read_state <= READ_DESC;
              PARK_TOKEN: begin
                token_valid        <= 1'b1;
                session_sent_valid <= (item.token_kind == TOKEN_SESSION);
              end
              default:   skip_valid <= 1'b1;
            endcase
          end
        end

        READ_DESC: begin
          if (read_pending) begin
            read_state <= READ_DATA;
          end
        end

        READ_DATA: begin
          if (read_pending) begin
            row_beats <= (read_left > pos_t'(16)) ? 2'd2 : 2'd1;
            row_index <= 1'b0;
          end else if (beat_go) begin
            row_beats <= row_beats - 1'b1;
            row_index <= 1'b1;
            if (packet_end) begin
              row_beats   <= '0;
              read_follow <= 1'b0;
              read_state  <= READ_IDLE;
            end
          end
        end

        default: read_state <= READ_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (take_item) begin
      read_slot                       <= pick;
      read_channel                    <= item.channel;
      read_ticket                     <= item.ticket;
      read_page                       <= item.page;
      read_row                        <= '0;
      read_packets                    <= item.packets;
      token_beat                      <= '0;
      token_beat.channel              <= item.channel;
      token_beat.ticket               <= item.ticket;
      token_beat.advance              <= 1'b1;
      token_beat.beat.source          <= 3'(DEFERRED_SOURCE);
      token_beat.beat.first           <= 1'b1;
      token_beat.beat.last            <= 1'b1;
      token_beat.beat.desc.token      <= 1'b1;
      token_beat.beat.desc.token_kind <= item.token_kind;
      token_beat.beat.desc.channel    <= item.channel;
      token_beat.beat.desc.first_seq  <= item.seq;
      session_sent                    <= item.channel;
      skip_channel                    <= item.channel;
    end
    if (read_grant) begin
      read_row <= read_row + 1'b1;
    end
    if (follow_now) begin
      read_page <= link_table[read_page];
    end
    if (read_state == READ_DESC && read_pending) begin
      read_desc  <= stored_desc_t'(ram_rdata[$bits(stored_desc_t)-1:0]);
      read_first <= 1'b1;
    end
    if (read_state == READ_DATA && read_pending) begin
      row_data <= ram_rdata;
    end
    if (beat_go) begin
      read_first      <= 1'b0;
      read_desc.bytes <= (read_left > pos_t'(16)) ? read_left - pos_t'(16) : '0;
      if (packet_end) begin
        read_packets <= read_packets - 1'b1;
        read_page    <= link_table[read_page];
        read_row     <= '0;
      end
    end
  end

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n) park_valid[0] |-> !park_table[engine_slot[0]].valid)
  else $error("hfh_arb_buffer: engine item without a free parking place");
  assert property (@(posedge clk) disable iff (!rst_n)
                   park_valid[1] |-> !park_table[engine_slot[1]].valid && engine_slot[1] != engine_slot[0])
  else $error("hfh_arb_buffer: second engine item without a free parking place");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(alloc_grant))
  else $error("hfh_arb_buffer: two pages granted in one cycle");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {read_grant, row_take, spill_take, fetch_take}
  ))
  else $error("hfh_arb_buffer: two RAM accesses in one cycle");
  assert property (@(posedge clk) disable iff (!rst_n) release_valid && !release_ready |=>
                   release_valid && $stable(
      release_beat
  ))
  else $error("hfh_arb_buffer: release beat changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) read_grant |-> read_state != READ_IDLE)
  else $error("hfh_arb_buffer: row read with no item");
  assert property (@(posedge clk) disable iff (!rst_n)
                   read_pending && read_state == READ_DATA |-> row_beats == '0)
  else $error("hfh_arb_buffer: row read over one still leaving");
`endif

endmodule
