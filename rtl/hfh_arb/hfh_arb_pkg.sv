// Internal types and sizes of the arbitration unit.
package hfh_arb_pkg;

  import hfh_pkg::*;

  // SIZES

  localparam int unsigned PAGES = 64;
  localparam int unsigned PAGE_W = 6;
  localparam int unsigned PAGE_ROWS = 8;
  localparam int unsigned ROW_IDX_W = 3;
  localparam int unsigned ROW_DATA_W = 256;
  localparam int unsigned ROW_BYTES = ROW_DATA_W / 8;
  localparam int unsigned RESERVE_PAGES = 8;  // kept for in-sequence data
  localparam int unsigned AHEAD_SHARE = PAGES - RESERVE_PAGES;
  localparam int unsigned TICKET_W = 8;
  localparam int unsigned POS_W = 16;  // byte position in a packet
  localparam int unsigned MSG_W = 17;  // message number, 0 is the packet header
  localparam int unsigned STAGE_DEPTH = 16;  // walker items per port
  localparam int unsigned OPENED_W = HOLE_ID_W;  // cycle stamp of a hole opening
  localparam int unsigned EVENT_DEPTH = 8;
  localparam int unsigned EXPECT_DEPTH = 4;
  localparam int unsigned PARK_ENTRIES = 16;  // buffered runs and tokens waiting for their turn
  localparam int unsigned PARK_W = 4;
  localparam int unsigned ENGINE_STATS = 4;
  localparam int unsigned DEFERRED_SOURCE = 4;
  localparam int unsigned BEHIND_PAGES = 2;  // release backlog a live packet may wait behind

  // Beat credits held for the deferred source after reset, and the part of them it may have
  // outstanding while a live packet is due
  localparam int unsigned DEFERRED_CREDITS = 6;
  localparam int unsigned DEFERRED_LIVE_CREDITS = 2;

  typedef logic [TICKET_W-1:0] ticket_t;
  typedef logic [PAGE_W-1:0] page_t;
  typedef logic [PAGE_W:0] pages_t;  // 0 to 64
  typedef logic [ROW_IDX_W-1:0] row_t;
  typedef logic [POS_W-1:0] pos_t;
  typedef logic [MSG_W-1:0] msg_num_t;
  typedef logic [OPENED_W-1:0] opened_t;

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

  localparam int unsigned CFG_WORD_W = $bits(cfg_word_t);

  function automatic chan_cfg_t chan_cfg_of(input cfg_word_t word);
    chan_cfg_t cfg;
    cfg              = '0;
    cfg.enable       = word.enable;
    cfg.arb_mode     = word.arb_mode;
    cfg.template_id  = word.template_id;
    cfg.venue        = word.venue;
    cfg.key_kind     = word.key_kind;
    cfg.every_change = word.every_change;
    cfg.wait_window  = word.wait_window;
    cfg.ahead_cap    = word.ahead_cap;
    return cfg;
  endfunction

  // WALKER

  // A piece of one payload beat with at most one message boundary inside
  typedef struct packed {
    logic [RX_DATA_W-1:0] data;
    logic [2:0] from;                 // first byte of the piece
    logic [3:0]           to;         // end byte, exclusive, 1 to 8
    logic [3:0]           bound;      // bytes from here to `to` belong to msg + 1
    msg_num_t             msg;        // message of the bytes below bound
    logic                 ends;       // the message of byte to - 1 ends with the piece
    logic                 first;
    logic                 last;
    logic                 aborted;    // with last
    logic                 malformed;  // with last
    logic                 bad_next;   // with malformed: the bad message follows the last byte
  } item_t;

  // Header fields of a packet, raised once the word carrying the last of them has passed
  typedef struct packed {
    chan_t    channel;
    logic     line;
    tmpl_t    template_id;
    logic     runt;         // the packet ended before its header fields
    seq_t     seq;
    count_t   count;
    session_t session;
    time_t    stamp;
  } head_t;

  // DECISIONS

  typedef enum logic [1:0] {
    PLAN_DROP  = 2'd0,
    PLAN_LIVE  = 2'd1,
    PLAN_STORE = 2'd2
  } plan_e;

  // Engine operation owed when a packet's last beat has passed
  typedef enum logic [2:0] {
    END_NONE      = 3'd0,
    END_AHEAD     = 3'd1,  // stored packet of the current session
    END_SESSION   = 3'd2,  // stored packet of a new session
    END_HEARTBEAT = 3'd3,  // heartbeat past next
    END_OLD_TAIL  = 3'd4,  // previous-session packet past the reported end
    END_ABORT     = 3'd5,  // admitted packet that ended before its first kept byte
    END_QUEUED    = 3'd6,  // admitted packet stored behind its channel's buffered data
    END_CONFIRM   = 3'd7   // admitted packet of an unconfirmed session
  } end_kind_e;

  typedef struct packed {
    plan_e     plan;
    end_kind_e end_kind;
    msg_num_t  keep_first;   // first kept message number, messages count from 1
    count_t    keep_count;
    ticket_t   ticket;
    seq_t      first_seq;    // sequence of the first kept message
    tmpl_t     template_id;
    venue_t    venue;
    key_kind_e key_kind;
    logic      every_change;
    logic      trimmed;
  } decision_t;

  // What the trim needs of one packet, held by its port until the last item
  typedef struct packed {
    chan_t     channel;
    logic      line;
    time_t     stamp;
    decision_t decision;
  } packet_t;

  // Header fields of the one packet of a port that owes an end operation
  typedef struct packed {
    seq_t     seq;
    count_t   count;
    session_t session;
  } owing_t;

  // BUFFER

  typedef enum logic [1:0] {
    OWN_FREE   = 2'd0,
    OWN_WRITER = 2'd1,  // id: port and generation
    OWN_AHEAD  = 2'd2,  // id: segment and channel
    OWN_QUEUED = 2'd3   // waiting for release
  } owner_kind_e;

  typedef struct packed {
    owner_kind_e kind;
    logic [6:0]  id;
  } owner_t;

  typedef struct packed {
    logic [3:0] tag;    // writer port and generation
    page_t      first;
    page_t      last;
    pages_t     pages;
  } chain_t;

  // A 128-bit beat on its way to the merge or the buffer, with its ordering sideband
  typedef struct packed {
    mrg_beat_t beat;
    chan_t     channel;
    ticket_t   ticket;
    logic      advance;   // last beat of a ticketed item
    logic      reported;  // hfh_split will report this packet
    logic      queued;    // stored in sequence, so it may use the reserve
  } src_beat_t;

  typedef struct packed {src_beat_t source;} write_beat_t;

  typedef struct packed {
    chain_t chain;
    logic   full;   // a page was refused and the packet was not stored
  } write_done_t;

  // Descriptor word at row 0 of a stored packet's first page
  typedef struct packed {
    desc_t desc;
    pos_t  bytes;
    logic  aborted;
    logic  reported;
  } stored_desc_t;

  typedef enum logic [1:0] {
    PARK_LIST  = 2'd0,  // stored packets from a page
    PARK_TOKEN = 2'd1,
    PARK_NULL  = 2'd2   // passes the ticket on
  } park_kind_e;

  typedef struct packed {
    park_kind_e kind;
    chan_t      channel;
    ticket_t    ticket;
    page_t      page;
    logic [6:0] packets;
    pages_t     pages;
    token_e     token_kind;
    seq_t       seq;
  } park_t;

  typedef struct packed {
    owner_t from;
    owner_t to;
  } relabel_t;

  typedef struct packed {
    page_t page;
    page_t target;
  } link_t;

  // ENGINE

  typedef enum logic [2:0] {
    OP_DECIDE  = 3'd0,
    OP_END     = 3'd1,
    OP_DECLARE = 3'd2,
    OP_ABORT   = 3'd3,
    OP_READ    = 3'd4   // host read of the channel state, changes nothing
  } op_e;

  typedef struct packed {
    end_kind_e kind;
    chan_t     channel;
    seq_t      lo;         // stored range, heartbeat sequence or k
    seq_t      hi;         // stored range end or e
    seq_t      seq_end;    // e of the whole packet
    session_t  session;
    ticket_t   ticket;     // END_ABORT and END_QUEUED
    logic      aborted;
    logic      malformed;
    logic      full;
    logic      trimmed;
    logic      kept;       // END_CONFIRM: a kept byte reached the merge
    chain_t    chain;
  } end_req_t;

  // Report from hfh_split paired with what the merge saw
  typedef struct packed {
    chan_t   channel;
    ticket_t ticket;
    logic    replay;
  } expect_t;

  typedef struct packed {
    logic       valid;
    seq_t       lo;
    seq_t       hi;
    page_t      head;
    page_t      tail;
    logic [6:0] packets;
    pages_t     pages;
  } segment_t;

  // Channel state word in the state RAM
  // While a first session is unannounced, prev_end holds its first sequence
  typedef struct packed {
    logic     started;
    logic     confirmed;     // a clean packet of the session has ended
    logic     announced;     // the session has been reported to hfh_gap
    ticket_t  start_ticket;  // first packet of the session
    logic     prev_valid;
    session_t session;
    session_t prev_session;
    seq_t     prev_end;
    seq_t     next;
    seq_t     high;          // highest end seen in the session
    opened_t  opened;        // cycle the open hole opened
    segment_t first;         // buffered run above the hole
    segment_t second;        // buffered run past a second break
    ticket_t  issue;
  } chan_state_t;

  localparam int unsigned STATE_W = $bits(chan_state_t);

  // One engine operation from E0 on
  typedef struct packed {
    op_e        op;
    logic [1:0] port;
    chan_t      channel;
    seq_t       a;          // s, stored lo, heartbeat sequence or k
    seq_t       b;          // count until E1 then e, stored hi, or e
    seq_t       c;          // e of the whole packet
    session_t   session;
    count_t     count;
    logic       line;
    tmpl_t      template_id;
    logic       runt;
    end_kind_e  kind;
    ticket_t    ticket;
    logic       aborted;
    logic       malformed;
    logic       full;
    logic       trimmed;
    logic       kept;       // END_CONFIRM: a kept byte reached the merge
    logic       delivered;  // abort: a message was delivered
    logic       expected;   // abort: the merge saw the packet end
    logic       replay;
    chain_t     chain;
  } op_t;

  // Compares made in E2 against the channel state
  localparam int unsigned CMP_NEXT = 0;
  localparam int unsigned CMP_HIGH = 1;
  localparam int unsigned CMP_FIRST_LO = 2;
  localparam int unsigned CMP_FIRST_HI = 3;
  localparam int unsigned CMP_SECOND_LO = 4;
  localparam int unsigned CMP_SECOND_HI = 5;
  localparam int unsigned CMP_PREV_END = 6;
  localparam int unsigned CMP_TARGETS = 7;
  localparam int unsigned OPERAND_A = 0;
  localparam int unsigned OPERAND_B = 1;
  localparam int unsigned OPERAND_C = 2;

  typedef struct packed {
    logic [2:0][CMP_TARGETS-1:0] lt;                 // operand below target
    logic [2:0][CMP_TARGETS-1:0] eq;
    logic                        c_above_b;
    logic                        a_eq_b;
    logic                        high_above_next;
    logic                        high_above_first;   // high past the first run
    logic                        high_above_second;  // high past the second run
    logic                        current;            // session is the current one
    logic                        previous;           // session is the previous one
    logic                        late;               // the hole's window has run out
    logic                        start_packet;       // the ticket is the session's first packet
    logic                        same_hole;          // a declaration names the open hole
  } compare_t;

  typedef struct packed {
    chan_t   channel;
    ticket_t ticket;
  } session_mark_t;

  // RULE HELPERS

  localparam owner_t QUEUED = '{kind: OWN_QUEUED, id: '0};
  localparam owner_t FREE = '{kind: OWN_FREE, id: '0};

  function automatic owner_t ahead_owner(input chan_t channel, input logic second);
    return '{kind: OWN_AHEAD, id: {second, channel}};
  endfunction

  function automatic owner_t writer_owner(input logic [3:0] tag);
    return '{kind: OWN_WRITER, id: 7'(tag)};
  endfunction

  function automatic logic [STAT_ID_W-1:0] chan_stat(input chan_t channel,
                                                     input int unsigned index);
    return STAT_ID_W'(CHAN_STAT_BASE + 16 * int'(channel) + index);
  endfunction

  function automatic logic [STAT_ID_W-1:0] port_stat(input logic [1:0] port,
                                                     input int unsigned index);
    return STAT_ID_W'(PORT_STAT_BASE + 16 * int'(port) + index);
  endfunction

  // Report of a first session that went into the stream without a token
  function automatic hole_evt_t first_session_note(input chan_t channel, input session_t session,
                                                   input seq_t first);
    hole_evt_t note;
    note             = '0;
    note.kind        = HOLE_SESSION;
    note.channel     = channel;
    note.lo          = first;
    note.hi          = first;
    note.session     = session;
    note.new_session = session;
    note.new_first   = first;
    return note;
  endfunction

  // Distance within one packet, which never exceeds a 16-bit count
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [16:0] span(input seq_t from, input seq_t to);
    return 17'(to[16:0] - from[16:0]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // What the rules of a header decision or a packet end hand on to the common rules
  typedef struct packed {
    chan_state_t                    st;
    ticket_t                        issue;
    decision_t                      decision;
    hole_evt_t                      evt;
    logic [1:0]                     event_valid;
    hole_evt_t [1:0]                events;
    logic [1:0]                     events_used;
    logic [1:0]                     park_valid;
    park_t [1:0]                    parks;
    logic [1:0]                     parks_used;
    logic [2:0]                     relabel_valid;
    relabel_t [2:0]                 relabels;
    logic [1:0]                     relabels_used;
    logic [1:0]                     link_valid;
    link_t [1:0]                    links;
    logic [3:0]                     stat_valid;
    logic [3:0][STAT_ID_W-1:0]      stat_ids;
    logic [2:0]                     stats_used;
    logic                           session_mark;
    logic                           do_declare;
    logic                           declare_cap;
    logic                           do_fill;
    logic                           above;
    logic                           opened_now;
    logic                           third_break;
    logic                           drop_chain;
    seq_t                           hole_lo;
    seq_t                           hole_hi;
  } rule_step_t;

endpackage
