rtl/hfh_fld/hfh_fld_pkg.sv
rtl/hfh_fld/hfh_fld_gather.sv
rtl/hfh_fld/hfh_fld_locate.sv
rtl/hfh_fld/hfh_fld_assemble.sv
rtl/hfh_fld/hfh_fld_scale.sv
rtl/hfh_fld/hfh_fld_norm.sv
rtl/hfh_fld/hfh_fld.sv
