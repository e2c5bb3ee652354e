// Internal types of the message framer.
package hfh_split_pkg;

  // Lint of another unit loads this package without using it
  /* verilator lint_off UNUSEDPARAM */

  import hfh_pkg::*;

  localparam int unsigned SOURCES = 6;  // four live ports, the deferred source and the token queue
  localparam int unsigned SOURCE_W = 3;
  localparam int unsigned DEFERRED_SOURCE = 4;
  localparam int unsigned PACKET_SOURCES = 5;  // all but the token queue
  localparam int unsigned LANES = MRG_BYTES;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned BEAT_POS_W = LANE_W + 1;
  localparam int unsigned TOTAL_W = MSG_LEN_W + 1;
  localparam int unsigned WINDOW_POS_W = $clog2(WINDOW_BYTES) + 1;
  localparam int unsigned GOT_W = 9;
  localparam int unsigned FIELD_POS_W = 10;
  localparam int unsigned SLOTS = 5;  // beats a 64-byte window can span
  localparam int unsigned PACKET_SLOT_W = 2;  // packet field slots per source, used in turn
  localparam int unsigned SLOT_W = 3;

  // Beat credits hfh_arb holds for the deferred source after reset
  localparam int unsigned DEFERRED_CREDITS = 2;

  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [BEAT_POS_W-1:0] beat_pos_t;  // 0 to 16
  typedef logic [TOTAL_W-1:0] total_t;  // bytes still to come, past the 16-bit length
  typedef logic [MSG_LEN_W-1:0] length_t;
  typedef logic [WINDOW_POS_W-1:0] window_pos_t;  // 0 to 64
  typedef logic [GOT_W-1:0] got_t;  // saturates, exact while a length field is pending
  typedef logic signed [FIELD_POS_W-1:0] field_pos_t;
  typedef logic [SLOT_W-1:0] slot_t;  // beat of a message, SLOTS once past the window

  // Length field of a layout template, widths above 8 taken as 8
  typedef struct packed {
    logic       little_endian;
    logic [7:0] offset;
    logic [3:0] width;
    logic [2:0] value_skip;     // field bytes before the two least significant ones
    logic [8:0] shortest;       // offset plus width, the least length that covers the field
    logic [7:0] adjust;
  } length_layout_t;

  // Framing of a message that starts at one lane of the beat
  typedef struct packed {
    logic      field_in;  // length field wholly inside this beat
    logic      bad;       // length zero or shorter than its own length field
    logic      ends;      // last byte inside this beat
    beat_pos_t end_pos;   // lane after the last byte, when it ends here
    length_t   total;
  } lane_scan_t;

  // A merged beat with the descriptor fields the framer reads
  typedef struct packed {
    logic [SOURCE_W-1:0]      source;
    logic                     first;
    logic                     last;
    logic                     aborted;
    lane_t                    lead;
    beat_pos_t                bytes;
    logic [MRG_DATA_W-1:0]    data;
    logic                     token;
    token_e                   token_kind;
    tmpl_t                    template_id;
    count_t                   skip;
    count_t                   count;
    logic [PACKET_SLOT_W-1:0] slot;         // packet field slot of the source
  } scan_beat_t;

  // The same with the length layout of its template, resolved on arrival
  typedef struct packed {
    scan_beat_t     beat;
    length_layout_t layout;
    lane_t          value_lane;  // lane of the field's low-order bytes from the message start
  } arrival_t;

  typedef struct packed {
    scan_beat_t             beat;
    length_layout_t         layout;
    lane_scan_t [LANES-1:0] lanes;
  } scanned_t;

  // Descriptor fields that every message of a packet repeats
  typedef struct packed {
    seq_t      first_seq;
    count_t    count;
    chan_t     channel;
    origin_e   origin;
    logic      epoch;
    venue_t    venue;
    key_kind_e key_kind;
    logic      every_change;
    time_t     stamp;
  } packet_t;

  // Message metadata carried beside the window
  typedef struct packed {
    logic        token;
    token_e      token_kind;
    tmpl_t       template_id;
    count_t      index;         // messages of the packet delivered before this one
    window_pos_t window_bytes;
  } meta_t;

  // Storage of one beat and extraction of the message ending in it
  typedef struct packed {
    logic [SOURCE_W-1:0]   source;
    logic [MRG_DATA_W-1:0] data;
    logic                  store;       // a message continues past the beat
    slot_t                 store_slot;
    lane_t                 start;       // first lane of the ending message
    slot_t                 end_slot;
  } place_t;

  // One framer step
  typedef struct packed {
    place_t place;
    logic   emit;
    logic   deferred;
    meta_t  meta;
  } step_t;

  typedef struct packed {
    count_t delivered;
    logic   malformed;
  } report_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
