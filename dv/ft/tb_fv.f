rtl/common/cz_pkg.sv
rtl/net/cz_reach.sv
formal/reach/cz_reach_fv.sv
dv/ft/tb_reach_fv.sv
dv/ft/tb_reach_fv_k4.sv
