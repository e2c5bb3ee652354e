// Deferred item queue and the reader that sends its packets from the page RAM.
module hfh_arb_reader #(
    parameter  int unsigned PORTS        = 4,
    localparam int unsigned DEFER_FREE_W = $clog2(hfh_arb_pkg::DEFER_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Deferred items from the engine
    input  logic                     [             1:0] defer_push,
    input  hfh_arb_pkg::defer_item_t                    defer_item[2],
    output logic                     [DEFER_FREE_W-1:0] defer_free,

    // Store writers
    input hfh_arb_pkg::writer_status_t writer_status[PORTS],
    input logic [4:0] writer_last_bytes[PORTS],
    input logic [PORTS-1:0] writer_aborted,
    input logic [hfh_arb_pkg::PAGES-1:0] ended,  // packet-end entry written

    // Kept-range, packet-start and packet-end tables, by first page
    output logic                      table_read,
    output hfh_arb_pkg::page_t        table_page,
    input  hfh_arb_pkg::keep_t        keep_data,
    input  hfh_pkg::time_t            stamp_data,
    input  logic                [3:0] lead_data,
    input  hfh_arb_pkg::beats_t       end_beats,
    input  logic                [4:0] end_last_bytes,
    input  logic                      end_aborted,

    // Page RAM
    output logic                               ram_request,
    input  logic                               ram_grant,
    output logic [hfh_arb_pkg::ROW_ADDR_W-1:0] ram_addr,
    input  logic [hfh_arb_pkg::ROW_DATA_W-1:0] ram_rdata,

    // Links and the free list
    output hfh_arb_pkg::page_t link_page,
    input  logic               link_ready,
    input  hfh_arb_pkg::page_t link_next,
    output logic               spent_valid,
    output hfh_arb_pkg::page_t spent_page,
    input  logic               spent_ready,

    // Deferred source of the merge
    output logic                   deferred_valid,
    input  logic                   deferred_ready,
    output hfh_arb_pkg::src_beat_t deferred
);

  import hfh_pkg::*;
  import hfh_arb_pkg::*;

  localparam int unsigned SLOT_W = $clog2(DEFER_DEPTH);
  localparam int unsigned BANK_DEPTH = DEFER_DEPTH / 2;
  localparam int unsigned ITEM_W = $bits(defer_item_t);
  localparam logic [4:0] FULL_BEAT = 5'(MRG_BYTES);

  typedef enum logic [2:0] {
    READ_IDLE  = 3'd0,
    READ_FETCH = 3'd1,  // item on its way out of the queue
    READ_WAIT  = 3'd2,  // tables read, packet not yet started by its writer
    READ_DESC  = 3'd3,  // table words out
    READ_ROWS  = 3'd4,
    READ_LINK  = 3'd5   // a release goes on along the last page's link
  } read_state_e;

  // ITEM QUEUE
  // Two banks of eight take the even and odd slots, so two pushes land in one cycle.
  logic        [SLOT_W-1:0] write_slot;
  logic        [SLOT_W-1:0] read_slot;
  logic        [SLOT_W-1:0] second_slot;
  logic        [       1:0] bank_write;
  logic        [SLOT_W-2:0] bank_write_addr[2];
  defer_item_t              bank_wdata     [2];
  logic        [ITEM_W-1:0] bank_rdata     [2];
  logic                     fetch_bank;
  logic                     fetch;
  defer_item_t              fetched;

  assign second_slot = write_slot + SLOT_W'(defer_push[0]);
  assign fetched     = bank_rdata[fetch_bank];

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      if (defer_push[0] && write_slot[0] == 1'(bank)) begin
        bank_write[bank]      = 1'b1;
        bank_write_addr[bank] = write_slot[SLOT_W-1:1];
        bank_wdata[bank]      = defer_item[0];
      end else begin
        bank_write[bank]      = defer_push[1] && second_slot[0] == 1'(bank);
        bank_write_addr[bank] = second_slot[SLOT_W-1:1];
        bank_wdata[bank]      = defer_item[1];
      end
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    hfh_ram_rf #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(ITEM_W)
    ) u_items (
        .write_clk (clk),
        .write     (bank_write[bank]),
        .write_addr(bank_write_addr[bank]),
        .wdata     (bank_wdata[bank]),
        .read_clk  (clk),
        .read      (fetch && read_slot[0] == 1'(bank)),
        .read_addr (read_slot[SLOT_W-1:1]),
        .rdata     (bank_rdata[bank])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_slot <= '0;
      read_slot  <= '0;
      defer_free <= DEFER_FREE_W'(DEFER_DEPTH);
      fetch_bank <= 1'b0;
    end else begin
      write_slot <= write_slot + SLOT_W'(defer_push[0]) + SLOT_W'(defer_push[1]);
      read_slot <= read_slot + SLOT_W'(fetch);
      defer_free <= defer_free + DEFER_FREE_W'(fetch) - DEFER_FREE_W'(defer_push[0]) -
          DEFER_FREE_W'(defer_push[1]);
      if (fetch) begin
        fetch_bank <= read_slot[0];
      end
    end
  end

  // READER STATE
  read_state_e                     state;
  defer_kind_e                     item_kind;
  chan_t                           item_channel;
  ticket_t                         item_ticket;
  port_t                           item_port;
  logic           [      PAGE_W:0] packets_left;
  page_t                           first_page;
  page_t                           page;
  row_t                            row;
  logic                            page_done;  // every row of the page has been read
  logic                            follow;  // beats counted from the writer's status
  logic                            use_table;  // packet end read from the table
  beats_t                          avail;  // beats in the RAM
  logic                            final_beats;  // avail is the packet's length
  logic           [           4:0] last_bytes;
  logic                            aborted;
  beats_t                          next_beat;  // first beat of the next row to read
  beats_t                          out_beat;  // next beat to send
  logic                            read_pending;
  logic                            retry;  // the last row read was dropped
  logic           [ROW_DATA_W-1:0] row_data;
  logic           [           1:0] row_valid;  // beats of row_data still to send, low half first

  writer_status_t                  status;
  logic                            match;
  logic                            start;
  logic                            more_rows;
  logic                            leave;
  logic                            not_last;
  logic                            is_last;
  logic                            take;
  logic           [           1:0] taken;
  logic                            room;
  beats_t                          row_beats;

  assign fetch = (state == READ_IDLE) && (defer_free != DEFER_FREE_W'(DEFER_DEPTH));

  assign status = writer_status[item_port];
  // A writer whose first page was taken again names an older packet. Once followed, a packet
  // keeps its writer until the end is seen, because the writer starts nothing new before that.
  assign match = (item_kind == DEFER_PACKET) && status.active && (status.first_page == first_page);
  assign start = ended[first_page] || match;

  assign table_read = (state == READ_WAIT);
  assign table_page = first_page;

  assign more_rows = (next_beat < avail);
  assign leave = (state == READ_ROWS) && page_done && more_rows && !spent_valid && link_ready;
  assign link_page = page;

  // ROW READS
  // A row is read while the previous one still has beats to send, so a beat can leave every
  // cycle. Data that finds the row register still occupied is dropped, and the row is read
  // again once the register is empty.
  assign ram_request = (state == READ_ROWS) && !read_pending && !page_done && more_rows &&
      (!retry || row_valid == 2'b00);
  assign ram_addr = {page, row};
  assign row_beats = (avail - next_beat >= beats_t'(2)) ? beats_t'(2) : beats_t'(1);

  // BEATS OUT
  // A beat goes out once it is known not to be the last, or the packet's end is known.
  assign not_last = (out_beat + 1'b1 < avail);
  assign is_last = final_beats && (out_beat + 1'b1 == avail);
  assign deferred_valid = (state == READ_ROWS) && (|row_valid) &&
      (not_last || (is_last && !spent_valid));
  assign take = deferred_valid && deferred_ready;
  assign taken = take ? (row_valid[0] ? 2'b01 : 2'b10) : 2'b00;
  assign room = ((row_valid & ~taken) == 2'b00);

  // The descriptor is taken from the tables' outputs, which hold until the next packet's read
  always_comb begin
    deferred = '0;
    deferred.beat.first = (out_beat == '0);
    deferred.beat.last = is_last;
    deferred.beat.aborted = is_last && aborted;
    deferred.beat.lead = (out_beat == '0) ? lead_data : 4'd0;
    deferred.beat.bytes = is_last ? last_bytes : FULL_BEAT;
    deferred.beat.data          = row_valid[0] ? row_data[MRG_DATA_W-1:0] :
        row_data[ROW_DATA_W-1:MRG_DATA_W];
    deferred.beat.desc.channel = keep_data.channel;
    deferred.beat.desc.template_id = keep_data.template_id;
    deferred.beat.desc.origin = keep_data.origin;
    deferred.beat.desc.epoch = keep_data.epoch;
    deferred.beat.desc.first_seq = keep_data.first_seq;
    deferred.beat.desc.skip = keep_data.skip;
    deferred.beat.desc.count = keep_data.count;
    deferred.beat.desc.venue = keep_data.venue;
    deferred.beat.desc.key_kind = keep_data.key_kind;
    deferred.beat.desc.every_change = keep_data.every_change;
    deferred.beat.desc.stamp = stamp_data;
    deferred.ticketed = 1'b1;
    deferred.ticket = item_ticket;
    deferred.channel = item_channel;
    deferred.item_last = is_last && (packets_left == (PAGE_W + 1)'(1));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= READ_IDLE;
      item_kind    <= DEFER_RELEASE;
      item_channel <= '0;
      item_ticket  <= '0;
      item_port    <= '0;
      packets_left <= '0;
      first_page   <= '0;
      page         <= '0;
      row          <= '0;
      page_done    <= 1'b0;
      follow       <= 1'b0;
      use_table    <= 1'b0;
      avail        <= '0;
      final_beats  <= 1'b0;
      last_bytes   <= '0;
      aborted      <= 1'b0;
      next_beat    <= '0;
      out_beat     <= '0;
      read_pending <= 1'b0;
      retry        <= 1'b0;
      row_valid    <= '0;
      spent_valid  <= 1'b0;
      spent_page   <= '0;
    end else begin
      read_pending <= ram_grant;
      if (spent_valid && spent_ready) begin
        spent_valid <= 1'b0;
      end

      // Progress of a packet still being written
      if (follow || (state == READ_WAIT && match)) begin
        avail       <= status.beats;
        final_beats <= status.done;
        last_bytes  <= writer_last_bytes[item_port];
        aborted     <= writer_aborted[item_port];
      end
      if (follow && status.done) begin
        follow <= 1'b0;
      end

      case (state)
        READ_IDLE: begin
          if (fetch) begin
            state <= READ_FETCH;
          end
        end

        READ_FETCH: begin
          item_kind    <= fetched.kind;
          item_channel <= fetched.channel;
          item_ticket  <= fetched.ticket;
          item_port    <= fetched.port;
          first_page   <= fetched.first_page;
          packets_left <= (fetched.kind == DEFER_RELEASE) ? fetched.packets : (PAGE_W + 1)'(1);
          state        <= READ_WAIT;
        end

        READ_WAIT: begin
          if (start) begin
            follow    <= match && !status.done;
            use_table <= !match;
            state     <= READ_DESC;
          end
        end

        READ_DESC: begin
          if (use_table) begin
            avail       <= end_beats;
            final_beats <= 1'b1;
            last_bytes  <= end_last_bytes;
            aborted     <= end_aborted;
          end
          page      <= first_page;
          row       <= '0;
          page_done <= 1'b0;
          next_beat <= '0;
          out_beat  <= '0;
          state     <= READ_ROWS;
        end

        READ_LINK: begin
          if (link_ready && !spent_valid) begin
            spent_valid <= 1'b1;
            spent_page  <= page;
            first_page  <= link_next;
            state       <= READ_WAIT;
          end
        end

        default: begin
          if (read_pending) begin
            retry <= !room;
          end
          if (read_pending && room) begin
            row_valid <= (row_beats == beats_t'(2)) ? 2'b11 : 2'b01;
            next_beat <= next_beat + row_beats;
            row       <= row + 1'b1;
            page_done <= (row == row_t'(PAGE_ROWS - 1));
          end else begin
            row_valid <= row_valid & ~taken;
          end

          if (leave) begin
            spent_valid <= 1'b1;
            spent_page  <= page;
            page        <= link_next;
            page_done   <= 1'b0;
          end

          if (take) begin
            out_beat <= out_beat + 1'b1;
          end

          // Packet end: the last page is given back, in a release only once its link is read
          if (take && is_last) begin
            follow <= 1'b0;
            if (packets_left == (PAGE_W + 1)'(1)) begin
              spent_valid <= 1'b1;
              spent_page  <= page;
              state       <= READ_IDLE;
            end else begin
              packets_left <= packets_left - 1'b1;
              state        <= READ_LINK;
            end
          end
        end
      endcase
    end
  end

  // ROW DATA
  always_ff @(posedge clk) begin
    if (state == READ_ROWS && read_pending && room) begin
      row_data <= ram_rdata;
    end
  end

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n)
      defer_free >= DEFER_FREE_W'(defer_push[0]) + DEFER_FREE_W'(defer_push[1]))
  else $error("hfh_arb_reader: deferred queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n)
      deferred_valid && !deferred_ready |=> deferred_valid && $stable(
      deferred
  ))
  else $error("hfh_arb_reader: deferred beat changed before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n) follow |-> status.first_page == first_page)
  else $error("hfh_arb_reader: the writer moved on before its packet end was seen");
  assert property (@(posedge clk) disable iff (!rst_n) read_pending |-> state == READ_ROWS)
  else $error("hfh_arb_reader: row data came outside a packet");
  assert property (@(posedge clk) disable iff (!rst_n)
      state == READ_WAIT && item_kind == DEFER_RELEASE |-> start)
  else $error("hfh_arb_reader: a released packet has no packet end");
  assert property (@(posedge clk) disable iff (!rst_n) final_beats |-> avail != '0)
  else $error("hfh_arb_reader: a stored packet without beats");
  assert property (@(posedge clk) disable iff (!rst_n)
      state == READ_FETCH |-> fetched.kind != DEFER_RELEASE ||
      fetched.packets != '0)
  else $error("hfh_arb_reader: a release of no packets");
`endif

endmodule
