# Router properties at the centre of a 3 by 3 mesh, request router (2 VCs)
# and response router (4 VCs), proved for all time by induction.
[tasks]
req_ind req default
rsp_ind rsp default

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
req: read_slang --ignore-assertions -G NUM_VC=2 cz_pkg.sv cz_rtr_pkg.sv cz_rr_arb.sv cz_route.sv cz_rtr_input.sv cz_rtr_valloc.sv cz_rtr_salloc.sv cz_rtr_output.sv cz_rtr.sv cz_rtr_prop_fv.sv --top cz_rtr_prop_fv
rsp: read_slang --ignore-assertions -G NUM_VC=4 cz_pkg.sv cz_rtr_pkg.sv cz_rr_arb.sv cz_route.sv cz_rtr_input.sv cz_rtr_valloc.sv cz_rtr_salloc.sv cz_rtr_output.sv cz_rtr.sv cz_rtr_prop_fv.sv --top cz_rtr_prop_fv
read_slang cz_rtr_prop_top.sv --top cz_rtr_prop_top
prep -top cz_rtr_prop_top
flatten
memory_map
opt -full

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
cz_rtr_prop_fv.sv
cz_rtr_prop_top.sv
