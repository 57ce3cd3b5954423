rtl/common/cz_pkg.sv
rtl/sock/cz_sock_pkg.sv
rtl/common/cz_fifo.sv
rtl/common/cz_rr_arb.sv
rtl/io/cz_iop_pkg.sv
rtl/io/cz_iop_split.sv
rtl/io/cz_iop_rd.sv
rtl/io/cz_iop_wr.sv
rtl/io/cz_iop_tx.sv
rtl/io/cz_iop.sv
