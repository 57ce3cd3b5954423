-f rtl/cz_fabric.f
+incdir+dv/top
dv/top/cz_tb_l2_if.sv
dv/top/cz_tb_axi_if.sv
dv/top/cz_tb_apb_if.sv
dv/top/cz_tb_ctl_if.sv
dv/top/cz_tb_pkg.sv
dv/top/cz_tb_reset_pins.sv
dv/top/tb_top.sv
dv/top/tb_top_k3.sv
dv/top/tb_top_k2_d64.sv
dv/top/tb_top_k3_d64.sv
dv/top/tb_top_k7.sv
dv/top/tb_top_k8.sv
dv/top/tb_top_k7_die.sv
dv/top/tb_top_k8_die.sv
dv/sva/cz_rtr_sva.sv
dv/sva/cz_home_sva.sv
