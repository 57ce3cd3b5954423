# Two link ends at LINK_DELAY = 1 joined by a PHY model with stalls of a
# whole direction. The default tasks prove for all time, by k-induction of
# depth 2 with the invariants of one session: the credits task the credit,
# buffer and rule properties, and each stream task the marked flits of one
# stream of end 0. The cover task must reach both marked flits through.
# Outside the default set, the _pdr tasks try the same without the
# invariants by abc pdr, and the _bmc tasks check to depth 50 by abc bmc3,
# both with the link going down and training again, and cover_long reaches
# a marked flit after a link-down. The retry task proves the recovery rule
# on one end's state machine alone, with every input free.
[tasks]
credits default
req default
snp default
rsph default
rspa default
cover default
retry default
credits_pdr aig
req_pdr aig
snp_pdr aig
rsph_pdr aig
rspa_pdr aig
credits_bmc aig
req_bmc aig
cover_long

[options]
credits: mode prove
credits: depth 2
credits_pdr: mode prove
req: mode prove
req: depth 2
req_pdr: mode prove
snp: mode prove
snp: depth 2
snp_pdr: mode prove
rsph: mode prove
rsph: depth 2
rsph_pdr: mode prove
rspa: mode prove
rspa: depth 2
rspa_pdr: mode prove
credits_bmc: mode bmc
credits_bmc: depth 50
req_bmc: mode bmc
req_bmc: depth 50
cover: mode cover
cover: depth 20
cover_long: mode cover
cover_long: depth 45
retry: mode prove
retry: depth 3

[engines]
credits: smtbmc bitwuzla
credits_pdr: abc pdr
req: smtbmc bitwuzla
req_pdr: abc pdr
snp: smtbmc bitwuzla
snp_pdr: abc pdr
rsph: smtbmc bitwuzla
rsph_pdr: abc pdr
rspa: smtbmc bitwuzla
rspa_pdr: abc pdr
credits_bmc: abc bmc3
req_bmc: abc bmc3
# On the gate-level model Yices reached the cover in 62 s of processor time,
# Bitwuzla in 255 s. The proofs took the same time on either.
cover: smtbmc yices
cover_long: smtbmc bitwuzla
retry: smtbmc bitwuzla

[script]
credits: read_slang --ignore-assertions -G ONE_SESSION=1 cz_pkg.sv cz_sock_pkg.sv cz_rr_arb.sv cz_sock_link_credit.sv cz_sock_link_ret.sv cz_sock_link_rsp_buf.sv cz_sock_link_rx.sv cz_sock_link_tx.sv cz_sock_link_ctrl.sv cz_sock_link.sv cz_sock_link_prop_fv.sv --top cz_sock_link_prop_fv
credits_pdr: read_slang --ignore-assertions cz_pkg.sv cz_sock_pkg.sv cz_rr_arb.sv cz_sock_link_credit.sv cz_sock_link_ret.sv cz_sock_link_rsp_buf.sv cz_sock_link_rx.sv cz_sock_link_tx.sv cz_sock_link_ctrl.sv cz_sock_link.sv cz_sock_link_prop_fv.sv --top cz_sock_link_prop_fv
req: read_slang --ignore-assertions -G WATCH=0 -G ONE_SESSION=1 cz_pkg.sv cz_sock_pkg.sv cz_rr_arb.sv cz_sock_link_credit.sv cz_sock_link_ret.sv cz_sock_link_rsp_buf.sv cz_sock_link_rx.sv cz_sock_link_tx.sv cz_sock_link_ctrl.sv cz_sock_link.sv cz_sock_link_prop_fv.sv --top cz_sock_link_prop_fv
req_pdr: read_slang --ignore-assertions -G WATCH=0 cz_pkg.sv cz_sock_pkg.sv cz_rr_arb.sv cz_sock_link_credit.sv cz_sock_link_ret.sv cz_sock_link_rsp_buf.sv cz_sock_link_rx.sv cz_sock_link_tx.sv cz_sock_link_ctrl.sv cz_sock_link.sv cz_sock_link_prop_fv.sv --top cz_sock_link_prop_fv
snp: read_slang --ignore-assertions -G WATCH=1 -G ONE_SESSION=1 cz_pkg.sv cz_sock_pkg.sv cz_rr_arb.sv cz_sock_link_credit.sv cz_sock_link_ret.sv cz_sock_link_rsp_buf.sv cz_sock_link_rx.sv cz_sock_link_tx.sv cz_sock_link_ctrl.sv cz_sock_link.sv cz_sock_link_prop_fv.sv --top cz_sock_link_prop_fv
snp_pdr: read_slang --ignore-assertions -G WATCH=1 cz_pkg.sv cz_sock_pkg.sv cz_rr_arb.sv cz_sock_link_credit.sv cz_sock_link_ret.sv cz_sock_link_rsp_buf.sv cz_sock_link_rx.sv cz_sock_link_tx.sv cz_sock_link_ctrl.sv cz_sock_link.sv cz_sock_link_prop_fv.sv --top cz_sock_link_prop_fv
rsph: read_slang --ignore-assertions -G WATCH=2 -G ONE_SESSION=1 cz_pkg.sv cz_sock_pkg.sv cz_rr_arb.sv cz_sock_link_credit.sv cz_sock_link_ret.sv cz_sock_link_rsp_buf.sv cz_sock_link_rx.sv cz_sock_link_tx.sv cz_sock_link_ctrl.sv cz_sock_link.sv cz_sock_link_prop_fv.sv --top cz_sock_link_prop_fv
rsph_pdr: read_slang --ignore-assertions -G WATCH=2 cz_pkg.sv cz_sock_pkg.sv cz_rr_arb.sv cz_sock_link_credit.sv cz_sock_link_ret.sv cz_sock_link_rsp_buf.sv cz_sock_link_rx.sv cz_sock_link_tx.sv cz_sock_link_ctrl.sv cz_sock_link.sv cz_sock_link_prop_fv.sv --top cz_sock_link_prop_fv
rspa: read_slang --ignore-assertions -G WATCH=3 -G ONE_SESSION=1 cz_pkg.sv cz_sock_pkg.sv cz_rr_arb.sv cz_sock_link_credit.sv cz_sock_link_ret.sv cz_sock_link_rsp_buf.sv cz_sock_link_rx.sv cz_sock_link_tx.sv cz_sock_link_ctrl.sv cz_sock_link.sv cz_sock_link_prop_fv.sv --top cz_sock_link_prop_fv
rspa_pdr: read_slang --ignore-assertions -G WATCH=3 cz_pkg.sv cz_sock_pkg.sv cz_rr_arb.sv cz_sock_link_credit.sv cz_sock_link_ret.sv cz_sock_link_rsp_buf.sv cz_sock_link_rx.sv cz_sock_link_tx.sv cz_sock_link_ctrl.sv cz_sock_link.sv cz_sock_link_prop_fv.sv --top cz_sock_link_prop_fv
cover: read_slang --ignore-assertions -G ONE_SESSION=1 cz_pkg.sv cz_sock_pkg.sv cz_rr_arb.sv cz_sock_link_credit.sv cz_sock_link_ret.sv cz_sock_link_rsp_buf.sv cz_sock_link_rx.sv cz_sock_link_tx.sv cz_sock_link_ctrl.sv cz_sock_link.sv cz_sock_link_prop_fv.sv --top cz_sock_link_prop_fv
credits_bmc: read_slang --ignore-assertions cz_pkg.sv cz_sock_pkg.sv cz_rr_arb.sv cz_sock_link_credit.sv cz_sock_link_ret.sv cz_sock_link_rsp_buf.sv cz_sock_link_rx.sv cz_sock_link_tx.sv cz_sock_link_ctrl.sv cz_sock_link.sv cz_sock_link_prop_fv.sv --top cz_sock_link_prop_fv
req_bmc: read_slang --ignore-assertions -G WATCH=0 cz_pkg.sv cz_sock_pkg.sv cz_rr_arb.sv cz_sock_link_credit.sv cz_sock_link_ret.sv cz_sock_link_rsp_buf.sv cz_sock_link_rx.sv cz_sock_link_tx.sv cz_sock_link_ctrl.sv cz_sock_link.sv cz_sock_link_prop_fv.sv --top cz_sock_link_prop_fv
cover_long: read_slang --ignore-assertions cz_pkg.sv cz_sock_pkg.sv cz_rr_arb.sv cz_sock_link_credit.sv cz_sock_link_ret.sv cz_sock_link_rsp_buf.sv cz_sock_link_rx.sv cz_sock_link_tx.sv cz_sock_link_ctrl.sv cz_sock_link.sv cz_sock_link_prop_fv.sv --top cz_sock_link_prop_fv
credits: read_slang -G FLITS=0 -G INVARIANTS=1 cz_sock_link_prop_top.sv --top cz_sock_link_prop_top
credits_pdr: read_slang -G FLITS=0 cz_sock_link_prop_top.sv --top cz_sock_link_prop_top
req: read_slang -G CREDITS=0 -G INVARIANTS=1 cz_sock_link_prop_top.sv --top cz_sock_link_prop_top
req_pdr: read_slang -G CREDITS=0 cz_sock_link_prop_top.sv --top cz_sock_link_prop_top
snp: read_slang -G CREDITS=0 -G INVARIANTS=1 cz_sock_link_prop_top.sv --top cz_sock_link_prop_top
snp_pdr: read_slang -G CREDITS=0 cz_sock_link_prop_top.sv --top cz_sock_link_prop_top
rsph: read_slang -G CREDITS=0 -G INVARIANTS=1 cz_sock_link_prop_top.sv --top cz_sock_link_prop_top
rsph_pdr: read_slang -G CREDITS=0 cz_sock_link_prop_top.sv --top cz_sock_link_prop_top
rspa: read_slang -G CREDITS=0 -G INVARIANTS=1 cz_sock_link_prop_top.sv --top cz_sock_link_prop_top
rspa_pdr: read_slang -G CREDITS=0 cz_sock_link_prop_top.sv --top cz_sock_link_prop_top
cover: read_slang cz_sock_link_prop_top.sv --top cz_sock_link_prop_top
credits_bmc: read_slang -G FLITS=0 cz_sock_link_prop_top.sv --top cz_sock_link_prop_top
req_bmc: read_slang -G CREDITS=0 cz_sock_link_prop_top.sv --top cz_sock_link_prop_top
cover_long: read_slang -G LONG_COVERS=1 cz_sock_link_prop_top.sv --top cz_sock_link_prop_top
retry: read_slang --ignore-assertions cz_pkg.sv cz_sock_pkg.sv cz_sock_link_ctrl.sv cz_sock_link_retry_fv.sv --top cz_sock_link_retry_fv
retry: read_slang cz_sock_link_retry_top.sv --top cz_sock_link_retry_top
~retry: prep -top cz_sock_link_prop_top
retry: prep -top cz_sock_link_retry_top
flatten
memory_map
opt -full
# Only abc's AIGER model needs the gate-level netlist. Without techmap the
# req task took 16 s of processor time instead of 84 s, most of it saved in
# Yosys, on a model with no cell that can make an x bit.
aig: techmap
aig: opt -full
setundef -undriven -anyseq
setundef -anyseq

[files]
../../rtl/common/cz_pkg.sv
../../rtl/sock/cz_sock_pkg.sv
../../rtl/common/cz_rr_arb.sv
../../rtl/sock/cz_sock_link_credit.sv
../../rtl/sock/cz_sock_link_ret.sv
../../rtl/sock/cz_sock_link_rsp_buf.sv
../../rtl/sock/cz_sock_link_rx.sv
../../rtl/sock/cz_sock_link_tx.sv
../../rtl/sock/cz_sock_link_ctrl.sv
../../rtl/sock/cz_sock_link.sv
cz_sock_link_prop_fv.sv
cz_sock_link_prop_top.sv
cz_sock_link_retry_fv.sv
cz_sock_link_retry_top.sv
