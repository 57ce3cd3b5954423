rtl/common/cz_pkg.sv
rtl/net/cz_reach.sv
