rtl/common/cz_pkg.sv
rtl/coh/cz_amo.sv
