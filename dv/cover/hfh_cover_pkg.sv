package hfh_cover_pkg;

  import hfh_pkg::*;

  // STATISTICS DECODE

  function automatic logic chan_stat(input stat_inc_t inc, input int unsigned index);
    return inc.valid && (inc.id >= STAT_ID_W'(CHAN_STAT_BASE)) && (inc.id[3:0] == 4'(index));
  endfunction

  function automatic logic port_stat(input stat_inc_t inc, input int unsigned index);
    return inc.valid && (inc.id >= STAT_ID_W'(PORT_STAT_BASE)) &&
        (inc.id < STAT_ID_W'(CHAN_STAT_BASE)) && (inc.id[3:0] == 4'(index));
  endfunction

  function automatic logic global_stat(input stat_inc_t inc, input int unsigned id);
    return inc.valid && (inc.id == STAT_ID_W'(GLOBAL_STAT_BASE + id));
  endfunction

endpackage
