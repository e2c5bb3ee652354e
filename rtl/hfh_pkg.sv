// Shared configuration, types and inter-unit structs of the feed handler.
package hfh_pkg;

  // CONFIGURATION

  typedef struct packed {
    int unsigned ports;          // receive ports
    int unsigned channels;       // sequenced channels, each with an A and a B line
    int unsigned venues;         // venue banks in the book
    int unsigned instruments;    // entries per bank
    int unsigned templates;      // layout templates
    int unsigned seq_bits;       // sequence number width
    int unsigned buffer_bytes;   // ahead-of-sequence buffer
    int unsigned match_entries;  // channel match table keys (A and B lines)
    int unsigned ticker_slots;   // cuckoo slots for ticker keys
    int unsigned stash_entries;  // cuckoo stash
    int unsigned skid_records;   // record skid entries in hfh_out
  } hfh_cfg_t;

  localparam hfh_cfg_t HFH_CFG_FULL = '{
      ports: 4,
      channels: 64,
      venues: 8,
      instruments: 8192,
      templates: 8,
      seq_bits: 64,
      buffer_bytes: 16384,
      match_entries: 128,
      ticker_slots: 10240,
      stash_entries: 8,
      skid_records: 4
  };

  localparam hfh_cfg_t HFH_CFG_REDUCED = '{
      ports: 4,
      channels: 16,
      venues: 4,
      instruments: 1024,
      templates: 8,
      seq_bits: 64,
      buffer_bytes: 16384,
      match_entries: 32,
      ticker_slots: 1280,
      stash_entries: 8,
      skid_records: 4
  };

  // Build chosen at compile time: the full build, or the reduced one for layout
`ifdef HFH_REDUCED
  localparam hfh_cfg_t HFH_CFG = HFH_CFG_REDUCED;
`else
  localparam hfh_cfg_t HFH_CFG = HFH_CFG_FULL;
`endif

  // FIELD WIDTHS
  // Index types are sized for the full build; a reduced build leaves the upper codes unused.

  localparam int unsigned PORTS = 4;
  localparam int unsigned MAX_CHANNELS = 64;
  localparam int unsigned MAX_VENUES = 8;
  localparam int unsigned MAX_INSTRUMENTS = 8192;
  localparam int unsigned MAX_TEMPLATES = 8;

  localparam int unsigned PORT_W = 2;
  localparam int unsigned CHAN_W = 6;
  localparam int unsigned VENUE_W = 3;
  localparam int unsigned INST_W = 13;
  localparam int unsigned TMPL_W = 3;
  localparam int unsigned SEQ_W = 64;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned SESSION_W = 64;
  localparam int unsigned TIME_W = 64;
  localparam int unsigned PRICE_W = 36;
  localparam int unsigned SIZE_W = 24;
  localparam int unsigned SUM_W = 32;
  localparam int unsigned KEY_W = 64;
  localparam int unsigned TYPE_CODE_W = 8;
  localparam int unsigned WINDOW_BYTES = 64;
  localparam int unsigned WINDOW_W = WINDOW_BYTES * 8;
  localparam int unsigned MSG_LEN_W = 16;
  localparam int unsigned RX_DATA_W = 64;
  localparam int unsigned RX_KEEP_W = RX_DATA_W / 8;
  localparam int unsigned MRG_DATA_W = 128;
  localparam int unsigned MRG_BYTES = MRG_DATA_W / 8;
  localparam int unsigned RECORD_W = 320;
  localparam int unsigned EVENT_W = 320;
  localparam int unsigned AXIL_ADDR_W = 20;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned HOST_ADDR_W = 24;
  localparam int unsigned HOST_DATA_W = 96;
  localparam int unsigned STAT_ID_W = 11;

  typedef logic [PORT_W-1:0] port_t;
  typedef logic [CHAN_W-1:0] chan_t;
  typedef logic [VENUE_W-1:0] venue_t;
  typedef logic [INST_W-1:0] inst_t;
  typedef logic [TMPL_W-1:0] tmpl_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [SESSION_W-1:0] session_t;
  typedef logic [TIME_W-1:0] time_t;
  typedef logic [PRICE_W-1:0] price_t;
  typedef logic [SIZE_W-1:0] size_t;
  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [KEY_W-1:0] key_t;

  // ENUMERATIONS

  typedef enum logic [1:0] {
    ARB_FIRST  = 2'd0,
    ARB_A_ONLY = 2'd1,
    ARB_B_ONLY = 2'd2
  } arb_mode_e;

  typedef enum logic [1:0] {
    ORIGIN_A      = 2'd0,
    ORIGIN_B      = 2'd1,
    ORIGIN_REPLAY = 2'd2
  } origin_e;

  typedef enum logic [1:0] {
    TOKEN_GAP     = 2'd0,
    TOKEN_ABORT   = 2'd1,
    TOKEN_SESSION = 2'd2
  } token_e;

  typedef enum logic [1:0] {
    OUTCOME_FLIP  = 2'd0,
    OUTCOME_MERGE = 2'd1,
    OUTCOME_REUSE = 2'd2
  } outcome_e;

  // Type-table actions
  typedef enum logic [2:0] {
    ACT_IGNORE = 3'd0,
    ACT_QUOTE2 = 3'd1,
    ACT_QUOTE1 = 3'd2,
    ACT_CLEAR  = 3'd3,
    ACT_HALT   = 3'd4
  } action_e;

  typedef enum logic [1:0] {
    REASON_UPDATE    = 2'd0,
    REASON_REPLAY    = 2'd1,
    REASON_SWEEP     = 2'd2,
    REASON_CONFLATED = 2'd3
  } reason_e;

  typedef enum logic [3:0] {
    EVENT_DECLARED   = 4'd1,
    EVENT_REQUEST    = 4'd2,
    EVENT_RECOVERED  = 4'd3,
    EVENT_ABANDONED  = 4'd4,
    EVENT_LATE_ABORT = 4'd5,
    EVENT_SESSION    = 4'd6,
    EVENT_SESSION_END = 4'd7  // second beat of EVENT_SESSION: the old session and its end
  } event_e;

  typedef enum logic {
    KEY_LOCATE = 1'b0,
    KEY_TICKER = 1'b1
  } key_kind_e;

  typedef enum logic {
    SIDE_BID = 1'b0,
    SIDE_ASK = 1'b1
  } side_e;

  // HOST CONFIGURATION

  // Per-channel configuration, one word per channel as the host writes it
  typedef struct packed {
    logic        enable;
    arb_mode_e   arb_mode;
    tmpl_t       template_id;
    venue_t      venue;
    key_kind_e   key_kind;
    logic        replay_on;
    logic        every_change;   // 1: a record per applied message, 0: consolidated changes only
    logic [15:0] wait_window;    // core cycles
    logic [15:0] ahead_cap;      // ahead-buffer pages
    logic [31:0] recovery_timeout;  // core cycles, 0 disables
  } chan_cfg_t;

  // hfh_csr to every unit that keeps a copy of a channel's configuration
  typedef struct packed {
    chan_t     channel;
    chan_cfg_t cfg;
  } chan_cfg_wr_t;

  // Byte offset and width of a field in a packet header or message
  typedef struct packed {
    logic [7:0] offset;
    logic [3:0] bytes;  // 0 = field absent
  } field_t;

  // Layout template held in hfh_csr; all multi-byte fields are big-endian unless little_endian is set
  typedef struct packed {
    logic       little_endian;
    logic [7:0] header_bytes;  // packet header length before message 0
    field_t     seq;           // in the packet header
    field_t     count;         // in the packet header
    field_t     session;       // in the packet header, at most 8 bytes
    field_t     msg_len;       // in each message
    logic [7:0] msg_len_adjust;  // added to the length field to get the full message bytes
    field_t     msg_type;      // in each message, 1 byte
    field_t     key;           // locate (1 to 4 bytes) or ticker (8 bytes)
    field_t     side;          // one-sided quote and side clear
    logic [7:0] side_bid_code;  // side byte value meaning bid
    field_t     bid_price;     // two-sided quote; also the one-sided price
    field_t     bid_size;      // two-sided quote; also the one-sided size
    field_t     ask_price;
    field_t     ask_size;
    field_t     halt;          // halt-status message, nonzero = halted
    logic [2:0] price_scale;   // wire price times 10**price_scale gives the 36-bit price
  } template_t;

  // hfh_csr to every unit that keeps its own fields of a template, sent whole after each host write
  typedef struct packed {
    tmpl_t     id;
    template_t tmpl;
  } tmpl_wr_t;

  // PAYLOAD STREAMS

  // hfh_rx to hfh_hdr, core clock
  typedef struct packed {
    logic [RX_DATA_W-1:0] data;
    logic [RX_KEEP_W-1:0] keep;
    logic                 first;
    logic                 last;
    logic                 aborted;// with last: FCS error, overflow or port reset
    time_t                stamp;  // ingress time, held for the whole frame
  } rx_beat_t;

  // hfh_hdr to hfh_arb, UDP payload realigned to byte 0
  typedef struct packed {
    logic [RX_DATA_W-1:0] data;
    logic [RX_KEEP_W-1:0] keep;
    logic                 first;
    logic                 last;
    logic                 aborted;
  } pay_beat_t;

  // Sideband of a packet, valid with its first payload beat
  typedef struct packed {
    chan_t       channel;
    logic        line;      // 0 = A, 1 = B
    logic [15:0] udp_bytes;  // UDP payload length
    time_t       stamp;
  } pkt_info_t;

  // hfh_hdr to hfh_chan lookup
  typedef struct packed {
    logic [31:0] address;  // IPv4 destination
    logic [15:0] udp_port;  // UDP destination port
  } chan_req_t;

  typedef struct packed {
    logic  hit;
    chan_t channel;
    logic  line;
  } chan_rsp_t;

  // Descriptor of a packet or token in the merged stream
  typedef struct packed {
    logic     token;       // 1: epoch token, no data beats follow
    token_e   token_kind;
    chan_t    channel;
    tmpl_t    template_id;
    origin_e  origin;
    logic     epoch;       // replay record epoch, or the session generation of a live packet
    seq_t     first_seq;   // first delivered sequence
    count_t    skip;          // messages before first_seq that are framed and dropped
    count_t   count;       // delivered messages
    venue_t    venue;
    key_kind_e key_kind;
    logic      every_change;
    time_t    stamp;
  } desc_t;

  // hfh_arb to hfh_split, 128-bit merged stream
  typedef struct packed {
    logic [2:0]            source;  // 0 to 3 live ports, 4 deferred, 5 token queue
    logic                  first;   // desc valid
    logic                  last;
    logic                  aborted;  // with last
    logic [3:0]            lead;     // first valid byte, 0 to 15
    logic [4:0]            bytes;    // end of the valid bytes, lead + 1 to 16
    logic [MRG_DATA_W-1:0] data;
    desc_t                 desc;
  } mrg_beat_t;

  // hfh_split to hfh_fld, one framed message or token
  typedef struct packed {
    logic                token;
    token_e              token_kind;
    chan_t               channel;
    tmpl_t               template_id;
    origin_e             origin;
    logic                epoch;
    seq_t                seq;
    venue_t              venue;
    key_kind_e           key_kind;
    logic                every_change;
    time_t               stamp;
    logic [6:0]          window_bytes;  // valid bytes of the window, 1 to 64
    logic [WINDOW_W-1:0] window;        // message bytes, byte 0 in [7:0]
  } msg_t;

  // hfh_split report of an aborted or malformed packet
  typedef struct packed {
    chan_t channel;
    seq_t  first_missing;  // k
    seq_t  packet_end;     // e
    logic  delivered_any;
    logic  malformed;      // 0 = abort mark, 1 = bad length or count
    logic  replay;         // a replay packet cut short: k and e of its admitted part
    logic  epoch;          // desc.epoch of the packet: session generation, or record epoch
  } abort_rpt_t;

  // hfh_split to hfh_gap, the end of every admitted replay packet
  typedef struct packed {
    chan_t channel;
    logic  epoch;          // record epoch the packet was admitted in
    seq_t  first_missing;  // k, equal to packet_end when the packet ended whole
    seq_t  packet_end;     // e, end of the admitted range
    logic  delivered_any;
    logic  cut;            // aborted or malformed before e
    logic  malformed;
  } replay_rpt_t;

  // hfh_fld to hfh_sym, the key of a message or token, sent ahead of its prices
  typedef struct packed {
    logic      lookup;    // book-bound message, needs an instrument
    key_kind_e key_kind;
    key_t      key;
    venue_t    venue;
  } lookup_t;

  // hfh_fld to hfh_sym, a decoded message or token
  typedef struct packed {
    logic      token;
    token_e    token_kind;
    action_e   action;
    side_e     side;     // one-sided quote and side clear
    logic      halted;   // halt-status value
    venue_t    venue;
    price_t    bid_price;  // one-sided quotes use the side's fields
    size_t     bid_size;
    price_t    ask_price;
    size_t     ask_size;
    chan_t     channel;
    origin_e   origin;
    logic      epoch;
    logic      every_change;
    seq_t      seq;
    time_t     stamp;
  } dec_t;

  // BOOK

  typedef struct packed {
    logic   stale;
    logic   tag;
    logic   replayed;
  } side_state_t;

  typedef struct packed {
    price_t      price;
    size_t       size;   // 0 = no quote on this side
    side_state_t state;
  } side_t;

  // Venue bank entry, 133 bits
  typedef struct packed {
    side_t bid;
    side_t ask;
    logic  halted;
    chan_t channel;
  } venue_entry_t;

  localparam int unsigned VENUE_ENTRY_W = $bits(venue_entry_t);

  // Consolidated view of one instrument
  typedef struct packed {
    logic                 bid_valid;
    logic                 ask_valid;
    price_t               bid_price;
    price_t               ask_price;
    sum_t                 bid_size;
    sum_t                 ask_size;
    logic [MAX_VENUES-1:0] bid_venues;
    logic [MAX_VENUES-1:0] ask_venues;
    logic [MAX_VENUES-1:0] stale_venues;
    logic                 locked;
    logic                 crossed;
  } view_t;

  typedef struct packed {
    chan_t channel;
    seq_t  seq;
    time_t stamp;
  } trigger_t;

  // Consolidated bank entry
  typedef struct packed {
    view_t    view;
    trigger_t trigger;
    logic     dirty;
  } cons_entry_t;

  // hfh_sym to hfh_book, one message update or token
  typedef struct packed {
    logic    token;
    token_e  token_kind;
    action_e action;
    side_e   side;
    logic    halted;
    inst_t   instrument;
    venue_t  venue;
    price_t  bid_price;
    size_t   bid_size;
    price_t  ask_price;
    size_t   ask_size;
    chan_t   channel;
    origin_e origin;
    logic    epoch;
    logic    every_change;
    seq_t    seq;
    time_t   stamp;
  } book_upd_t;

  // hfh_sweep to hfh_book, one step of the initialization or stale walk
  typedef struct packed {
    logic                    init;      // write every bank to its reset entry
    inst_t                   instrument;
    logic [MAX_CHANNELS-1:0] channels;  // channels whose pass covers this instrument
  } sweep_req_t;

  // hfh_book to hfh_sweep: a flip starts a pass for the channel
  typedef struct packed {chan_t channel;} pass_start_t;

  // hfh_csr to hfh_book, book read window
  typedef struct packed {
    inst_t  instrument;
    venue_t venue;
    logic   consolidated;  // read the consolidated entry instead of a venue entry
  } book_read_req_t;

  typedef struct packed {
    venue_entry_t entry;
    logic         live_bid;  // read-time liveness of each side
    logic         live_ask;
    cons_entry_t  cons;
  } book_read_rsp_t;

  // hfh_book to hfh_out, a record or a token marker in order
  typedef struct packed {
    logic     marker;   // 1: token outcome marker, no record
    outcome_e outcome;
    token_e   token_kind;
    chan_t    marker_channel;
    inst_t    instrument;
    view_t    view;
    trigger_t trigger;
    reason_e  reason;
  } book_rec_t;

  // Token outcome, hfh_out to hfh_gap once every earlier record has left
  typedef struct packed {
    chan_t    channel;
    token_e   token_kind;
    outcome_e outcome;
  } outcome_t;

  // OUTPUT STREAMS

  // Record stream beat, 320 bits
  typedef struct packed {
    time_t                stamp;        // [319:256]
    seq_t                 seq;          // [255:192]
    price_t               bid_price;    // [191:156]
    price_t               ask_price;    // [155:120]
    sum_t                 bid_size;     // [119:88]
    sum_t                 ask_size;     // [87:56]
    logic [MAX_VENUES-1:0] bid_venues;  // [55:48]
    logic [MAX_VENUES-1:0] ask_venues;  // [47:40]
    logic [MAX_VENUES-1:0] stale_venues;  // [39:32]
    logic [15:0]          instrument;   // [31:16]
    logic [7:0]           channel;      // [15:8]
    logic [1:0]           reserved;     // [7:6]
    logic                 bid_valid;    // [5]
    logic                 ask_valid;    // [4]
    logic                 locked;       // [3]
    logic                 crossed;      // [2]
    reason_e              reason;       // [1:0]
  } record_t;

  // Gap event stream beat, 320 bits
  typedef struct packed {
    time_t       stamp;     // [319:256] time of the event
    session_t    session;   // [255:192]
    seq_t        hi;        // [191:128] end of the range, exclusive
    seq_t        lo;        // [127:64]
    logic [39:0] reserved;  // [63:24]
    logic [6:0]  flags;     // [23:17]
    logic        epoch;     // [16]
    logic [7:0]  channel;   // [15:8]
    logic [3:0]  reserved_kind;  // [7:4]
    event_e      kind;      // [3:0]
  } event_t;

  // ARBITRATION AND GAP HANDSHAKE

  typedef enum logic [2:0] {
    HOLE_OPEN     = 3'd0,  // a hole [lo, hi) opened; the wait window starts
    HOLE_FILLED   = 3'd1,  // the hole closed before its window expired
    HOLE_DECLARED = 3'd2,  // [lo, hi) declared: window expiry, ahead cap or a late abort past e
    HOLE_ABORT    = 3'd3,  // late abort: [lo, hi) = [k, e), token sent if anything was delivered
    HOLE_SESSION  = 3'd4,  // session reset: [lo, hi) of the old session abandoned
    HOLE_NONE     = 3'd5,  // a declare command found no open hole
    HOLE_REPLAY   = 3'd6   // replay packet cut short: [lo, hi) = [k, e) of its admitted part
  } hole_kind_e;

  // Core cycle in which a hole opened in hfh_arb, which names the hole to a declaration
  localparam int unsigned HOLE_ID_W = 24;
  typedef logic [HOLE_ID_W-1:0] hole_id_t;

  // hfh_arb to hfh_gap
  typedef struct packed {
    hole_kind_e kind;
    chan_t      channel;
    hole_id_t   hole_id;      // HOLE_OPEN, and HOLE_ABORT that reopens the range
    seq_t       lo;
    seq_t       hi;
    session_t   session;      // current session; the old one for HOLE_SESSION
    session_t   new_session;  // HOLE_SESSION only
    seq_t       new_first;    // HOLE_SESSION with a token: first sequence of the new session
    logic       prev_valid;   // HOLE_SESSION with a token: the channel had a session before
    logic       at_cap;       // HOLE_DECLARED because the ahead cap was reached
    logic       token_sent;   // a token for this channel entered the merged stream
    logic       delivered_any;  // HOLE_ABORT: part of the packet was applied
    logic       declared_now;   // HOLE_ABORT: [k, e) declared at once
  } hole_evt_t;

  // hfh_arb to hfh_csr: a channel's sequence state, read between two operations of the channel
  typedef struct packed {
    seq_t       next;
    logic       started;
    logic       hole;
    logic [7:0] ahead_pages;
    logic [7:0] buffer_pages;  // ahead pages and pages waiting for release
  } chan_read_rsp_t;

  // hfh_gap to hfh_arb: the wait window of a channel expired
  typedef struct packed {
    chan_t    channel;
    hole_id_t hole_id;  // the hole whose window expired
  } declare_cmd_t;

  // Admitted replay packet header, hfh_gap to hfh_arb deferred source
  typedef struct packed {
    chan_t  channel;
    logic   epoch;
    tmpl_t     template_id;
    venue_t    venue;
    key_kind_e key_kind;
    logic      every_change;
    seq_t      first_seq;     // first admitted sequence
    count_t    skip;          // messages of the packet before first_seq
    count_t    count;         // admitted messages
    time_t  stamp;      // ptp_time when the packet's first beat was accepted
  } replay_desc_t;

  // hfh_arb to hfh_gap: a replay packet stored whole in the ahead buffer, at its last beat
  typedef struct packed {
    chan_t    channel;   // tdest
    session_t session;
    seq_t     first;     // s
    count_t   count;
    logic     cut;       // shorter than its header fields, or no page was free
  } replay_adm_req_t;

  // hfh_gap to hfh_arb, one answer per request in request order
  typedef struct packed {
    logic   admit;      // 0: the stored packet is freed unread
    logic   epoch;      // record epoch, carried to the book
    count_t skip;       // messages before the admitted part
    count_t keep;       // admitted messages
    seq_t   first_seq;  // first admitted sequence
  } replay_adm_rsp_t;

  // HOST TABLE ACCESS
  // hfh_csr drives one request at a time into the owning unit, which answers once.

  typedef enum logic [3:0] {
    HOST_MATCH_INSERT  = 4'd1,
    HOST_MATCH_DELETE  = 4'd2,
    HOST_MATCH_READ    = 4'd3,
    HOST_TYPE_WRITE    = 4'd4,
    HOST_TYPE_READ     = 4'd5,
    HOST_MAP_WRITE     = 4'd6,
    HOST_MAP_READ      = 4'd7,
    HOST_TICKER_INSERT = 4'd8,
    HOST_TICKER_DELETE = 4'd9,
    HOST_BOOK_READ     = 4'd10
  } host_op_e;

  typedef enum logic [1:0] {
    HOST_OK        = 2'd0,
    HOST_FULL      = 2'd1,
    HOST_NOT_FOUND = 2'd2,
    HOST_ERROR     = 2'd3
  } host_status_e;

  typedef struct packed {
    host_op_e               op;
    logic [HOST_ADDR_W-1:0] addr;
    logic [HOST_DATA_W-1:0] data;
  } host_req_t;

  typedef struct packed {
    host_status_e           status;
    logic [HOST_DATA_W-1:0] data;
  } host_rsp_t;

  // STATISTICS
  // A unit pulses an increment with a counter id; hfh_csr folds increments into its counter SRAM.
  // Counter id: per-port counters at PORT_STAT_BASE + 16 * port + index,
  // per-channel counters at CHAN_STAT_BASE + 16 * channel + index, global ones from 0.

  typedef struct packed {
    logic                 valid;
    logic [STAT_ID_W-1:0] id;
  } stat_inc_t;

  localparam int unsigned GLOBAL_STAT_BASE = 0;
  localparam int unsigned PORT_STAT_BASE = 64;
  localparam int unsigned CHAN_STAT_BASE = 128;
  localparam int unsigned STAT_COUNTERS = CHAN_STAT_BASE + 16 * MAX_CHANNELS;

  // Global counters
  localparam int unsigned STAT_INIT_DROP = 0;        // frames dropped while the book initializes
  localparam int unsigned STAT_MATCH_FULL = 1;       // match-table inserts refused
  localparam int unsigned STAT_RECORDS = 2;          // records sent
  localparam int unsigned STAT_EVENTS = 3;           // events sent
  localparam int unsigned STAT_CONFLATED = 4;        // records conflated
  localparam int unsigned STAT_REPLAY_NO_CHAN = 5;   // replay packets for a disabled channel

  // Per-port counters
  localparam int unsigned STAT_PORT_FRAMES = 0;      // frames received
  localparam int unsigned STAT_PORT_FCS = 1;         // FCS errors
  localparam int unsigned STAT_PORT_OVERFLOW = 2;    // receive FIFO overflows
  localparam int unsigned STAT_PORT_RESET_ABORT = 3;  // frames cut by a port reset
  localparam int unsigned STAT_PORT_HDR_DROP = 4;    // header check, non-UDP, fragment, runt
  localparam int unsigned STAT_PORT_MISS = 5;        // match-table misses
  localparam int unsigned STAT_PORT_DISABLED = 6;    // disabled line or channel

  // Per-channel counters
  localparam int unsigned STAT_CHAN_PACKETS = 0;     // packets admitted
  localparam int unsigned STAT_CHAN_DUPLICATE = 1;   // packets dropped as duplicates
  localparam int unsigned STAT_CHAN_TRIMMED = 2;     // packets trimmed
  localparam int unsigned STAT_CHAN_CAP = 3;         // gaps declared at the ahead cap
  localparam int unsigned STAT_CHAN_BUFFER_FULL = 4;  // packets dropped, buffer full
  localparam int unsigned STAT_CHAN_MALFORMED = 5;   // malformed length or count
  localparam int unsigned STAT_CHAN_SKIPPED = 6;     // unknown type, unmapped key, price overflow
  localparam int unsigned STAT_CHAN_REPLAY_DROP = 7;  // replay outside a record or out of order
  localparam int unsigned STAT_CHAN_REPLAY_STALE = 8;  // replay dropped by the book's epoch check
  localparam int unsigned STAT_CHAN_GAPS = 9;        // gaps declared
  localparam int unsigned STAT_CHAN_MESSAGES = 10;   // messages applied
  localparam int unsigned STAT_CHAN_DISABLED = 11;   // packets of a disabled line
  localparam int unsigned STAT_CHAN_ABORTS = 12;     // late aborts
  localparam int unsigned STAT_CHAN_SESSIONS = 13;   // session resets

  // REGISTER MAP (byte addresses on AXI4-Lite)

  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 20'h0_0000;
  localparam logic [AXIL_ADDR_W-1:0] REG_VERSION = 20'h0_0004;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTRL = 20'h0_0008;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 20'h0_000C;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS = 20'h0_0010;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE = 20'h0_0014;
  localparam logic [AXIL_ADDR_W-1:0] REG_TIME_LO = 20'h0_0018;
  localparam logic [AXIL_ADDR_W-1:0] REG_TIME_HI = 20'h0_001C;

  // Indirect table access: write ADDR and DATA words, then CMD; poll CMD_STATUS
  localparam logic [AXIL_ADDR_W-1:0] REG_TABLE_ADDR = 20'h0_0040;
  localparam logic [AXIL_ADDR_W-1:0] REG_TABLE_DATA0 = 20'h0_0044;
  localparam logic [AXIL_ADDR_W-1:0] REG_TABLE_DATA1 = 20'h0_0048;
  localparam logic [AXIL_ADDR_W-1:0] REG_TABLE_DATA2 = 20'h0_004C;
  localparam logic [AXIL_ADDR_W-1:0] REG_TABLE_CMD = 20'h0_0050;
  localparam logic [AXIL_ADDR_W-1:0] REG_TABLE_STATUS = 20'h0_0054;

  // Per-channel registers: CHAN_BASE + 32 * channel + offset
  localparam logic [AXIL_ADDR_W-1:0] CHAN_BASE = 20'h0_1000;
  localparam int unsigned CHAN_STRIDE = 32;
  localparam int unsigned CHAN_CFG = 'h00;       // enable, mode, template, venue, key, replay, output
  localparam int unsigned CHAN_WINDOW = 'h04;    // wait_window[15:0], ahead_cap[31:16]
  localparam int unsigned CHAN_RECOVERY = 'h08;  // recovery_timeout
  localparam int unsigned CHAN_NEXT_LO = 'h10;   // read only
  localparam int unsigned CHAN_NEXT_HI = 'h14;
  localparam int unsigned CHAN_STATE = 'h18;     // read only: epoch, merge-stale, pass, hole

  // CHAN_CFG bit positions
  localparam int unsigned CHAN_CFG_ENABLE = 0;
  localparam int unsigned CHAN_CFG_MODE = 1;       // 2 bits, arb_mode_e
  localparam int unsigned CHAN_CFG_TEMPLATE = 4;   // 3 bits
  localparam int unsigned CHAN_CFG_VENUE = 8;      // 3 bits
  localparam int unsigned CHAN_CFG_KEY = 12;       // key_kind_e
  localparam int unsigned CHAN_CFG_REPLAY = 13;
  localparam int unsigned CHAN_CFG_EVERY = 14;     // every_change

  // Book read window: a HOST_BOOK_READ command latches book_read_rsp_t here, packed from bit 0
  localparam logic [AXIL_ADDR_W-1:0] BOOK_WINDOW_BASE = 20'h0_0100;
  localparam int unsigned BOOK_WINDOW_WORDS = 16;

  // Template registers: TMPL_BASE + 64 * template + 4 * word, words packed from template_t bit 0
  localparam logic [AXIL_ADDR_W-1:0] TMPL_BASE = 20'h0_2000;
  localparam int unsigned TMPL_STRIDE = 64;

  // Statistics: STAT_BASE + 8 * counter id, 64-bit counters read low word first
  localparam logic [AXIL_ADDR_W-1:0] STAT_BASE = 20'h1_0000;

  // Interrupt causes
  localparam int unsigned IRQ_EVENT = 0;        // event stream has an entry
  localparam int unsigned IRQ_TABLE_DONE = 1;   // table command finished
  localparam int unsigned IRQ_INIT_DONE = 2;    // book initialization finished
  localparam int unsigned IRQ_DROP = 3;         // a receive drop was counted

  localparam logic [31:0] HFH_ID = 32'h4846_4831;  // "HFH1"
  localparam logic [31:0] HFH_VERSION = 32'h0001_0000;

  // HELPERS

  function automatic int unsigned clog2_min1(input int unsigned value);
    return (value <= 2) ? 1 : $clog2(value);
  endfunction

endpackage
