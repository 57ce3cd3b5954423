# Round-robin arbiter against a reference model at sizes 1, 2, 3, 5, 8 and
# 56, proved for all time by abc pdr. Induction cannot close, because the
# top cannot see the arbiter's pointer to match it with the reference's.
# The cover task reaches a wrap-around grant at every size above 1.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 6

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --ignore-assertions cz_pkg.sv cz_rr_arb.sv cz_rr_arb_ref.sv cz_rr_arb_pair_fv.sv --top cz_rr_arb_pair_fv
read_slang cz_rr_arb_fv_top.sv --top cz_rr_arb_fv_top
prep -top cz_rr_arb_fv_top

[files]
../../rtl/common/cz_pkg.sv
../../rtl/common/cz_rr_arb.sv
cz_rr_arb_ref.sv
cz_rr_arb_pair_fv.sv
cz_rr_arb_fv_top.sv
