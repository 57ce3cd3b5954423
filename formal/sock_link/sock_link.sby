# Two link ends at LINK_DELAY = 1 joined by a PHY model with stalls of a whole
# direction, proved for all time with abc pdr (no depth). The credits task
# holds the credit, buffer and rule properties, and each stream task watches
# one stream of end 0 with the marked flits. The cover task shows the marked
# flits getting through, and cover_long does so after a link-down as well.

[tasks]
credits default
req default
snp default
rsph default
rspa default
cover default
credits_one
credits_ind
req_one
cover_long

[options]
credits: mode prove
credits_one: mode prove
credits_ind: mode prove
credits_ind: depth 2
req: mode prove
snp: mode prove
rsph: mode prove
rspa: mode prove
req_one: mode prove
cover: mode cover
cover: depth 20
cover_long: mode cover
cover_long: depth 45

[engines]
credits: abc pdr
credits_one: abc pdr
credits_ind: smtbmc bitwuzla
req: abc pdr
snp: abc pdr
rsph: abc pdr
rspa: abc pdr
req_one: abc pdr
cover: smtbmc bitwuzla
cover_long: smtbmc bitwuzla

[script]
credits: read_slang --ignore-assertions -G WATCH=0 cz_pkg.sv cz_sock_pkg.sv cz_rr_arb.sv cz_sock_link_credit.sv cz_sock_link_ret.sv cz_sock_link_rsp_buf.sv cz_sock_link_rx.sv cz_sock_link_tx.sv cz_sock_link_ctrl.sv cz_sock_link.sv cz_sock_link_prop_fv.sv --top cz_sock_link_prop_fv
credits_one: read_slang --ignore-assertions -G WATCH=0 -G ONE_SESSION=1 cz_pkg.sv cz_sock_pkg.sv cz_rr_arb.sv cz_sock_link_credit.sv cz_sock_link_ret.sv cz_sock_link_rsp_buf.sv cz_sock_link_rx.sv cz_sock_link_tx.sv cz_sock_link_ctrl.sv cz_sock_link.sv cz_sock_link_prop_fv.sv --top cz_sock_link_prop_fv
credits_ind: read_slang --ignore-assertions -G WATCH=0 -G ONE_SESSION=1 cz_pkg.sv cz_sock_pkg.sv cz_rr_arb.sv cz_sock_link_credit.sv cz_sock_link_ret.sv cz_sock_link_rsp_buf.sv cz_sock_link_rx.sv cz_sock_link_tx.sv cz_sock_link_ctrl.sv cz_sock_link.sv cz_sock_link_prop_fv.sv --top cz_sock_link_prop_fv
req: read_slang --ignore-assertions -G WATCH=0 cz_pkg.sv cz_sock_pkg.sv cz_rr_arb.sv cz_sock_link_credit.sv cz_sock_link_ret.sv cz_sock_link_rsp_buf.sv cz_sock_link_rx.sv cz_sock_link_tx.sv cz_sock_link_ctrl.sv cz_sock_link.sv cz_sock_link_prop_fv.sv --top cz_sock_link_prop_fv
snp: read_slang --ignore-assertions -G WATCH=1 cz_pkg.sv cz_sock_pkg.sv cz_rr_arb.sv cz_sock_link_credit.sv cz_sock_link_ret.sv cz_sock_link_rsp_buf.sv cz_sock_link_rx.sv cz_sock_link_tx.sv cz_sock_link_ctrl.sv cz_sock_link.sv cz_sock_link_prop_fv.sv --top cz_sock_link_prop_fv
rsph: read_slang --ignore-assertions -G WATCH=2 cz_pkg.sv cz_sock_pkg.sv cz_rr_arb.sv cz_sock_link_credit.sv cz_sock_link_ret.sv cz_sock_link_rsp_buf.sv cz_sock_link_rx.sv cz_sock_link_tx.sv cz_sock_link_ctrl.sv cz_sock_link.sv cz_sock_link_prop_fv.sv --top cz_sock_link_prop_fv
rspa: read_slang --ignore-assertions -G WATCH=3 cz_pkg.sv cz_sock_pkg.sv cz_rr_arb.sv cz_sock_link_credit.sv cz_sock_link_ret.sv cz_sock_link_rsp_buf.sv cz_sock_link_rx.sv cz_sock_link_tx.sv cz_sock_link_ctrl.sv cz_sock_link.sv cz_sock_link_prop_fv.sv --top cz_sock_link_prop_fv
req_one: read_slang --ignore-assertions -G WATCH=0 -G ONE_SESSION=1 cz_pkg.sv cz_sock_pkg.sv cz_rr_arb.sv cz_sock_link_credit.sv cz_sock_link_ret.sv cz_sock_link_rsp_buf.sv cz_sock_link_rx.sv cz_sock_link_tx.sv cz_sock_link_ctrl.sv cz_sock_link.sv cz_sock_link_prop_fv.sv --top cz_sock_link_prop_fv
cover: read_slang --ignore-assertions -G WATCH=0 cz_pkg.sv cz_sock_pkg.sv cz_rr_arb.sv cz_sock_link_credit.sv cz_sock_link_ret.sv cz_sock_link_rsp_buf.sv cz_sock_link_rx.sv cz_sock_link_tx.sv cz_sock_link_ctrl.sv cz_sock_link.sv cz_sock_link_prop_fv.sv --top cz_sock_link_prop_fv
cover_long: read_slang --ignore-assertions -G WATCH=0 cz_pkg.sv cz_sock_pkg.sv cz_rr_arb.sv cz_sock_link_credit.sv cz_sock_link_ret.sv cz_sock_link_rsp_buf.sv cz_sock_link_rx.sv cz_sock_link_tx.sv cz_sock_link_ctrl.sv cz_sock_link.sv cz_sock_link_prop_fv.sv --top cz_sock_link_prop_fv
credits: read_slang -G FLITS=0 cz_sock_link_prop_top.sv --top cz_sock_link_prop_top
credits_one: read_slang -G FLITS=0 cz_sock_link_prop_top.sv --top cz_sock_link_prop_top
credits_ind: read_slang -G FLITS=0 -G INVARIANTS=1 cz_sock_link_prop_top.sv --top cz_sock_link_prop_top
req: read_slang -G CREDITS=0 cz_sock_link_prop_top.sv --top cz_sock_link_prop_top
snp: read_slang -G CREDITS=0 cz_sock_link_prop_top.sv --top cz_sock_link_prop_top
rsph: read_slang -G CREDITS=0 cz_sock_link_prop_top.sv --top cz_sock_link_prop_top
rspa: read_slang -G CREDITS=0 cz_sock_link_prop_top.sv --top cz_sock_link_prop_top
req_one: read_slang -G CREDITS=0 cz_sock_link_prop_top.sv --top cz_sock_link_prop_top
cover: read_slang cz_sock_link_prop_top.sv --top cz_sock_link_prop_top
cover_long: read_slang -G LONG_COVERS=1 cz_sock_link_prop_top.sv --top cz_sock_link_prop_top
prep -top cz_sock_link_prop_top
flatten
memory_map
opt -full
techmap
opt -full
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
