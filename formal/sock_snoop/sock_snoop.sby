# The proxy agent's snoop queue alone, with every input free. Each proof
# task proves one bound of cz_sock_snoop_prop_top for all time by abc pdr:
# the queue head leaves, a captured answer is relayed, the answer engine
# finishes its messages, and while the link is down an entry is answered,
# each within a bound of cycles in which SNP and class R are ready. The
# cover task, outside the default set, must reach a long wait of each kind.
[tasks]
head default
answer default
engine default
down default
cover

[options]
head: mode prove
answer: mode prove
engine: mode prove
down: mode prove
cover: mode cover
cover: depth 30

[engines]
head: abc pdr
answer: abc pdr
engine: abc pdr
down: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang --ignore-assertions cz_pkg.sv cz_sock_pkg.sv cz_sock_agent_pkg.sv cz_fifo.sv fakeregfile_64x64.sv cz_ram_1r1w.sv cz_sock_snoop.sv cz_sock_snoop_prop_fv.sv --top cz_sock_snoop_prop_fv
head: read_slang -G WATCH=0 cz_sock_snoop_prop_top.sv --top cz_sock_snoop_prop_top
answer: read_slang -G WATCH=1 cz_sock_snoop_prop_top.sv --top cz_sock_snoop_prop_top
engine: read_slang -G WATCH=2 cz_sock_snoop_prop_top.sv --top cz_sock_snoop_prop_top
down: read_slang -G WATCH=3 cz_sock_snoop_prop_top.sv --top cz_sock_snoop_prop_top
cover: read_slang -G COVERS=1 cz_sock_snoop_prop_top.sv --top cz_sock_snoop_prop_top
prep -top cz_sock_snoop_prop_top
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
../../rtl/sock/cz_sock_agent_pkg.sv
../../rtl/common/cz_fifo.sv
../../rtl/ram/fakeregfile_64x64.sv
../../rtl/common/cz_ram_1r1w.sv
../../rtl/sock/cz_sock_snoop.sv
cz_sock_snoop_prop_fv.sv
cz_sock_snoop_prop_top.sv
