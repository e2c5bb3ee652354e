// Internal types of the gap unit.
package hfh_gap_pkg;

  // Lint of another unit loads this package without using it
  /* verilator lint_off UNUSEDPARAM */

  import hfh_pkg::*;

  localparam int unsigned RECORDS_PER_CHANNEL = 4;
  localparam int unsigned RECORD_SLOT_W = 2;
  localparam int unsigned TOKEN_SLOTS = 8;
  localparam int unsigned TOKEN_SLOT_W = 3;
  localparam int unsigned OUTCOME_SLOTS = 4;
  localparam int unsigned OUTCOME_SLOT_W = 2;
  localparam int unsigned EVENT_DEPTH = 16;
  localparam int unsigned EVENT_COUNT_W = 5;
  localparam int unsigned OPENED_W = 32;
  localparam int unsigned HOLD_BEATS = 8;

  // Most events one outcome can send: a closure per record, two announcements, the new range
  localparam int unsigned OUTCOME_EVENTS = RECORDS_PER_CHANNEL + 3;

  typedef enum logic [2:0] {
    CAUSE_REPLAY_OFF    = 3'd0,
    CAUSE_TIMEOUT       = 3'd1,
    CAUSE_MERGED        = 3'd2,
    CAUSE_NEW_EPOCH     = 3'd3,
    CAUSE_SESSION_RESET = 3'd4,
    CAUSE_OLD_SESSION   = 3'd5,
    CAUSE_NO_RECORD     = 3'd6
  } cause_e;

  // Operations of the record engine
  typedef enum logic [2:0] {
    OP_OUTCOME,  // a token outcome: closures, announcements, the new range
    OP_MATCH,    // a replay packet against the channel's candidate records
    OP_DONE,     // an admitted packet passed on whole: recovered if its record is finished
    OP_REWIND,   // a replay packet cut short: frontier back to k
    OP_SCAN      // timeout check of the channel's open records
  } engine_op_e;

  // States of the record engine
  typedef enum logic [3:0] {
    STATE_CLEAR,          // record flags cleared after reset, one channel a cycle
    STATE_IDLE,
    STATE_FLAGS,          // the channel's record flags arrive
    STATE_CLOSE_READ,     // outcome: next open record, to close or to extend
    STATE_CLOSE_SEND,
    STATE_ANNOUNCE,       // outcome: events after the closures
    STATE_DONE,
    STATE_MATCH_READ,     // replay: next candidate record
    STATE_MATCH_LATCH,
    STATE_MATCH_COMPARE,
    STATE_MATCH_DECIDE,
    STATE_RECORD,         // recovered or rewound record in the read data
    STATE_SCAN_READ,      // timeout: next open record
    STATE_SCAN_CONFIG,
    STATE_SCAN_CHECK
  } engine_state_e;

  // Record flags of one channel, one register-file word
  typedef struct packed {
    logic [RECORDS_PER_CHANNEL-1:0] open;
    logic [RECORDS_PER_CHANNEL-1:0] done;  // frontier reached hi
    logic                           keep;  // an admitted packet is in flight to an open record
    logic [RECORD_SLOT_W-1:0]       slot;  // record of that packet
  } chan_flags_t;

  // Fields of a channel's configuration that the gap unit reads, one register-file word
  typedef struct packed {
    logic        enable;
    logic        replay_on;
    tmpl_t       template_id;
    venue_t      venue;
    key_kind_e   key_kind;
    logic        every_change;
    logic [15:0] wait_window;
    logic [31:0] recovery_timeout;
  } gap_cfg_t;

  // Gap record in the record RAM
  typedef struct packed {
    seq_t                lo;
    seq_t                hi;
    seq_t                frontier;
    session_t            session;
    logic                epoch;     // E[c] at opening
    logic [OPENED_W-1:0] opened;    // core cycle of opening
  } gap_record_t;

  // The fields fixed when a record opens, and those that move after, sit in two RAMs
  typedef struct packed {
    seq_t                lo;
    session_t            session;
    logic                epoch;
    logic [OPENED_W-1:0] opened;
  } record_start_t;

  typedef struct packed {
    seq_t hi;
    seq_t frontier;
  } record_end_t;

  // Token placed by hfh_arb and waiting for its outcome
  typedef struct packed {
    chan_t    channel;
    token_e   kind;
    logic     ranged;       // carries a declared range
    logic     late;         // declared at once after a late abort
    logic     at_cap;
    logic     nonempty;     // lo != hi
    seq_t     lo;
    seq_t     hi;
    session_t session;
    session_t new_session;
    seq_t     new_first;    // first sequence of the new session
    logic     prev_valid;   // a session token that ends an old session
  } token_t;

  // Replay admission request from the port to the record engine
  typedef struct packed {
    chan_t    channel;
    seq_t     first;    // s
    seq_t     stop;     // e
    session_t session;
  } replay_req_t;

  typedef struct packed {
    logic   admit;
    logic   epoch;      // of the admitting record
    seq_t   first_seq;  // its frontier
    count_t count;      // admitted messages
  } replay_rsp_t;

  // Event as held in the FIFO, without the reserved bits
  typedef struct packed {
    time_t      stamp;
    session_t   session;
    seq_t       hi;
    seq_t       lo;
    logic [6:0] flags;
    logic       epoch;
    chan_t      channel;
    event_e     kind;
  } held_event_t;

  typedef logic [RECORDS_PER_CHANNEL-1:0] slot_mask_t;

  function automatic logic [RECORD_SLOT_W-1:0] lowest(input slot_mask_t mask);
    for (int slot = RECORDS_PER_CHANNEL - 1; slot >= 0; slot--) begin
      if (mask[slot]) begin
        lowest = RECORD_SLOT_W'(slot);
      end
    end
    if (mask == '0) begin
      lowest = '0;
    end
  endfunction

  function automatic logic [2:0] count_ones(input slot_mask_t mask);
    count_ones = '0;
    for (int slot = 0; slot < RECORDS_PER_CHANNEL; slot++) begin
      count_ones = count_ones + 3'(mask[slot]);
    end
  endfunction

  function automatic held_event_t make_event(
      input event_e kind, input chan_t channel, input seq_t lo, input seq_t hi,
      input session_t session, input logic epoch, input cause_e cause, input outcome_e result,
      input logic late, input logic at_cap, input time_t stamp);
    held_event_t beat;
    beat         = '0;
    beat.stamp   = stamp;
    beat.session = session;
    beat.hi      = hi;
    beat.lo      = lo;
    // Flags not defined for a kind stay zero
    unique case (kind)
      EVENT_ABANDONED: beat.flags = {cause, 4'b0000};
      EVENT_DECLARED: beat.flags = {3'b000, result, late, at_cap};
      EVENT_LATE_ABORT, EVENT_SESSION: beat.flags = {3'b000, result, 2'b00};
      default: beat.flags = '0;
    endcase
    beat.epoch   = epoch;
    beat.channel = channel;
    beat.kind    = kind;
    return beat;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
