-f rtl/cz_fabric.f
+incdir+dv/top
+incdir+dv/sock
dv/top/cz_tb_l2_if.sv
dv/top/cz_tb_axi_if.sv
dv/top/cz_tb_apb_if.sv
dv/top/cz_tb_ctl_if.sv
dv/top/cz_tb_pkg.sv
dv/sock/cz_sock_phy_if.sv
dv/sock/cz_sock_phy.sv
dv/sock/cz_sock_tb_pkg.sv
dv/sock/tb_sock.sv
dv/sock/tb_sock_k2.sv
dv/sock/tb_sock_k3.sv
dv/sock/tb_sock_k8.sv
