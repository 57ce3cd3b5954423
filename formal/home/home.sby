# Home slice with two tiles and two lines in one set of a 4-set directory,
# starting from any directory that the entries' rules allow. The bmc task
# checks single writer and exact acknowledgement counts on the shipped home
# to the depth that one Inv sequence needs (see the verification plan), and
# the cover task must reach every cover. bmc_long and cover_long go two
# cycles further, to the longest Inv sequence, and are outside the default
# set.
[tasks]
bmc default
cover default
bmc_long
cover_long

[options]
bmc: mode bmc
bmc: depth 10
bmc_long: mode bmc
bmc_long: depth 12
cover: mode cover
cover: depth 10
cover_long: mode cover
cover_long: depth 12
vcd_sim on

[engines]
bmc: smtbmc bitwuzla
bmc_long: abc bmc3
cover: smtbmc bitwuzla
cover_long: smtbmc bitwuzla

[script]
read_slang --ignore-assertions -G K=2 -G DIR_SETS=4 cz_pkg.sv cz_home_pkg.sv cz_sock_pkg.sv cz_rr_arb.sv cz_ram_sp.sv cz_ram_1r1w.sv cz_amo.sv cz_dir_ecc_enc.sv cz_dir_ecc_chk.sv cz_dir_ecc_fix.sv cz_dir_match.sv cz_dir_victim.sv cz_dir.sv cz_home_lbuf.sv cz_home_trk.sv cz_home_seq.sv cz_home_tx.sv cz_home_action.sv cz_home_proxy_action.sv cz_home_proxy_link.sv cz_home_proxy_giveup.sv cz_home_proxy_ctl.sv cz_home_resp.sv cz_home_pipe.sv cz_home_amo.sv cz_home.sv cz_home_prop_fv.sv --top cz_home_prop_fv
bmc: read_slang cz_home_prop_top.sv --top cz_home_prop_top
bmc_long: read_slang cz_home_prop_top.sv --top cz_home_prop_top
cover: read_slang cz_home_prop_top.sv --top cz_home_prop_top
cover_long: read_slang -G LONG_COVERS=1 cz_home_prop_top.sv --top cz_home_prop_top
prep -top cz_home_prop_top
flatten
memory_map
opt
# The AIGER model of abc needs techmap ahead of setundef, or x bits remain
bmc_long: techmap
setundef -undriven -anyseq
setundef -anyseq

[files]
../../rtl/common/cz_pkg.sv
../../rtl/coh/cz_home_pkg.sv
../../rtl/sock/cz_sock_pkg.sv
../../rtl/common/cz_rr_arb.sv
../../rtl/common/cz_ram_sp.sv
../../rtl/common/cz_ram_1r1w.sv
../../rtl/coh/cz_amo.sv
../../rtl/coh/cz_dir_ecc_enc.sv
../../rtl/coh/cz_dir_ecc_chk.sv
../../rtl/coh/cz_dir_ecc_fix.sv
../../rtl/coh/cz_dir_match.sv
../../rtl/coh/cz_dir_victim.sv
../../rtl/coh/cz_dir.sv
../../rtl/coh/cz_home_lbuf.sv
../../rtl/coh/cz_home_trk.sv
../../rtl/coh/cz_home_seq.sv
../../rtl/coh/cz_home_tx.sv
../../rtl/coh/cz_home_action.sv
../../rtl/coh/cz_home_proxy_action.sv
../../rtl/coh/cz_home_proxy_link.sv
../../rtl/coh/cz_home_proxy_giveup.sv
../../rtl/coh/cz_home_proxy_ctl.sv
../../rtl/coh/cz_home_resp.sv
../../rtl/coh/cz_home_pipe.sv
../../rtl/coh/cz_home_amo.sv
../../rtl/coh/cz_home.sv
cz_home_prop_fv.sv
cz_home_prop_top.sv
