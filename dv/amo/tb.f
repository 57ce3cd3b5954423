rtl/common/cz_pkg.sv
rtl/coh/cz_amo.sv
dv/amo/tb_amo.sv
