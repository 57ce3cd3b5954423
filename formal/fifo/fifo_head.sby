# FIFO with a head register against the plain FIFO, bounded. Induction
# fails on pointer states that reset never reaches, and the top cannot
# see the pointers to rule them out.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions cz_fifo.sv cz_fifo_pair_fv.sv --top cz_fifo_pair_fv
read_slang cz_fifo_head_fv_top.sv --top cz_fifo_head_fv_top
prep -top cz_fifo_head_fv_top

[files]
../../rtl/common/cz_fifo.sv
cz_fifo_pair_fv.sv
cz_fifo_head_fv_top.sv
