rtl/common/cz_pkg.sv
rtl/common/cz_rr_arb.sv
rtl/common/cz_fifo.sv
rtl/net/cz_ni_pkg.sv
rtl/net/cz_ni_stage.sv
rtl/net/cz_ni_src.sv
rtl/net/cz_ni_tx.sv
rtl/net/cz_ni_rx.sv
rtl/net/cz_ni.sv
dv/mesh/mesh_tb_pkg.sv
dv/mesh/ni_loopback.sv
dv/mesh/tb_ni_sock.sv
