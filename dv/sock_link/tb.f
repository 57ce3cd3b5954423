rtl/common/cz_pkg.sv
rtl/sock/cz_sock_pkg.sv
rtl/common/cz_rr_arb.sv
rtl/sock/cz_sock_link_credit.sv
rtl/sock/cz_sock_link_ret.sv
rtl/sock/cz_sock_link_rsp_buf.sv
rtl/sock/cz_sock_link_ctrl.sv
rtl/sock/cz_sock_link_rx.sv
rtl/sock/cz_sock_link_tx.sv
rtl/sock/cz_sock_link.sv
+incdir+dv/sock_link
dv/sock_link/tb_sock_link_pkg.sv
dv/sock_link/tb_sock_link_env.sv
dv/sock_link/tb_sock_link.sv
dv/sock_link/tb_sock_link_d3.sv
dv/sock_link/tb_sock_link_d1.sv
dv/sva/cz_sock_link_sva.sv
