rtl/common/cz_pkg.sv
rtl/common/cz_rr_arb.sv
rtl/net/cz_rtr_pkg.sv
rtl/net/cz_route.sv
rtl/net/cz_rtr_input.sv
rtl/net/cz_rtr_output.sv
rtl/net/cz_rtr_valloc.sv
rtl/net/cz_rtr_salloc.sv
rtl/net/cz_rtr.sv
rtl/net/cz_reach.sv
dv/ft/ft_tb_pkg.sv
dv/ft/tb_ft.sv
dv/ft/tb_ft_k7.sv
dv/ft/tb_ft_k8.sv
