+incdir+dv/top
dv/top/tb_top_pkg.sv
dv/top/tb_mac.sv
dv/top/tb_sink.sv
dv/top/tb_axil_master.sv
dv/top/tb_replay_source.sv
dv/top/tb_model.sv
dv/top/tb_top.sv
