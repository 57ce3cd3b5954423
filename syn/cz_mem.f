rtl/common/cz_pkg.sv
rtl/common/cz_fifo.sv
rtl/common/cz_rr_arb.sv
rtl/common/cz_ram_1r1w.sv
rtl/coh/cz_mem.sv
