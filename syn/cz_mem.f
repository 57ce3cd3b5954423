rtl/common/cz_pkg.sv
rtl/coh/cz_mem_pkg.sv
rtl/common/cz_fifo.sv
rtl/common/cz_rr_arb.sv
rtl/ram/fakeram7_256x256.sv
rtl/ram/fakeram_256x64.sv
rtl/ram/fakeregfile_64x64.sv
rtl/ram/fakeregfile_128x64.sv
rtl/common/cz_ram_1r1w.sv
rtl/coh/cz_mem_rd.sv
rtl/coh/cz_mem_wr.sv
rtl/coh/cz_mem.sv
