// Statistics lanes of the top and the layout of the channel counter banks.
package hfh_stats_pkg;

  import hfh_pkg::*;

  localparam int unsigned MAX_SOURCES = 64;
  localparam int unsigned BANKS = 9;
  localparam int unsigned INDEX_W = 4;
  localparam int unsigned INDICES = 1 << INDEX_W;
  localparam int unsigned FIELDS_MAX = 3;

  typedef logic [MAX_SOURCES-1:0] lane_mask_t;
  typedef logic [INDICES-1:0] index_mask_t;

  // A bank with no lanes is not built
  typedef struct packed {
    index_mask_t indices;  // channel counter indices kept in a row, lowest in the lowest field
    lane_mask_t  lanes;    // sources whose pulses of those indices the bank takes
  } bank_t;

  typedef bank_t [BANKS-1:0] bank_map_t;

  localparam bank_map_t NO_BANKS = '0;

  // A fixed counter takes every pulse of its lanes that names its id, and one with no lanes is not
  // built
  localparam int unsigned FIXED = 40;

  typedef struct packed {
    logic [STAT_ID_W-1:0] id;
    lane_mask_t           lanes;
  } fixed_t;

  typedef fixed_t [FIXED-1:0] fixed_map_t;

  localparam fixed_map_t NO_FIXED = '0;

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

  // These constant functions run during elaboration only, to build TOP_BANKS and TOP_FIXED.
  // verilator coverage_off
  function automatic lane_mask_t lane(input int unsigned source);
    return lane_mask_t'(1) << source;
  endfunction

  function automatic index_mask_t index_bit(input int unsigned index);
    return index_mask_t'(1) << index;
  endfunction

  // Banks of the top: the lanes of hfh_arb name one channel at a time, so its ten indices share
  // four banks of up to three fields. The skips of hfh_fld and hfh_sym get a bank each because
  // both can pulse in one cycle.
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
    for (int unsigned position = 0; position < ARB_INDICES; position++) begin
      map[position/FIELDS_MAX].indices |= index_bit(ARB_INDEX[position]);
      map[position/FIELDS_MAX].lanes = arb;
    end
    map[4] = '{indices: index_bit(STAT_CHAN_SKIPPED), lanes: lane(fld)};
    map[5] = '{indices: index_bit(STAT_CHAN_SKIPPED), lanes: lane(sym)};
    map[6] = '{indices: index_bit(STAT_CHAN_REPLAY_DROP), lanes: lane(gap)};
    map[7] = '{indices: index_bit(STAT_CHAN_REPLAY_STALE), lanes: lane(book_stale)};
    map[8] = '{indices: index_bit(STAT_CHAN_MESSAGES), lanes: lane(book_message)};
    return map;
  endfunction
  // verilator coverage_on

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

  // This constant function runs during elaboration only, to build TOP_FIXED.
  // verilator coverage_off
  // Fixed counters of the top: one per lane of hfh_rx and hfh_hdr, one for the init drops of the
  // four ports, one per port for the STAT_PORT_DISABLED pulses of the lanes of hfh_arb, and one
  // per global counter of the other units.
  function automatic fixed_map_t fixed_counters();
    fixed_map_t map;
    lane_mask_t arb;
    int unsigned slot;
    logic [STAT_ID_W-1:0] port_base;
    map  = NO_FIXED;
    arb  = lane_mask_t'({ARB_LANES{1'b1}}) << ARB_BASE;
    slot = 0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      port_base = STAT_ID_W'(PORT_STAT_BASE + 16 * port);
      for (int unsigned index = 0; index < RX_INIT_DROP_LANE; index++) begin
        map[slot] = '{
            id: port_base + STAT_ID_W'(index),
            lanes: lane(RX_BASE + RX_LANES * port + index)
        };
        slot++;
      end
      map[slot] = '{
          id: port_base + STAT_ID_W'(STAT_PORT_HDR_DROP),
          lanes: lane(HDR_BASE + HDR_LANES * port)
      };
      map[slot+1] = '{
          id: port_base + STAT_ID_W'(STAT_PORT_MISS),
          lanes: lane(HDR_BASE + HDR_LANES * port + 1)
      };
      map[slot+2] = '{id: port_base + STAT_ID_W'(STAT_PORT_DISABLED), lanes: arb};
      map[FIXED-1].lanes |= lane(RX_BASE + RX_LANES * port + RX_INIT_DROP_LANE);
      slot += 3;
    end
    map[FIXED-1].id = STAT_ID_W'(GLOBAL_STAT_BASE + STAT_INIT_DROP);
    map[slot] = '{id: STAT_ID_W'(GLOBAL_STAT_BASE + STAT_MATCH_FULL), lanes: lane(CHAN_LANE)};
    map[slot+1] = '{
        id: STAT_ID_W'(GLOBAL_STAT_BASE + STAT_REPLAY_NO_CHAN),
        lanes: lane(GAP_LANE)
    };
    map[slot+2] = '{id: STAT_ID_W'(GLOBAL_STAT_BASE + STAT_RECORDS), lanes: lane(RECORD_LANE)};
    map[slot+3] = '{
        id: STAT_ID_W'(GLOBAL_STAT_BASE + STAT_CONFLATED),
        lanes: lane(CONFLATED_LANE)
    };
    map[slot+4] = '{id: STAT_ID_W'(GLOBAL_STAT_BASE + STAT_EVENTS), lanes: lane(EVENT_LANE)};
    return map;
  endfunction
  // verilator coverage_on

  localparam fixed_map_t TOP_FIXED = fixed_counters();

  // Every lane of the top is served by the banks and the fixed counters, so none has a queue
  localparam lane_mask_t TOP_DEEP = '0;
  localparam lane_mask_t TOP_NO_QUEUE = '1;

endpackage
