// Store writer of one port: beats paired into rows, pages taken and linked as the packet grows.
module hfh_arb_writer (
    input logic clk,
    input logic rst_n,

    // Stored beats from the port
    input  logic                     store_valid,
    output logic                     store_ready,
    input  hfh_arb_pkg::store_beat_t store,

    // First beat: head, stamp and lead go into tables by first page
    output logic start_request,
    input  logic start_grant,

    // End of a provisional store, sent with its head from the table
    output logic                  store_end_valid,
    input  logic                  store_end_ready,
    output hfh_arb_pkg::end_req_t store_end,        // without the head

    // Free list
    input  logic                free_valid,
    input  hfh_arb_pkg::pages_t free_count,
    input  hfh_arb_pkg::page_t  free_page,
    input  logic                page_take,     // the engine takes free_page
    output logic                page_request,
    input  logic                page_grant,
    output hfh_arb_pkg::page_t  link_page,     // its link becomes free_page on a grant

    // RAM and packet-end table
    output logic ram_request,
    input logic ram_grant,
    output logic ram_write,
    output logic [hfh_arb_pkg::ROW_ADDR_W-1:0] ram_addr,
    output logic [hfh_arb_pkg::ROW_DATA_W-1:0] ram_wdata,
    output logic end_write,  // taken with the grant
    output hfh_arb_pkg::beats_t end_beats,
    output logic [4:0] end_last_bytes,
    output logic end_aborted,

    // Progress for the deferred reader
    output hfh_arb_pkg::writer_status_t status,
    output logic [4:0] last_bytes,
    output logic aborted
);

  import hfh_pkg::*;
  import hfh_arb_pkg::*;

  localparam logic [4:0] FULL_BEAT = 5'(MRG_BYTES);

  // PACKET STATE
  logic                    open_packet;  // beats of the packet are still to come
  logic                    dropping;  // refused a page, the rest is consumed
  logic                    held;  // first beat of a row waits for its pair
  logic                    flush;  // the held beat is the packet's last
  logic                    end_only;  // packet end goes to the table without a row
  logic                    fresh_page;  // the next row starts a page not yet taken
  logic                    provisional;
  logic                    behind;
  logic                    no_page;
  logic                    end_pending;
  logic                    end_blocked;  // a provisional packet waits for the pending end
  page_t                   end_first;  // the pending end, kept while the next packet starts
  page_t                   end_last;
  pages_t                  end_pages;
  logic                    end_no_page;
  logic                    end_marked;
  page_t                   page;
  row_t                    row;
  pages_t                  pages;

  logic   [MRG_DATA_W-1:0] held_data;

  logic                    page_allowed;
  logic                    pairs;
  logic                    accept;
  logic                    hold_beat;
  logic                    write_done;
  beats_t                  write_beats;

  // A packet stored behind may start while the last packet's end waits for the engine. The
  // deferred reader can be waiting for it, and the engine for room in the deferred queue.
  assign end_blocked = end_pending && (store.end_kind == END_PROVISIONAL);

  // An ahead store leaves the reserve to in-sequence data
  assign page_allowed = behind ? free_valid : (free_count > pages_t'(RESERVE_PAGES));

  assign pairs = open_packet && !dropping && held;

  always_comb begin
    if (!open_packet) begin
      store_ready = !held && !end_only && !end_blocked && start_grant;
    end else if (dropping) begin
      store_ready = 1'b1;
    end else if (held) begin
      store_ready = ram_grant;
    end else if (fresh_page) begin
      store_ready = page_grant || !page_allowed;
    end else begin
      store_ready = 1'b1;
    end
  end

  assign accept = store_valid && store_ready;
  assign start_request = store_valid && !open_packet && !held && !end_only && !end_blocked;
  assign hold_beat = accept &&
      (!open_packet || (!dropping && !held && (!fresh_page || page_grant)));
  assign page_request = store_valid && open_packet && !dropping && !held && fresh_page &&
      page_allowed;
  assign link_page = page;

  // ROW WRITES
  // The pair's first beat sits in the low half. A flushed row carries whatever the port drives
  // in the high half, which the reader never sends.
  assign ram_request = (store_valid && pairs) || flush || end_only;
  assign ram_write = !end_only;
  assign ram_addr = {page, row};
  assign ram_wdata = {store.data, held_data};

  assign end_write = flush || end_only || (pairs && store.last);
  assign write_beats = end_only ? 8'd0 : (flush ? 8'd1 : 8'd2);
  assign write_done = ram_grant && end_write;

  // A behind store refused a page ends on its last stored beat, a full one, marked aborted
  always_comb begin
    end_beats = status.beats + write_beats;
    if (end_only) begin
      end_last_bytes = FULL_BEAT;
      end_aborted    = 1'b1;
    end else if (flush) begin
      end_last_bytes = last_bytes;
      end_aborted    = aborted;
    end else begin
      end_last_bytes = store.bytes;
      end_aborted    = store.aborted;
    end
  end

  assign store_end_valid = end_pending;
  assign store_end = '{
          kind: END_PROVISIONAL,
          head: '0,
          aborted: end_marked,
          first_page: end_first,
          last_page: end_last,
          pages: end_pages,
          no_page: end_no_page
      };

  // CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_packet <= 1'b0;
      dropping    <= 1'b0;
      held        <= 1'b0;
      flush       <= 1'b0;
      end_only    <= 1'b0;
      fresh_page  <= 1'b0;
      provisional <= 1'b0;
      behind      <= 1'b0;
      no_page     <= 1'b0;
      end_pending <= 1'b0;
      end_first   <= '0;
      end_last    <= '0;
      end_pages   <= '0;
      end_no_page <= 1'b0;
      end_marked  <= 1'b0;
      page        <= '0;
      row         <= '0;
      pages       <= '0;
      aborted     <= 1'b0;
      last_bytes  <= '0;
      status      <= '0;
    end else begin
      if (store_end_valid && store_end_ready) begin
        end_pending <= 1'b0;
      end

      // The reader may give back the first page of a packet still being written. Once the engine
      // takes that page again, the status and the packet end no longer name this packet.
      if (page_take && free_page == status.first_page) begin
        status.active <= 1'b0;
      end

      // Row and table writes
      if (ram_grant) begin
        status.beats <= status.beats + write_beats;
        if (!end_only) begin
          row        <= row + 1'b1;
          fresh_page <= (row == row_t'(PAGE_ROWS - 1));
        end
        if (flush) begin
          held  <= 1'b0;
          flush <= 1'b0;
        end
        if (end_only) begin
          end_only   <= 1'b0;
          last_bytes <= FULL_BEAT;
          aborted    <= 1'b1;
        end
        if (write_done) begin
          status.done <= 1'b1;
        end
        if (write_done && provisional && !end_only) begin
          end_pending <= 1'b1;
          end_marked  <= end_aborted;
          end_first   <= status.first_page;
          end_last    <= page;
          end_pages   <= pages;
          end_no_page <= no_page;
        end
      end

      // Beats
      if (accept) begin
        if (!open_packet) begin
          open_packet <= !store.last;
          held        <= 1'b1;
          flush       <= store.last;
          dropping    <= 1'b0;
          fresh_page  <= 1'b0;
          no_page     <= 1'b0;
          provisional <= (store.end_kind == END_PROVISIONAL);
          behind      <= store.behind;
          page        <= store.page;
          row         <= '0;
          pages       <= pages_t'(1);
          last_bytes  <= store.bytes;
          aborted     <= store.aborted;
          status      <= '{active: 1'b1, first_page: store.page, beats: '0, done: 1'b0};
        end else if (dropping) begin
          if (store.last) begin
            open_packet <= 1'b0;
            dropping    <= 1'b0;
            if (provisional) begin
              aborted     <= store.aborted;
              end_pending <= 1'b1;
              end_marked  <= store.aborted;
              end_first   <= status.first_page;
              end_last    <= page;
              end_pages   <= pages;
              end_no_page <= 1'b1;
            end
          end
        end else if (held) begin
          held <= 1'b0;
          if (store.last) begin
            open_packet <= 1'b0;
            last_bytes  <= store.bytes;
            aborted     <= store.aborted;
          end
        end else if (fresh_page && !page_grant) begin
          open_packet <= !store.last;
          dropping    <= !store.last;
          no_page     <= 1'b1;
          end_only    <= behind;
          status.done <= !behind;
          if (store.last && provisional) begin
            aborted     <= store.aborted;
            end_pending <= 1'b1;
            end_marked  <= store.aborted;
            end_first   <= status.first_page;
            end_last    <= page;
            end_pages   <= pages;
            end_no_page <= 1'b1;
          end
        end else begin
          if (fresh_page) begin
            page       <= free_page;
            pages      <= pages + 1'b1;
            fresh_page <= 1'b0;
          end
          open_packet <= !store.last;
          held        <= 1'b1;
          flush       <= store.last;
          last_bytes  <= store.bytes;
          aborted     <= store.aborted;
        end
      end
    end
  end

  // PACKET DATA
  always_ff @(posedge clk) begin
    if (hold_beat) begin
      held_data <= store.data;
    end
  end

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n) accept && !open_packet |-> store.first)
  else $error("hfh_arb_writer: a packet began without its first beat");
  assert property (@(posedge clk) disable iff (!rst_n) accept && open_packet |-> !store.first)
  else $error("hfh_arb_writer: a first beat inside a packet");
  assert property (@(posedge clk) disable iff (!rst_n)
      store_valid && !store_ready |=> store_valid && $stable(
      store
  ))
  else $error("hfh_arb_writer: store beat changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) start_grant |-> start_request)
  else $error("hfh_arb_writer: start tables granted without a request");
  assert property (@(posedge clk) disable iff (!rst_n) page_grant |-> page_request)
  else $error("hfh_arb_writer: page granted without a request");
  assert property (@(posedge clk) disable iff (!rst_n) ram_grant |-> ram_request)
  else $error("hfh_arb_writer: RAM granted without a request");
  assert property (@(posedge clk) disable iff (!rst_n) ram_grant && ram_write && !end_only |->
      !dropping)
  else $error("hfh_arb_writer: a row written after a refused page");
  assert property (@(posedge clk) disable iff (!rst_n)
      store_end_valid && !store_end_ready |=> store_end_valid && $stable(
      store_end
  ))
  else $error("hfh_arb_writer: store end changed before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && !open_packet && end_pending && !store_end_ready |-> store.behind)
  else $error("hfh_arb_writer: a provisional packet started while an end waits");
  assert property (@(posedge clk) disable iff (!rst_n)
      page_take && !dropping && (open_packet || held) |-> free_page != page)
  else $error("hfh_arb_writer: the engine took a page this writer is filling");
`endif

endmodule
