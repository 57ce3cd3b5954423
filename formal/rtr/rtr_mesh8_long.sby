# Credit and buffer safety of the request router at node 27 of an 8 by 8
# mesh, unbounded. A long run, outside make formal's default set.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-assertions cz_pkg.sv cz_rtr_pkg.sv cz_rr_arb.sv cz_route.sv cz_rtr_input.sv cz_rtr_valloc.sv cz_rtr_salloc.sv cz_rtr_output.sv cz_rtr.sv cz_rtr_fv.sv --top cz_rtr_fv
read_verilog -formal cz_rtr_fv_top.v
prep -top cz_rtr_fv_top

[files]
../../rtl/common/cz_pkg.sv
../../rtl/net/cz_rtr_pkg.sv
../../rtl/common/cz_rr_arb.sv
../../rtl/net/cz_route.sv
../../rtl/net/cz_rtr_input.sv
../../rtl/net/cz_rtr_valloc.sv
../../rtl/net/cz_rtr_salloc.sv
../../rtl/net/cz_rtr_output.sv
../../rtl/net/cz_rtr.sv
cz_rtr_fv.sv
cz_rtr_fv_top.v
