// Statistics lanes of the top and the layout of the channel counter banks.
package hfh_stats_pkg;

  import hfh_pkg::*;

  localparam int unsigned MAX_SOURCES = 64;
  localparam int unsigned BANKS = 15;
  localparam int unsigned INDEX_W = 4;

  typedef logic [MAX_SOURCES-1:0] lane_mask_t;

  // A bank with no lanes is not built
  typedef struct packed {
    logic [INDEX_W-1:0] index;  // channel counter index kept in the bank
    lane_mask_t         lanes;  // sources whose pulses of that index the bank takes
  } bank_t;

  typedef bank_t [BANKS-1:0] bank_map_t;

  localparam bank_map_t NO_BANKS = '0;

  // Channel counter indices that the engine of hfh_arb can name
  localparam int unsigned ARB_INDICES = 10;
  localparam int unsigned ARB_INDEX[ARB_INDICES] = '{
      STAT_CHAN_PACKETS,
      STAT_CHAN_DUPLICATE,
      STAT_CHAN_TRIMMED,
      STAT_CHAN_CAP,
      STAT_CHAN_BUFFER_FULL,
      STAT_CHAN_MALFORMED,
      STAT_CHAN_GAPS,
      STAT_CHAN_DISABLED,
      STAT_CHAN_ABORTS,
      STAT_CHAN_SESSIONS
  };

  function automatic lane_mask_t lane(input int unsigned source);
    return lane_mask_t'(1) << source;
  endfunction

  // Banks of the top: the engine's lanes of hfh_arb share ten banks by index, and the skips of
  // hfh_fld and hfh_sym get a bank each because both can pulse in one cycle.
  function automatic bank_map_t channel_banks(
      input int unsigned arb_base, input int unsigned arb_lanes, input int unsigned gap,
      input int unsigned fld, input int unsigned sym, input int unsigned book_stale,
      input int unsigned book_message);
    bank_map_t  map;
    lane_mask_t arb;
    map = NO_BANKS;
    arb = '0;
    for (int unsigned lane_index = 0; lane_index < arb_lanes; lane_index++) begin
      arb |= lane(arb_base + lane_index);
    end
    for (int unsigned bank = 0; bank < ARB_INDICES; bank++) begin
      map[bank] = '{index: INDEX_W'(ARB_INDEX[bank]), lanes: arb};
    end
    map[10] = '{index: INDEX_W'(STAT_CHAN_SKIPPED), lanes: lane(fld)};
    map[11] = '{index: INDEX_W'(STAT_CHAN_SKIPPED), lanes: lane(sym)};
    map[12] = '{index: INDEX_W'(STAT_CHAN_REPLAY_DROP), lanes: lane(gap)};
    map[13] = '{index: INDEX_W'(STAT_CHAN_REPLAY_STALE), lanes: lane(book_stale)};
    map[14] = '{index: INDEX_W'(STAT_CHAN_MESSAGES), lanes: lane(book_message)};
    return map;
  endfunction

  // LANES OF HFH_TOP
  localparam int unsigned RX_LANES = 5;
  localparam int unsigned RX_INIT_DROP_LANE = 4;
  localparam int unsigned HDR_LANES = 2;
  localparam int unsigned ARB_LANES = 4;
  localparam int unsigned RX_BASE = 0;
  localparam int unsigned HDR_BASE = RX_BASE + PORTS * RX_LANES;
  localparam int unsigned ARB_BASE = HDR_BASE + PORTS * HDR_LANES;
  localparam int unsigned CHAN_LANE = ARB_BASE + ARB_LANES;
  localparam int unsigned GAP_LANE = CHAN_LANE + 1;
  localparam int unsigned FLD_LANE = CHAN_LANE + 2;
  localparam int unsigned SYM_LANE = CHAN_LANE + 3;
  localparam int unsigned STALE_LANE = CHAN_LANE + 4;
  localparam int unsigned RECORD_LANE = CHAN_LANE + 5;
  localparam int unsigned CONFLATED_LANE = CHAN_LANE + 6;
  localparam int unsigned MESSAGE_LANE = CHAN_LANE + 7;
  localparam int unsigned EVENT_LANE = CHAN_LANE + 8;
  localparam int unsigned TOP_SOURCES = EVENT_LANE + 1;

  localparam bank_map_t TOP_BANKS = channel_banks(
      ARB_BASE, ARB_LANES, GAP_LANE, FLD_LANE, SYM_LANE, STALE_LANE, MESSAGE_LANE
  );

  // The lanes of hfh_arb name STAT_PORT_DISABLED of any port outside the banks
  localparam lane_mask_t TOP_DEEP = lane_mask_t'({ARB_LANES{1'b1}}) << ARB_BASE;

  localparam lane_mask_t TOP_BANK_ONLY = lane(
      FLD_LANE
  ) | lane(
      SYM_LANE
  ) | lane(
      STALE_LANE
  ) | lane(
      MESSAGE_LANE
  );

endpackage
