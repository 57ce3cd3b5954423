# Carrizozo-DIR

Carrizozo-DIR is the coherence fabric of a 64-tile RISC-V server die. It
keeps the tiles' private L2 caches coherent with a sparse MESI directory
hashed over up to 64 home slices, and carries the protocol on two 128-bit
2D-mesh networks that route minimally and adaptively around fused-off links
and routers. The fabric ends at an L2 port per tile, four AXI4 memory
masters, an AXI4 DMA slave and APB3 for configuration and errors.

This is release 1.0. The identification register (`ID`, offset 0x000)
reads 0x435A0100: major version 1, minor version 0.

```
                              cz_fabric
  APB3 ---- cz_csr --- config broadcast / readback / error summaries
                 |
   +-------------+---------------------------------------------+
   |  cz_tile (K x K)                                          |
   |                                                           |
   |  L2 port == cz_agent        cz_home + cz_dir (+ cz_amo)   |
   |                 \                  /                      |
   |                  +---- cz_ni -----+---- cz_mem == AXI4    |
   |                        |    |  \       (bridge tiles)     |
   |                        |    |   cz_iop == AXI4 DMA slave  |
   |                        |    |            (node 0)         |
   |            request cz_rtr  response cz_rtr                |
   |               (2 VCs)      (2 VCs per class)              |
   |                 cz_route in each, cz_reach per tile       |
   +-----------------------------------------------------------+
```

## Features

- Sparse MESI directory, 16 ways by 512 sets per slice in RAM macros,
  SECDED-protected entries with four sharer pointers or a coarse vector,
  victims recalled by their own trackers. 32 trackers and 8 line buffers
  per slice, one transaction per line.
- Coherence agent per tile with 16 miss trackers and 4 writeback buffers,
  serving every forward in every state.
- RISC-V AMOs (swap, add, and, or, xor, min, max, minu, maxu on words and
  doublewords) executed at the line's home after every copy is recalled,
  in a three-stage pipelined unit.
- I/O-coherent AXI4 DMA slave at node 0: INCR and WRAP bursts of any length
  and size split into line requests, each line of a burst read or written
  once, 8 line reads and 8 line writes in flight, responses in order per
  ID, full-line writes that invalidate and partial writes merged at home.
- Two 128-bit meshes: a request network (2 VCs) and a response network
  with classes F and R on 2 VCs each. Five-port wormhole routers, two
  stages, credit flow control, double-Y virtual channels. A ready VC is
  granted within 5 times its port's VC count cycles, proved for all time.
- Fault-tolerant minimal routing after the MinFT rules of M. Ahmed,
  V. Laxmi and M. S. Gaur, "Performance analysis of minimal path fault
  tolerant routing in NoC" (Journal of Electronics (China), 2011),
  section III, gated by a per-destination usable-port table that a
  reachability wave computes after boot.
- AXI4 memory bridges with 32 reads and 16 writes outstanding.
- APB3 register block with remap table, fault map, error log (every error
  counted, lost records flagged) and interrupt; C header in
  `sw/cz_regs.h`.
- One netlist per kind of tile: the node number is an input strap.
- Multi-socket bridge at node K-1, built with two missed figures (see
  Known issues): a chip-to-chip link
  port with REQ, SNP and RSP credit classes and link training, a proxy
  agent that stands for the other socket at this socket's homes, a proxy
  home (the home slice in a proxy mode) for every remote line, and the
  global home's rules for the other socket. `CZ_NO_SOCK` leaves it out, and
  with SOCKETS = 1 the fabric behaves as release 1.0.

The documents are in `doc/`: "Carrizozo-DIR interface specification"
(ports and registers), "Coherence protocol", "Carrizozo-DIR
microarchitecture" with a document per unit, "Carrizozo-DIR verification
plan", "Design review", "Planted faults (mutants)" and "Synthesis and
timing". "Multi-socket bridge microarchitecture" and the sections on two
sockets in the interface specification and the protocol describe the
multi-socket bridge, which is built in the default build and left out by
`CZ_NO_SOCK`. It misses two figures: the link's streaming target (81%
of cycles against 90%) and the test limit on the PutEs of the flush after
the stream (see Known issues).

## Build and test

| command | what it does |
|---|---|
| `make ci` | the CI checks: lint, structural check, tests and coverage of both builds, the cover points, the proofs, the mutants and the plan's test list; ends with `N passed, N failed` |
| `make lint BUILD=full` or `BUILD=min` | Verilator `-Wall` on each kind of tile and on the fabric around a stub tile at K = 8, and slang on the whole design |
| `make elab` | synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets |
| `make test BUILD=full` or `BUILD=min` | every unit and top-level test of that build; `SEEDS=N` adds N further seeds of each selected test, `TESTS=regex` selects |
| `make mutants` | the planted-fault table against its tests |
| `make coverage` | line and branch coverage of the RTL of both builds from the tests run in Verilator, per file, per unit and in all; fails under 90% of lines or branches |
| `dv/cover_points.sh` | the verification plan's cover points against the logs of `make test` and `make coverage` of both builds; fails on a point hit in neither simulator |
| `make formal` | the default SymbiYosys proof tasks; fails on a failed or undecided task |
| `make model` | the protocol's Murphi models in 18 configurations, 8 of the one-socket protocol and 10 of the multi-socket bridge (outside CI; needs Debian's rumur) |
| `make syn-routers`, `make syn-unit UNIT=...` | synthesis and timing of one tile's routers or of one unit |
| `make syn-mesh2` | synthesis and timing of the 2 by 2 mesh flat, kept to compare with the build by hierarchy; no other target uses it |
| `make synth` | synthesis and timing of the full 8 by 8 design |
| `make pnr` | release step: layout, sign-off timing at both corners and equivalence of the memory bridge tile (`make pnr-tile`), the 2 by 2 mesh by hierarchy (`make pnr-mesh2`) and one tile's router pair (`make pnr-routers`), then the netlist test (`make gls`) |
| `make gls` | the 2 by 2 mesh as the layout synthesizes it (the fabric with its tiles as boxes and one netlist per kind of tile, from the synthesis step of `make pnr-mesh2`) under the top-level testbench from X, every control output checked for X after reset; fails when any of those netlists misses the clock |

`BUILD=min` defines `CZ_NO_AMO`, `CZ_NO_IOP`, `CZ_NO_FT` and `CZ_NO_SOCK`. The tools that
run each step and their versions are listed in `tools/README.rst`. The test
command that CI runs is `make ci`.

The full 8 by 8 design is synthesized by hierarchy: each kind of tile
(plain, memory bridge, I/O, and tile K-1 with the multi-socket bridge) is
synthesized once with its node number as an input strap, the fabric is
synthesized with the tiles as black boxes, and the whole is timed with
the tiles as cells of timing models written from their netlists.

The 2 by 2 mesh is laid out by hierarchy too, from one config
(`syn/mesh2/config.mk`) and the one SDC (`syn/cz.sdc`). Each kind of tile
is laid out once as a block with its RAM macros, and the mesh top (the
register block and the wiring) is then laid out with the four routed
tiles as macros. At K = 2 every tile is a memory bridge tile, tile 0 also
holds the I/O port, and the multi-socket bridge makes node 1 a third kind.
The flat mesh (1,266,732 cells) would need about 17 GB in one layout job
by the tiles' figures (9.4 GB at most for node 1's 704,000 cells), more
than the build machine gives a job. Every unit of the design is laid out inside
these blocks, and the units keep their own modules through layout so that
equivalence checking can prove each routed unit against its RTL alone; the
home and the multi-socket bridge are split once more into their parts
("Synthesis and timing", Equivalence unit by unit). The netlist test
(`make gls`) runs on the netlists of the same synthesis by hierarchy.

## Measured results

Each figure names the make target that measured it. Synthesis figures are
at ASAP7's slow corner with a 2.5 ns clock, the RAM macros' own timing and
the synthesis tool's estimate of layout; "Synthesis and timing" in `doc/`
has the details.

| target | requirement | measured | by |
|---|---|---|---|
| zero-load hop, multi-flit head | 3 cycles | 3 cycles | `make test` (`mesh8_latency`, `rtr_*_latency`) |
| zero-load hop, single-flit packet | 2 cycles | 2 cycles | `make test` (`mesh8_latency`) |
| directory hit to first message | at most 8 cycles | 8: 5 in home, measured, and the NI's 3 | `make test` (`home_latency`) |
| 8x8 response network, uniform random single-flit | 0.30 flits/node/cycle | 0.335 in both builds | `make test` (`mesh8_throughput`) |
| 7x7, paper's 14 failed links and failed node 24 | every minimally connected pair in its Manhattan distance, no hang | met, random and transpose, both networks, and coherent traffic at the top level | `make test` (`ft_paper_k7`, `ft_paper_bp_k7`, `top_chain_hops_k7`) |
| reachability against the paper's path count | nonzero count exactly where reachable | equal for every live pair | `make test` (`top_paths_k7`, `ft_paper_k7`) |
| 56 live tiles at K = 8 | coherent traffic, dead routers driving junk | every load and the final memory image checked | `make test` (`top_die56_k8`, `top_die56_reset_k8`, `top_die56_errors_k8`) |
| proxy home hit to first message | at most 8 cycles | 5 to the F or R output register, measured in the proxy home alone (the NI's 3 not included) | `make test` (`sock_home_latency`) |
| RSP busy under streaming remote reads, K = 8 | at least 90% | not met: 81% (1,616 of 2,000 cycles), held back by the proxy agent's 48 trackers, each held 270 to 300 cycles of which 160 to 190 wait for the far socket's RemoteUnblock. The Data now climbs column K-1 of the home socket on both R VCs, which no longer holds it back but did not raise the figure. The flush after the stream leaves remote PutEs waiting past 20,000 cycles ("Multi-socket bridge microarchitecture", Sizing and Give-ups and held requests) | `make test` (`sock_stream_read_k8`, a known issue) |
| flip-flops of a tile's two routers | at most 14,000 | 13,619, +18 ps by the synthesis estimate with the mesh port budgets of "Synthesis and timing", section Constraints, the worst path from a returned credit (`i_req_out_credit[0]`) into a credit counter | `make syn-routers` |
| 2.5 ns, plain / bridge / I/O tile / tile K-1 | met | met: +11 / +50 / +111 / +32 ps, with the mesh port budgets, 950 ps on a tile's other ports, a driving cell on every input and a load on every output | `make synth` |
| proxy home alone at 2.5 ns | met | 24,483 flip-flops, 208,528 cells, 51,452 um2 (24,492 um2 of RAM macros), +30 ps | `make syn-unit UNIT=cz_sock_home` |
| whole 8 by 8 design | synthesized and timed at 2.5 ns | met: 2,742,154 flip-flops, 14.7 million cells, 3.59 mm2 (1.55 mm2 of RAM macros), +11 ps worst (inside the plain tile). At the fabric level the tiles' paths to its output ports have +196.8 ps and tile to tile +761.1 ps | `make synth` |
| layout of one tile's router pair | routed, no DRC violation, no negative slack at either corner, equal to the RTL | met on the RTL of commit 3ed2382 with the mesh port budgets: 8,835 um2 of cells at 49% utilization and 48 hold buffers, setup and hold +234.2 and +38.8 ps slow and +343.6 and +21.5 ps fast, and the routed netlist proved equal in 21 s | `make pnr-routers` |
| layout of the memory bridge tile with its 14 RAM macros | the same, and each unit's routed netlist equal to its RTL | not met, on equivalence only: on the RTL of commit 3ed2382 the tile routed with no DRC violation, 290,022 cells at 53% and 5,064 hold buffers, setup and hold +200.6 and +46.2 ps slow, +327.3 and +8.4 ps fast. Equivalence found the routed home's pipeline different from its RTL at one output bit (`o_s4_line[10]`), where a repair inverter of the layout flips the bit. Every other unit and part that was checked is proved equal (the agent, the memory bridge, the configuration receiver, six parts of the home and the home's own logic); the check of the tracker file was stopped after about 20 minutes, to free memory for CI, and gave no verdict, and the NI, the routers and the reach unit were not checked | `make pnr-tile` |
| layout of the 2 by 2 mesh with a 1,024-entry directory, by hierarchy | every block routed, no DRC violation, no negative slack at either corner, equal to the RTL | not met. On the RTL of commit 3ed2382 the bridge tile routes with no DRC violation and misses hold at the fast corner by 7.1 ps on a mesh output (`o_req_credit[6]`, +69.2 ps setup slow), and every unit of it is proved equal but the tracker file (no answer, out of 7 GB after 975 s). The bridge and I/O tile meets every timing item (+33.5 and +207.0 ps setup, +39.1 and +5.4 ps hold, no DRC violation), and its equivalence check was stopped to free memory before a verdict. The layout of the bridge and socket tile was stopped twice when the machine ran out of memory, and the mesh top was not laid out on these tiles. On the RTL of commit c0db7b8, with the reset gating still in the units and 500 ps on the tiles' other ports, the bridge and socket tile missed by 0.6 ps of setup and 1.4 ps of hold, and the top missed on the reset and an L2 input (see Known issues) | `make pnr-mesh2` |
| netlist of the 2 by 2 mesh from X | one top-level test with loads, stores, AMOs and DMA; every control output known after reset | met on the RTL of commit 3ed2382: the fabric and its three kinds of tile each meet 2.5 ns by the synthesis estimate (fabric +344 ps, bridge +67, bridge and I/O +94, bridge and socket +25), 1,398,168 cells in the four tiles and the fabric. The test passed in 14,162 cycles with memory equal to the golden memory, and none of its 200 control signals was X after reset. 9.6 minutes of wall time on 2 threads beside CI, synthesis included, at most 3.6 GB | `make gls SYN_THREADS=2` |

Planted faults (`make mutants`, run in CI): of 73 one-line RTL faults, 70
are caught by their tests, one is proved equivalent and two are waived
with their reasons. The 4 newest rows cover the tracker file's new
choices and the router's credit count, and all four are caught.

CI (`bash .ci/run` on a clean clone, 8 cores, `CI=true`, an empty `HOME`,
2027-01-05, on commit 8f9380a, the machine otherwise idle): 857 passed,
0 failed in 26 minutes 29 seconds (coverage 1,581 s of wall time and 7,853
processor-seconds, the simulator's tests 453 and 234 s, the proofs 409 s,
the mutants 85 s). Under `taskset -c 0,1` the same commit passed the same
857 checks in 92 minutes 39 seconds, past the 90-minute limit (see Known
issues).
CI runs each test once where one run is enough: 153 tests of the full
build and 84 of the minimal build in the simulator, 542 runs in Verilator
with coverage, among them the two-socket tests at K = 2 and K = 3 and
top_reset_pins_k2, which runs in both, then 73 mutant rows, 21 proof
tasks, the lints and structural checks of both builds, the coverage
figures (full build 98.8% of lines and 99.0% of branches, minimal build
95.7% and 95.5%), the cover points (282, all hit) and the plan's test
list. A test listed as a known issue gets one minute in CI.
`make test` and `make coverage` still run every test in both simulators,
and the verification plan lists what CI leaves to them.

Proofs (`make formal`, run in CI, 21 tasks, 560 processor-seconds in the CI run above): the
router's eleven properties (no flit lost or duplicated, packet order per
VC, productive hops, the Y-hop VC, credits and buffers, and the grant
bound) are proved for all time by induction on the request and the
response router. The grant bound first failed a bounded check (a VC of
the request router waited 10 cycles, 12 steps after reset), and the
routers gained phase counters that give every input VC a first turn once
in 5 times the VC count cycles. The reachability wave's settled table
equals path existence on a 3 by 3 mesh (k-induction). The home's single
writer and acknowledgement counts hold to depth 10 (bounded check on the
Bitwuzla solver) with two tiles and two
lines from any directory entry that the entry rules allow, which holds a
whole GetM or Upgrade with one Inv, and the cover task reaches an Inv and
the invalidation of a coarse entry with a dead node. The bridge's link
layer keeps its credit counts, loses, duplicates and reorders no flit and
breaks no link rule between two ends joined by a stalling PHY model, for
all time over one session (k-induction with its invariants, six tasks,
239 s of wall time beside the other checks in a CI run on the RTL of commit 235b364), and an
end that waits in DOWN repeats its LinkDown every 64 cycles, proved on
one end's state machine with every input free (k-induction, 1 s). The proxy agent's snoop queue sinks:
its head leaves, a captured answer is relayed and the answer engine
finishes within 14, 14 and 12 cycles of ready outputs, and a link-down
answer follows within 12, for all time (abc pdr, four tasks, 44 s of wall
time one at a time), and each bound is the smallest that holds. The round-robin arbiter grants exactly as a scan from its pointer would, at six sizes up to 56 requesters, for all time (abc pdr, 2 s). The protocol's Murphi
models pass in all 18 configurations. The 10 of the multi-socket bridge's
two-socket message model and proxy home pipeline model, among them a link
that drops with both sockets running, ran on the models of commit bcec3c0
(`MODEL_THREADS=3 MODEL_CONFIGS=^sock make model`, 25 to 177 s of
checking each, 16 minutes in all on a machine shared with other jobs).
The 8 of the one-socket message and home pipeline models, unchanged since
commit 4581a4d, passed in 34 to 127 s each.

Line and branch coverage (`make coverage` as CI runs it, over the 542
Verilator runs of the CI run above, Verilator's counts, the 7 by 7 and 8
by 8 tests left out): full build 98.8% of lines and 99.0% of branches,
minimal build 95.7% and 95.5%, with 541 runs passing and the known issue
left out. Before the bridge the figures were 98.9% and
99.5% in the full build and 97.0% and 93.9% in the minimal build. Every
unit of the full build is at 95.9% of lines and 97.1% of branches or more;
in the minimal build the home unit is at 91.8% of lines and 90.8% of
branches, because its AMO
and DMA branches cannot be reached there. The plan lists the two exclusions, each with its
reason beside it in the RTL: the RAM's testbench backdoor and three
functions that run only at elaboration.

Cover points (`dv/cover_points.sh`, run in CI): all 260 points of the plan hit in at least
one simulator.

Seed sweep (outside CI, `make test SEEDS=N SEEDS_FROM=M` and
`dv/coverage.sh` with `SEEDS=N`): in the simulator every unit test of
the full build and every home test of both builds with 20 further
seeds, the other unit tests of the minimal build with 5, and the
top-level tests at K = 2 and K = 3 of the full build with 16 (17 and 18
in part) and of the minimal build with 5; in Verilator
the home tests with 10 and three top-level tests with 3. No test of the
multi-socket bridge has been swept. Four seeds found
gaps in the top-level testbench (a GetS that overtook a PutM, and three
cover points that depended on the seed), each fixed and kept as a test
of its own. Seed 13022 of `top_put_cross_recall_k3` missed a cover
point with every data check passing, on the testbench before its last
change; it is kept as a test and listed in the known issues. No RTL
fault was found. The verification plan lists what was not swept.

Every counterexample of the protocol models that is not a modelling slip
has a directed test (4 in the agent's testbench, 12 in the home's), and
every test is named in the verification plan, which CI checks.

Directory errors at the top level (`make test`, `top_dir_dbe_k2` and
`top_dir_dbe_bp_k2`, both builds, also in Verilator): a double-bit error
planted in a line's directory way before its PutM, PutE or Upgrade is
logged at home as DIR_DBE with that request's type and line. A Put is
acknowledged with its data dropped and memory left unchanged, later
misses in the set get error fills that log nothing, a hit in another way
is served, and reset clears the way. DMA in such a set
(`top_dir_dbe_dma_k2` and `top_dir_dbe_dma_bp_k2`, full build, both
simulators): a read or write whose line misses there gets SLVERR (a read
with zero data) and is logged once at node 0 as ERR_DMA, the burst's
other lines are served, a hit in another way of the set is served, and
after reset every line is served again.

## Known issues

| item | reason |
|---|---|
| CI time | on 2 cores (`taskset -c 0,1`, a clean clone, `CI=true`, an empty `HOME`, the rest of the machine idle) CI on commit 8f9380a took 92 minutes 39 seconds, 2 minutes 39 seconds past the 90-minute limit, with coverage 5,553 s of it; on 8 cores the same commit took 26 minutes 29 seconds, within the 30-minute aim. No cut was made |
| minimal build, home branches | 90.8% of the home unit's branches and 91.8% of its lines in the minimal build in the CI run on commit 8f9380a: the untaken branches serve AMOs and DMA, which cannot reach home in that build; no exclusion is made for them, and the whole build is at 95.5% of branches |
| home proof | bounded: depth 10 from a free start holds one Inv sequence; the three-Inv sequence needs depth 12, which a longer run (`home.sby bmc_long`, outside CI) cleared only to depth 11 in 42 minutes, and two transactions in a row on one line are checked in simulation only |
| directory hit latency | meets the 8-cycle budget with no cycle to spare since the NI's input register was added |
| failed memory writes | as the architecture specifies, a writeback, copy-back, victim or AMO write that memory answers with SLVERR or DECERR is logged and not retried. A later read gets memory's contents with `err` clear, and after a failed copy-back a new sharer can get older data than the sharers already hold (`top_write_err_k2`) |
| commit during traffic | only a commit of unchanged tables without WAVE_START is supported while traffic runs (`top_commit_traffic_k2`). Changing the fault map or the remap table, or running a wave, needs an idle fabric, as the firmware rules say |
| multi-socket bridge | built, with the misses below and in the rows that follow. Built: the link layer with its recovery rule, the proxy agent, the proxy home with remote ReadOnce, AMO, WriteLine and WritePartial, the proxy directory's size as the fabric parameter `SOCK_DIR_SETS` and its flush at one set a cycle, the global home's two-socket rules, the fabric's link port and registers, node K-1's network interface streams, remote lines sent to node K-1, and `CZ_NO_SOCK` in `BUILD=min`. 59 of the 61 two-socket tests pass; the 2 in `dv/known_issues.list` are the streaming target and the flush's PutE rate (`sock_stream_read_k8`) and a stimulus that the firmware rules now forbid (`sock_home_reset_stale_copy`). The counts (48 proxy agent trackers, 56 proxy home trackers, 52 fill lines) rest on a zero-load latency estimate plus 35 cycles for queueing |
| synthesis margins | every tile meets 2.5 ns by the synthesis estimate (`make synth`), the plain tile with the least, +11 ps, but with ideal clocks and unrepaired nets the tiles are at -79.5 to -325.1 ps, so the margins rest on the synthesis tool's repair of high-fanout nets, and the estimate of a tile's paths has moved by tens of picoseconds between netlists with no change to their RTL. The longest paths left are the NI's class R ejection buffer into its credit state, the home's count of reserved trackers, the proxy home's cycle 2 request into a directory macro, and a returned credit through the router's allocators, which a registered credit would cut at the cost of a cycle of the credit loop ("Synthesis and timing", Credits between tiles) |
| port budgets outside the mesh | the link, credit and reach ports of a tile have budgets that add up to one cycle between two tiles. A tile's other ports, the reset among them, now take 950 ps where the fabric's pins keep 500 ps, which leaves the mesh top 450 ps for its wire, and the units no longer gate the fabric's ready and valid outputs with the reset; the fabric does that at its pins ("Synthesis and timing", Constraints and Reset into the tiles). `make synth` meets 2.5 ns with these budgets. The mesh top has not been laid out on tiles with them, so whether 450 ps covers its wires is not measured; in its earlier layouts an L2 input missed by 29.4 to 526.0 ps and the reset by about 464 ps |
| multi-socket bridge, reset of a home socket | closed by firmware rules, not by hardware ("Coherence protocol", Link down and reset; interface specification, Firmware rules for two sockets): software uses lines homed in the other socket only while LINK_STATUS.STATE reads UP, both sockets stop that traffic before a disable, and a restarted socket leaves lines the other socket may hold alone until STATE reads UP. Holding empty snoop answers until the far end trains again was rejected, because a far end left disabled would then hang the home socket's own lines. `sock_home_reset_stale_copy` runs the stimulus that the rules now forbid and fails as it must (two writers, stale reads); it stays listed. No protocol model covers the proxy agent's hand-back of a line granted after a link-down |
| reset of one socket in mid-traffic | a line that the reset socket had asked for with GetM or Upgrade can be lost, because the other socket's home may grant the request before its end of the link notices the reset, and the data then crosses to a socket that has just reset. The home logs ERR_LINE_LOST when it next needs the line. The specification allows this loss and the reference model now accepts it. Handing such grants back at the link-down was tried and not built: a grant that the far socket had taken and stored to before its reset would come back without that store ("Coherence protocol", Link down and reset). `sock_reset_k2` passes on its listed seed and on seeds 1212 and 2212, in the simulator and in Verilator, and has left the known issues |
| streaming remote reads | RSP busy 81% of cycles (1,616 of 2,000) against the 90% target, after two attempts (`sock_stream_read_k8`). About 45 of the proxy agent's 48 trackers are busy, and each waits 160 to 190 cycles for the far socket's RemoteUnblock, about twice the zero-load figure, so they bring in 0.15 to 0.16 lines a cycle. Where that time goes in the far socket is not yet measured. The Data from the two memory bridges in column K-1 now climbs it on both R VCs, which took the queue out of that column but left the figure where it was. The link flush after the stream gives up 2,560 E lines at about 0.047 PutEs a cycle, since each PutE holds a proxy home line buffer until its RemoteAck. With 1,024 PutEs in flight that averages about 21,800 cycles a PutE even with fair service, past the test's 20,000-cycle limit. With the router's entry count kept while a local head cannot bid, the tiles near node K-1 are served and the tiles at the far ends of row 0 and column K-1 wait longest; every PutE completes, and 10 wait past the limit. Faster needs give-ups that hold no line buffer, a protocol change |
| link layer proof | for all time over one session only: the default tasks keep ENABLE and the training condition set and the PHY from timing the link out, at `LINK_DELAY` = 1. With the link going down and training again the proof is bounded (`sock_link.sby credits_bmc` and `req_bmc`, outside CI, no failure up to steps 23 and 27 in 30 and 22 minutes, the first on the RTL with the recovery rule) and the PDR tasks were not finished; between sessions the link rests on its checker and on the link layer testbench (`dv/sock_link`) |
| link training near a one-sided reset | an end in TRAINING now ignores a LinkInit that arrives before its own first LinkInit of the training and an `ack` whose echo is not its own round (`sock_link_restart_enabled`). A late `ack` that arrives after the restarted end's first LinkInit can still bring that end UP alone for a moment; the other end's next LinkInit takes it down again with a spurious ERR_LINK. An end that waits in DOWN for the other end repeats its LinkDown every 64 cycles, and a LinkDown ends a training, so the link recovers from two trainings left in a row (`sock_link_train_abort_twice`) and from a PHY cut that loses every LinkDown (`sock_link_cut`, `sock_link_cut_k2`). Beats with credits alone count against the time-out, and the PHY passes a beat between two holds (`sock_link_credit_hold`, `sock_giveup_buffers_k2`) |
| two-socket models | cut down to finish within five minutes: DMA on remote lines and AMOs from socket 0 are not in the message model, resets never meet victims, socket 0 only loads in the reset configuration, the pipeline model runs its request kinds in three separate configurations, and in the configuration where the link drops with both sockets running only one cache of socket 1 stores and no L2 sends a request while the link is down ("Coherence protocol", What the models leave out) |
| copies of error completions | LINK_STATUS.STATE reads UP only once the proxy home has taken back every copy that an error completion of the link gave, so the link can be up inside the bridge for a while (STATE reads TRAINING) before software sees it (interface specification, Reset of one socket). Two error completions at the proxy home still give a copy that no entry names: a miss in a set with a retired way while the link is UP (as at a slice, where every later request for the line fails too) and a remote Grant for a requester that the entry does not name, which is logged as unexpected. The two-socket tests other than the `sock_keep_*`, `sock_error_*`, `sock_err_copy_*` and `sock_status_settle_*` tests run with an L2 model that drops the line of an error completion at once |
| mutants on the bridge's newest lines | the six rows over the proxy home's AMO check and recall of error-completion copies cover 6 of their 20 candidate lines. The two lines that record the grant of a RemoteData with `err` have no row, because none of the draw's operators fits them ("Planted faults (mutants)", Eighth draw). The four rows over the settled register cover 4 of its 6 listed lines, and the branch that gates the credit fields of LINK_STATUS has no row, for the same reason (Ninth draw). The four rows of the tenth draw cover 4 of the 17 lines listed from the timing rework of the home and the router. The release of the open F message and the slice's wake on it are not listed, because only the two-socket top-level tests reach them in a slice. Nor is the round-robin arbiter, because no test tells one grant order from another, and its proof against a reference model checks every grant (Tenth draw) |
| cover points in Verilator runs only | the cover points `race_putm_crossing_fwdgetm` and `probes_in_flight_4` are required by no test's own cover list. In the 2-core CI run the first was hit by seven runs in both simulators, and the second by four runs, all in Verilator, which CI now uses alone for those tests. A change of their random streams could lose the second in CI while `make test` outside CI still hits it. Found by reasoning |
| DMA in a set with a retired way | the top-level reference model has no rule for a retired directory set: `top_dir_dbe_dma_k2` marks each missing line as failed itself, checks those lines' responses and memory directly, and leaves them out of the model's data checks until the end of the test |
| INCR burst across 4 KB | AXI forbids it; the I/O port wraps it to the start of its page, so the line it comes back to is read or written a second time (interface specification, Bursts) |
| layout of the bridge tile | `make pnr-tile` fails on equivalence only. The tile now reads the mesh tiles' copy of the fakeregfile_128x64 abstract, after a layout on the plain abstract left 618 DRC violations at a pin column, and routes clean. The routed home's pipeline differs from its RTL at `o_s4_line[10]`: the layout flow's repair put an inverter (`rebuffer5256`) in front of the output's own inverter and so flipped the bit, while the pipeline's internal reader of the same value took the new net with the right polarity. A flow setting that keeps the repair from doing this (a shorter move sequence, no gate cloning) was not tried. The tracker file now builds only the trackers a slice uses. Its synthesis netlist alone (K = 8) is proved equal in 860 s at 5.1 GB, and at K = 2 the routed bridge tile's gave no answer within 7 GB (see the next row); on this tile the check was stopped before a verdict |
| layout of the 2 by 2 mesh | `make pnr-mesh2`, and so `make pnr`, fails ("Synthesis and timing", Layout of the 2 by 2 mesh). On the RTL of commit 3ed2382 the bridge tile misses hold at the fast corner by 7.1 ps on `o_req_credit[6]`, because the layout picks the port clock's latest register by its slow-corner arrival and at the fast corner another register is later ("Synthesis and timing", Not run); its tracker file gives no answer in equivalence (out of 7 GB after 975 s), while every other unit is proved equal. The bridge and I/O tile meets every timing item; its timing model and equivalence check were stopped to free memory before they finished. The bridge and socket tile's layout was stopped twice by the machine running out of memory beside CI and other checks and did not finish, and the mesh top was not laid out. A trial layout of the bridge and socket tile on the new budgets and repair margins, before the reset gating moved, missed setup by 55.2 ps on a response router output (`o_rsp_link[140]`) and hold by 9.9 ps. The best figures over all layouts: bridge and socket tile -0.6 ps setup and -1.4 ps hold (commit c0db7b8), mesh top -29.4 ps on an L2 input after the reset. The proxy home's tracker file gives no answer in equivalence on its own (out of 10 GB after 7 minutes on the synthesis netlist), so the bridge and socket tile cannot pass equivalence yet. The tile K-1 of the 8 by 8 design is not laid out. No ECO or metal-change scripts exist for these layouts |
| hold buffers | the layout flow times the ports from the clock tree's earliest and latest registers at each corner and repairs hold only after the tree. On the RTL of commit 3ed2382 the router pair took 48 hold buffers, the bridge tile 5,064 and the mesh's bridge tile 2,369. The layout tool's padding of endpoints that meet hold narrowly was not turned off |
| netlist test | `make gls` simulates the synthesis netlists with no delays, not the routed ones, and only in the simulator |
| RAM macro timing | the fakeram and fakeregfile macros come with one timing table, not one per corner |
| seed sweep | partial: in the simulator the full build's top-level tests at K = 2 and K = 3 have 16 further seeds (17 and 18 in part) of the 20 asked for, the minimal build's top-level and unit tests 5, and the 7 by 7 and 8 by 8 tests none; in Verilator only the home tests (10) and three top-level tests (3) were swept. The machine time for the rest was not available |
| `top_put_cross_recall_k3` stimulus | with seed 13022, on the testbench before the directory error planting was added, the test missed the cover point `pute_crossing_fwdgetm_with_recall` with every data check passing: no recall followed any of its six PutE crossings of a forwarded GetM. The testbench change altered the random stream, and the same seed now passes (`top_put_cross_recall_k3_seed13022`, kept as a test). The cause was not traced; the home's victim choice ties on a rotating pointer that the test does not steer, so the miss may recall another line of the set each time, which is read from the design document and not confirmed by a run |
