# Router properties at the centre of a 3 by 3 mesh, request router (2 VCs)
# and response router (4 VCs). The safety tasks are unbounded proofs by
# induction. The grant bound tasks are long runs, outside the default set.
[tasks]
req_ind req safe ind default
rsp_ind rsp safe ind default
req_grant req grant pdr
rsp_grant rsp grant pdr

[options]
ind: mode prove
ind: depth 1
pdr: mode prove

[engines]
ind: smtbmc bitwuzla
pdr: abc pdr

[script]
req: read_slang --ignore-assertions -G NUM_VC=2 cz_pkg.sv cz_rtr_pkg.sv cz_rr_arb.sv cz_route.sv cz_rtr_input.sv cz_rtr_valloc.sv cz_rtr_salloc.sv cz_rtr_output.sv cz_rtr.sv cz_rtr_prop_fv.sv --top cz_rtr_prop_fv
rsp: read_slang --ignore-assertions -G NUM_VC=4 cz_pkg.sv cz_rtr_pkg.sv cz_rr_arb.sv cz_route.sv cz_rtr_input.sv cz_rtr_valloc.sv cz_rtr_salloc.sv cz_rtr_output.sv cz_rtr.sv cz_rtr_prop_fv.sv --top cz_rtr_prop_fv
safe: read_slang -G CHECK_GRANT=0 cz_rtr_prop_top.sv --top cz_rtr_prop_top
grant: read_slang -G CHECK_SAFETY=0 cz_rtr_prop_top.sv --top cz_rtr_prop_top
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
