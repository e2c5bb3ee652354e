formal/seq_once_engine.sv
dv/formal_sva/seq_once_sva.sv
dv/formal_sva/tb_seq_once.sv
