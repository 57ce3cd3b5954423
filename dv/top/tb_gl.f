rtl/common/cz_pkg.sv
rtl/sock/cz_sock_pkg.sv
rtl/ram/fakeram7_256x256.sv
rtl/ram/fakeram_256x64.sv
rtl/ram/fakeregfile_64x64.sv
rtl/ram/fakeregfile_128x64.sv
+incdir+dv/top
+define+CZ_NETLIST
dv/top/cz_tb_l2_if.sv
dv/top/cz_tb_axi_if.sv
dv/top/cz_tb_apb_if.sv
dv/top/cz_tb_ctl_if.sv
dv/top/cz_tb_pkg.sv
dv/top/cz_tb_reset_pins.sv
dv/top/tb_top.sv
dv/top/cz_fabric_gl.sv
dv/top/tb_top_gl.sv
