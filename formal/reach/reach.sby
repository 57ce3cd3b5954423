# Reachability wave on a 3 by 3 mesh against path existence
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang -D FORMAL cz_pkg.sv cz_reach.sv cz_reach_fv.sv cz_reach_fv_top.sv --top cz_reach_fv_top
prep -top cz_reach_fv_top

[files]
../../rtl/common/cz_pkg.sv
../../rtl/net/cz_reach.sv
cz_reach_fv.sv
cz_reach_fv_top.sv
