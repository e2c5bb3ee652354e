// Internal types and sizes of the arbitration unit.
package hfh_arb_pkg;

  import hfh_pkg::*;

  // SIZES

  localparam int unsigned PAGES = 64;
  localparam int unsigned PAGE_W = 6;
  localparam int unsigned PAGE_ROWS = 8;
  localparam int unsigned ROW_IDX_W = 3;
  localparam int unsigned ROWS = PAGES * PAGE_ROWS;
  localparam int unsigned ROW_ADDR_W = PAGE_W + ROW_IDX_W;
  localparam int unsigned ROW_DATA_W = 2 * MRG_DATA_W;  // two merge beats
  localparam int unsigned RESERVE_PAGES = 8;  // kept for in-sequence data
  localparam int unsigned AHEAD_SHARE = PAGES - RESERVE_PAGES;
  localparam int unsigned TICKET_W = 8;
  localparam int unsigned BEATS_W = 8;  // merge beats of one packet, a UDP payload fits in 92
  localparam int unsigned DEFER_DEPTH = 16;  // deferred items: releases and stored packets
  localparam int unsigned TOKEN_DEPTH = 8;
  localparam int unsigned PENDING_W = 5;  // deferred items and tokens outstanding per channel
  localparam int unsigned EVENT_DEPTH = 8;
  localparam int unsigned REPORT_RESERVE = 2;  // token slots and event pairs kept for reports
  localparam int unsigned ENGINE_STATS = 4;
  localparam int unsigned DEFERRED_SOURCE = 4;  // mrg_beat.source of releases, stored packets, replay
  localparam int unsigned TOKEN_SOURCE = 5;

  // Beat credits held for the deferred source after reset, and the part of them it may have
  // outstanding while a live packet is due
  localparam int unsigned DEFERRED_CREDITS = 6;
  localparam int unsigned DEFERRED_LIVE_CREDITS = 2;

  typedef logic [TICKET_W-1:0] ticket_t;
  typedef logic [PAGE_W-1:0] page_t;
  typedef logic [PAGE_W:0] pages_t;  // 0 to 64
  typedef logic [ROW_IDX_W-1:0] row_t;
  typedef logic [BEATS_W-1:0] beats_t;
  typedef logic [PENDING_W-1:0] pending_t;

  // CONFIGURATION

  // The fields of a channel's configuration that the unit reads
  typedef struct packed {
    logic        enable;
    arb_mode_e   arb_mode;
    tmpl_t       template_id;
    venue_t      venue;
    key_kind_e   key_kind;
    logic        every_change;
    logic [15:0] wait_window;
    logic [15:0] ahead_cap;
  } cfg_word_t;

  // PORT TO ENGINE

  // Header fields of a live packet, raised once the last of them has arrived, or at the
  // packet's last beat when it ends first (short)
  typedef struct packed {
    chan_t    channel;
    logic     line;         // 0 = A, 1 = B
    tmpl_t    template_id;  // the template the port captured with
    logic     short_packet;  // ended before its header fields
    seq_t     first;        // s, and the engine forms e = s + count itself
    count_t   count;
    session_t session;
  } head_t;

  typedef enum logic [1:0] {
    DECIDE_DROP    = 2'd0,  // consume the rest of the packet
    DECIDE_FORWARD = 2'd1,  // cut-through to the merge under its ticket
    DECIDE_STORE   = 2'd2,  // write the packet to the buffer from its first page on
    DECIDE_RETRY   = 2'd3   // raise the same header again: the hole it met was declared first
  } decide_e;

  // What the port, or its buffer writer, reports at the packet's last beat
  typedef enum logic [1:0] {
    END_NONE        = 2'd0,
    END_CONFIRM     = 2'd1,  // forwarded packet of an unconfirmed session: aborted or clean
    END_PROVISIONAL = 2'd2,  // stored packet decided again at its end (store writer reports)
    END_PREV_TAIL   = 2'd3   // dropped previous-session packet past the reported end
  } end_kind_e;

  // Engine to port, one per header, in header order of that port
  typedef struct packed {
    decide_e   action;
    end_kind_e end_kind;
    logic      behind;      // DECIDE_STORE with the kept range fixed now (stored behind)
    ticket_t   ticket;      // DECIDE_FORWARD and behind stores
    seq_t      first_seq;   // first kept sequence
    count_t    skip;        // messages framed and dropped ahead of first_seq
    count_t    count;       // kept messages
    logic      epoch;       // session generation of the channel, echoed in split reports
    venue_t    venue;
    key_kind_e key_kind;
    logic      every_change;
  } decision_t;

  // Packet end, from a port (END_CONFIRM, END_PREV_TAIL) or its store writer (END_PROVISIONAL)
  typedef struct packed {
    end_kind_e kind;
    head_t     head;
    logic      aborted;     // abort mark on the last beat
    page_t     first_page;  // END_PROVISIONAL: the stored packet
    page_t     last_page;
    pages_t    pages;
    logic      no_page;     // the writer was refused a page and the packet is incomplete
  } end_req_t;

  // Port to its store writer, one merge beat at a time
  typedef struct packed {
    logic                  first;     // opens the packet: page, head, end_kind, lead and stamp valid
    page_t                 page;      // first page, from the decision
    logic                  behind;    // kept range fixed at the header, may use the reserve
    end_kind_e             end_kind;  // END_PROVISIONAL, or END_NONE for a behind store
    head_t                 head;
    time_t                 stamp;
    logic [3:0]            lead;
    logic [MRG_DATA_W-1:0] data;
    logic [4:0]            bytes;     // end of the valid bytes, lead + 1 to 16 on a first beat
    logic                  last;
    logic                  aborted;   // with last
  } store_beat_t;

  // Store writer status, read by the deferred reader of a packet stored behind
  typedef struct packed {
    logic   active;      // a packet is being written
    page_t  first_page;  // names it
    beats_t beats;       // beats in the RAM so far
    logic   done;        // its last row is in the RAM: beats is final
  } writer_status_t;

  // End of a stored packet, written with its last row
  typedef struct packed {
    time_t      stamp;
    logic [3:0] lead;
    beats_t     beats;
    logic [4:0] last_bytes;
    logic       aborted;
  } pkt_end_t;

  // MERGE SOURCES

  // A beat offered to the merge with its place in the channel's order
  typedef struct packed {
    mrg_beat_t beat;        // source is set by the merge
    logic      ticketed;    // the first beat of the item waits for its ticket
    ticket_t   ticket;
    chan_t     channel;
    logic      item_last;   // the channel's serve count advances after this beat
  } src_beat_t;

  // ENGINE TO BUFFER

  typedef enum logic [1:0] {
    DEFER_RELEASE = 2'd0,  // a channel's run, packets chained page to page
    DEFER_PACKET  = 2'd1   // one packet stored behind, read while its writer fills it
  } defer_kind_e;

  // Deferred item, queued in decision order
  typedef struct packed {
    defer_kind_e kind;
    chan_t       channel;
    ticket_t     ticket;
    page_t       first_page;
    logic [PAGE_W:0] packets;  // DEFER_RELEASE: packets in the run
    port_t       port;         // DEFER_PACKET: the port whose writer stores it
  } defer_item_t;

  // Kept range of a stored packet, written by the engine when it is fixed
  typedef struct packed {
    chan_t     channel;
    origin_e   origin;
    tmpl_t     template_id;
    logic      epoch;
    seq_t      first_seq;
    count_t    skip;
    count_t    count;
    venue_t    venue;
    key_kind_e key_kind;
    logic      every_change;
  } keep_t;

  // Pages given back to the free list in one step: a run or an unused stored packet
  typedef struct packed {
    page_t  first_page;
    page_t  last_page;
    pages_t pages;
  } splice_t;

  // Stored packet appended to a channel's run: link the run's last page to the packet
  typedef struct packed {
    page_t from_page;  // last page of the run
    page_t to_page;    // first page of the packet
  } link_t;

  // Token for the token queue
  typedef struct packed {
    desc_t   desc;
    ticket_t ticket;
  } token_item_t;

  // Per-channel counts of the merge's item completions back to the engine
  typedef struct packed {chan_t channel;} item_done_t;

  // ENGINE PIPELINE

  typedef enum logic [2:0] {
    OP_HEAD    = 3'd0,
    OP_END     = 3'd1,
    OP_REPORT  = 3'd2,
    OP_DECLARE = 3'd3,
    OP_READ    = 3'd4
  } engine_op_e;

  // Results an operation may still produce, held beside it in S1 to S3
  typedef struct packed {
    logic       event_pair;
    logic       token;
    logic [1:0] defers;
  } engine_need_t;

  // One operation of the decision engine as it moves down the stages
  typedef struct packed {
    engine_op_e kind;
    port_t      port;
    chan_t      channel;
    logic       line;
    tmpl_t      template_id;
    logic       short_packet;
    seq_t       first;          // s, or k of a report
    seq_t       last;           // e
    count_t     count;
    session_t   session;
    end_kind_e  end_kind;
    logic       aborted;
    logic       no_page;
    page_t      first_page;
    page_t      last_page;
    pages_t     pages;
    logic       delivered_any;
    logic       malformed;
    logic       replay;
    logic       epoch;
    hole_id_t   hole_id;
  } engine_op_t;

  // Channel state word of the engine register file
  typedef struct packed {
    logic            started;
    logic            confirmed;
    logic            announced;
    logic            prev_valid;
    logic            lone_start;    // nothing else of the first start's session decided yet
    logic            prev_unheld;   // the previous session was replaced before it took hold
    logic            start_line;    // line of the packet that started the current session
    logic            epoch;
    session_t        session;
    session_t        prev_session;
    seq_t            prev_end;
    seq_t            base;
    seq_t            next;
    seq_t            high;
    hole_id_t        hole_id;
    logic            run_valid;
    seq_t            run_lo;
    seq_t            run_hi;
    page_t           run_first;
    page_t           run_last;
    pages_t          run_pages;
    logic [PAGE_W:0] run_packets;
    ticket_t         ticket;
  } chan_state_t;

  // Compares of S2, handed to the rules as single bits and short differences
  typedef struct packed {
    logic   s_lt_next;
    logic   s_eq_next;
    logic   e_lt_next;
    logic   e_eq_next;
    logic   e_lt_high;
    logic   e_eq_high;
    logic   s_gt_high;
    logic   hole;               // high > next
    logic   e_lt_run_lo;
    logic   e_eq_run_lo;
    logic   s_lt_run_lo;
    logic   s_gt_run_hi;
    logic   e_gt_run_hi;
    logic   high_gt_run_hi;
    logic   e_far_below;        // base - e >= 2^31
    logic   s_eq_base;
    logic   e_gt_prev_end;
    logic   s_lt_prev_end;
    logic   s_gt_prev_end;
    logic   current;
    logic   previous;
    logic   far_ahead;          // s - next >= 2^31
    logic   late;               // the hole's age has reached the wait window
    logic   hole_match;
    logic   cap_new;            // the packet alone reaches the ahead cap
    logic   cap_ext;            // the run with the packet appended reaches it
    pages_t run_pages_sum;
    count_t next_minus_s;
    count_t e_minus_next;
    count_t run_lo_minus_next;
    count_t run_hi_minus_s;
    count_t e_minus_run_hi;
    count_t prev_end_minus_s;
    count_t e_minus_prev_end;
  } engine_flags_t;

  // STATISTICS IDS

  function automatic logic [STAT_ID_W-1:0] chan_stat(input chan_t channel, input int unsigned index);
    return STAT_ID_W'(CHAN_STAT_BASE + 16 * int'(channel) + index);
  endfunction

  function automatic logic [STAT_ID_W-1:0] port_stat(input port_t port, input int unsigned index);
    return STAT_ID_W'(PORT_STAT_BASE + 16 * int'(port) + index);
  endfunction

endpackage
