+incdir+dv/sock_agent
rtl/common/cz_pkg.sv
rtl/sock/cz_sock_pkg.sv
rtl/sock/cz_sock_agent_pkg.sv
dv/sock_agent/tb_sock_agent_pkg.sv
rtl/common/cz_rr_arb.sv
rtl/common/cz_fifo.sv
rtl/ram/fakeregfile_64x64.sv
rtl/ram/fakeregfile_128x64.sv
rtl/common/cz_ram_1r1w.sv
rtl/coh/cz_agent_tx.sv
rtl/sock/cz_sock_rr.sv
rtl/sock/cz_sock_agent_trk.sv
rtl/sock/cz_sock_agent_tx.sv
rtl/sock/cz_sock_snoop.sv
rtl/sock/cz_sock_agent.sv
dv/sock_agent/tb_sock_agent.sv
