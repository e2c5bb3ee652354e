// Page links and the free list threaded through them.
module hfh_arb_pages (
    input logic clk,
    input logic rst_n,

    // Head of the free list
    output logic                free_valid,
    output hfh_arb_pkg::page_t  free_page,
    output hfh_arb_pkg::pages_t free_count,
    input  logic                take,

    // Pages given back
    input logic                 spent_valid,   // a page the reader left
    input hfh_arb_pkg::page_t   spent_page,
    input logic                 splice_valid,
    input hfh_arb_pkg::splice_t splice,

    // Link writes
    input logic               writer_link_valid,  // a writer takes free_page after this page
    input hfh_arb_pkg::page_t writer_link_page,
    input logic               link_valid,
    input hfh_arb_pkg::link_t link,

    // Link read for the reader
    input  hfh_arb_pkg::page_t read_page,
    output logic               read_ready,  // the free list is not reading a link this cycle
    output hfh_arb_pkg::page_t read_link
);

  import hfh_arb_pkg::*;

  page_t  links           [PAGES];
  page_t  tail;

  logic   append;
  page_t  append_first;
  page_t  append_last;
  pages_t append_pages;
  logic   emptied;
  pages_t count_next;
  logic   link_write;
  page_t  link_write_page;
  page_t  link_write_next;

  // ORDER IN A CYCLE
  // The take comes first, then the append, so a page given back is taken a cycle later at the
  // earliest. The reader holds its page back while a splice is on, so one append a cycle suffices.
  assign append       = spent_valid || splice_valid;
  assign append_first = splice_valid ? splice.first_page : spent_page;
  assign append_last  = splice_valid ? splice.last_page : spent_page;
  assign append_pages = splice_valid ? splice.pages : pages_t'(1);
  assign emptied      = (free_count == '0) || (free_count == pages_t'(1) && take);
  assign count_next   = free_count - pages_t'(take) + (append ? append_pages : '0);

  // One link read a cycle, the free list's own first
  assign read_ready   = !take;
  assign read_link    = links[take?free_page : read_page];

  // HEAD, TAIL AND COUNT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_page  <= '0;
      tail       <= page_t'(PAGES - 1);
      free_count <= pages_t'(PAGES);
      free_valid <= 1'b1;
    end else begin
      free_count <= count_next;
      free_valid <= (count_next != '0);
      if (append && emptied) begin
        free_page <= append_first;
      end else if (take) begin
        free_page <= read_link;
      end
      if (append) begin
        tail <= append_last;
      end
    end
  end

  // LINKS
  // A writer takes a page only in a cycle without an engine link, so the two share a write port.
  // After reset every page is free, chained in page order.
  assign link_write      = link_valid || writer_link_valid;
  assign link_write_page = link_valid ? link.from_page : writer_link_page;
  assign link_write_next = link_valid ? link.to_page : free_page;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int page = 0; page < int'(PAGES); page++) begin
        links[page] <= page_t'(page + 1);
      end
    end else begin
      if (append && !emptied) begin
        links[tail] <= append_first;
      end
      if (link_write) begin
        links[link_write_page] <= link_write_next;
      end
    end
  end

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n) take |-> free_valid)
  else $error("hfh_arb_pages: page taken from an empty free list");
  assert property (@(posedge clk) disable iff (!rst_n) !(spent_valid && splice_valid))
  else $error("hfh_arb_pages: a spent page and a splice in one cycle");
  assert property (@(posedge clk) disable iff (!rst_n) splice_valid |-> splice.pages != '0)
  else $error("hfh_arb_pages: empty splice");
  assert property (@(posedge clk) disable iff (!rst_n)
      {1'b0, free_count} - {1'b0, pages_t'(take)} + (append ? {1'b0, append_pages} : '0) <=
      (PAGE_W + 2)'(PAGES))
  else $error("hfh_arb_pages: more pages given back than the buffer holds");
  assert property (@(posedge clk) disable iff (!rst_n) free_valid == (free_count != '0))
  else $error("hfh_arb_pages: free_valid disagrees with the count");
  assert property (@(posedge clk) disable iff (!rst_n) writer_link_valid |-> take)
  else $error("hfh_arb_pages: a writer linked a page it did not take");
  assert property (@(posedge clk) disable iff (!rst_n) !(writer_link_valid && link_valid))
  else $error("hfh_arb_pages: a writer link and an engine link in one cycle");
  assert property (@(posedge clk) disable iff (!rst_n)
      append && !emptied && link_write |-> link_write_page != tail)
  else $error("hfh_arb_pages: two links written to one page");
  assert property (@(posedge clk) disable iff (!rst_n)
      append && free_valid |-> append_first != free_page && append_last != free_page)
  else $error("hfh_arb_pages: a page given back while it heads the free list");
`endif

endmodule
