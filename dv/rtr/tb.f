rtl/common/cz_pkg.sv
rtl/net/cz_rtr_pkg.sv
rtl/common/cz_rr_arb.sv
rtl/net/cz_route.sv
rtl/net/cz_rtr_input.sv
rtl/net/cz_rtr_valloc.sv
rtl/net/cz_rtr_salloc.sv
rtl/net/cz_rtr_output.sv
rtl/net/cz_rtr.sv
dv/rtr/tb_rtr_pkg.sv
dv/rtr/tb_rtr_env.sv
dv/rtr/tb_rtr_req.sv
dv/rtr/tb_rtr_rsp.sv
dv/sva/cz_rtr_sva.sv
