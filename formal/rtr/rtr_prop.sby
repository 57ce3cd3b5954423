# Router properties at the centre of a 3 by 3 mesh, request router (2 VCs)
# and response router (4 VCs). The safety properties and the grant bound are
# separate tasks, each an unbounded proof, and the bmc tasks bound the
# safety properties to a stated depth.
[tasks]
req_safe req safe
rsp_safe rsp safe
req_grant req grant
rsp_grant rsp grant
req_safe_bmc req safe bmc
rsp_safe_bmc rsp safe bmc

[options]
~bmc: mode prove
bmc: mode bmc
bmc: depth 12

[engines]
~bmc: abc pdr
bmc: abc bmc3

[script]
req: read_slang --ignore-assertions -G NUM_VC=2 cz_pkg.sv cz_rtr_pkg.sv cz_rr_arb.sv cz_route.sv cz_rtr_input.sv cz_rtr_valloc.sv cz_rtr_salloc.sv cz_rtr_output.sv cz_rtr.sv cz_rtr_prop_fv.sv --top cz_rtr_prop_fv
rsp: read_slang --ignore-assertions -G NUM_VC=4 cz_pkg.sv cz_rtr_pkg.sv cz_rr_arb.sv cz_route.sv cz_rtr_input.sv cz_rtr_valloc.sv cz_rtr_salloc.sv cz_rtr_output.sv cz_rtr.sv cz_rtr_prop_fv.sv --top cz_rtr_prop_fv
safe: read_slang -G CHECK_GRANT=0 cz_rtr_prop_top.sv --top cz_rtr_prop_top
grant: read_slang -G CHECK_SAFETY=0 cz_rtr_prop_top.sv --top cz_rtr_prop_top
prep -top cz_rtr_prop_top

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
