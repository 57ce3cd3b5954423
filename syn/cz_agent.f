rtl/common/cz_pkg.sv
rtl/sock/cz_sock_pkg.sv
rtl/coh/cz_agent_pkg.sv
rtl/common/cz_fifo.sv
rtl/common/cz_rr_arb.sv
rtl/ram/fakeram7_256x256.sv
rtl/ram/fakeram_256x64.sv
rtl/ram/fakeregfile_64x64.sv
rtl/ram/fakeregfile_128x64.sv
rtl/common/cz_ram_1r1w.sv
rtl/coh/cz_agent_rx.sv
rtl/coh/cz_agent_mshr.sv
rtl/coh/cz_agent_wb.sv
rtl/coh/cz_agent_probe.sv
rtl/coh/cz_agent_fill.sv
rtl/coh/cz_agent_tx.sv
rtl/coh/cz_agent.sv
