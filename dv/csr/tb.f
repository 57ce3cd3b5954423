rtl/common/cz_pkg.sv
rtl/sock/cz_sock_pkg.sv
rtl/top/cz_csr_pkg.sv
rtl/top/cz_csr.sv
rtl/top/cz_cfg_rx.sv
dv/csr/tb_csr.sv
dv/csr/tb_csr_tops.sv
