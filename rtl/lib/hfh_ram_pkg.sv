// Macro catalogue and column planning for the single-port RAM wrapper.
package hfh_ram_pkg;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
  } macro_t;

  localparam int unsigned MACRO_KINDS = 15;

  // Order matches the branches of hfh_ram_macro
  localparam macro_t MACROS[MACRO_KINDS] = '{
      '{depth: 2048, width: 39},
      '{depth: 256, width: 256},
      '{depth: 64, width: 256},
      '{depth: 128, width: 64},
      '{depth: 256, width: 32},
      '{depth: 256, width: 34},
      '{depth: 64, width: 21},
      '{depth: 64, width: 25},
      '{depth: 64, width: 28},
      '{depth: 256, width: 128},
      '{depth: 256, width: 64},
      '{depth: 32, width: 46},
      '{depth: 512, width: 8},
      '{depth: 64, width: 20},
      '{depth: 64, width: 22}
  };

  // Two-port register files, one write and one read port, in the order of the branches of hfh_ram_rf
  localparam int unsigned RF_KINDS = 3;

  localparam macro_t RF_MACROS[RF_KINDS] = '{
      '{depth: 32, width: 46},
      '{depth: 64, width: 64},
      '{depth: 128, width: 64}
  };

  // Arrays at or under this size are kept in flops
  localparam longint unsigned FLOP_LIMIT_BITS = 4096;

  // A FIFO of at least 8 words past 2,048 bits also goes on a register file, because its two
  // head registers then replace most of its flops
  localparam int unsigned FIFO_RAM_MIN_DEPTH = 8;
  localparam longint unsigned FIFO_RAM_MIN_BITS = 2048;

  // Area of one macro counted as this many extra bits, so fewer macros win a near tie
  localparam longint unsigned MACRO_OVERHEAD_BITS = 2048;

  typedef struct packed {
    int unsigned primary;         // macro kind of the main columns
    int unsigned primary_cols;
    int unsigned secondary;       // macro kind of the remainder columns
    int unsigned secondary_cols;
  } plan_t;

  function automatic int unsigned macro_addr_w(input int unsigned kind);
    return $clog2(MACROS[kind].depth);
  endfunction

  function automatic int unsigned div_up(input int unsigned value, input int unsigned unit);
    return (value + unit - 1) / unit;
  endfunction

  // A read-mux cell per row past the first and per bit is counted as mux_bits bits of storage
  function automatic longint unsigned grid_cost(input int unsigned kind, input int unsigned depth,
                                                input int unsigned width,
                                                input int unsigned mux_bits = 0);
    longint unsigned count;
    longint unsigned rows;
    rows  = longint'(div_up(depth, MACROS[kind].depth));
    count = rows * longint'(div_up(width, MACROS[kind].width));
    return count * (longint'(MACROS[kind].depth) * longint'(MACROS[kind].width) + MACRO_OVERHEAD_BITS)
        + (rows - 1) * longint'(width) * longint'(mux_bits);
  endfunction

  // Cheapest single kind for a width, or a cheaper pair: whole columns of one kind plus the rest in another
  function automatic plan_t plan(input int unsigned depth, input int unsigned width,
                                 input int unsigned mux_bits = 0);
    plan_t           best;
    longint unsigned best_cost;
    longint unsigned cost;
    int unsigned     cols;
    int unsigned     rest;
    best = '{
        primary: 0,
        primary_cols: div_up(width, MACROS[0].width),
        secondary: 0,
        secondary_cols: 0
    };
    best_cost = grid_cost(0, depth, width, mux_bits);
    for (int unsigned kind = 0; kind < MACRO_KINDS; kind++) begin
      cost = grid_cost(kind, depth, width, mux_bits);
      if (cost < best_cost) begin
        best_cost = cost;
        best = '{
            primary: kind,
            primary_cols: div_up(width, MACROS[kind].width),
            secondary: 0,
            secondary_cols: 0
        };
      end
      cols = width / MACROS[kind].width;
      rest = width - cols * MACROS[kind].width;
      if (cols > 0 && rest > 0) begin
        for (int unsigned other = 0; other < MACRO_KINDS; other++) begin
          cost = grid_cost(kind, depth, cols * MACROS[kind].width, mux_bits) +
              grid_cost(other, depth, rest, mux_bits);
          if (cost < best_cost) begin
            best_cost = cost;
            best = '{
                primary: kind,
                primary_cols: cols,
                secondary: other,
                secondary_cols: div_up(rest, MACROS[other].width)
            };
          end
        end
      end
    end
    return best;
  endfunction

  // Cheapest register file deep enough for the array, in columns of one kind
  function automatic int unsigned rf_kind(input int unsigned depth, input int unsigned width);
    int unsigned     best;
    longint unsigned best_cost;
    longint unsigned cost;
    best      = RF_KINDS - 1;
    best_cost = '1;
    for (int unsigned kind = 0; kind < RF_KINDS; kind++) begin
      cost = longint'(div_up(width, RF_MACROS[kind].width)) *
          (longint'(RF_MACROS[kind].depth) * longint'(RF_MACROS[kind].width) + MACRO_OVERHEAD_BITS);
      if (depth <= RF_MACROS[kind].depth && cost < best_cost) begin
        best_cost = cost;
        best = kind;
      end
    end
    return best;
  endfunction

endpackage
