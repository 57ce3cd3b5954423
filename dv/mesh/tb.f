rtl/common/cz_pkg.sv
rtl/common/cz_rr_arb.sv
rtl/common/cz_fifo.sv
rtl/net/cz_rtr_pkg.sv
rtl/net/cz_route.sv
rtl/net/cz_rtr_input.sv
rtl/net/cz_rtr_output.sv
rtl/net/cz_rtr_valloc.sv
rtl/net/cz_rtr_salloc.sv
rtl/net/cz_rtr.sv
rtl/net/cz_ni_pkg.sv
rtl/net/cz_ni_stage.sv
rtl/net/cz_ni_src.sv
rtl/net/cz_ni_tx.sv
rtl/net/cz_ni_rx.sv
rtl/net/cz_ni.sv
dv/mesh/mesh_tb_pkg.sv
dv/mesh/mesh_traffic.sv
dv/mesh/ni_loopback.sv
dv/mesh/tb_ni.sv
dv/mesh/tb_mesh.sv
dv/mesh/tb_mesh_k2.sv
dv/mesh/tb_mesh_k8.sv
dv/sva/cz_rtr_sva.sv
