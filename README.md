# Carrizozo-DIR

Carrizozo-DIR is the coherence fabric of a 64-tile RISC-V server die. It
keeps the tiles' private L2 caches coherent with a sparse MESI directory
hashed over up to 64 home slices, and carries the protocol on two 128-bit
2D-mesh networks that route minimally and adaptively around fused-off links
and routers. The fabric ends at an L2 port per tile, four AXI4 memory
masters, an AXI4 DMA slave and APB3 for configuration and errors.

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
  stages, credit flow control, double-Y virtual channels.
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

The documents are in `doc/`: "Carrizozo-DIR interface specification"
(ports and registers), "Coherence protocol", "Carrizozo-DIR
microarchitecture" with a document per unit, "Carrizozo-DIR verification
plan", "Design review", "Planted faults (mutants)" and "Synthesis and
timing".

## Build and test

| command | what it does |
|---|---|
| `make ci` | the CI checks: lint, structural check and tests of both builds, the proofs and the mutants; ends with `N passed, N failed` |
| `make lint BUILD=full` or `BUILD=min` | Verilator `-Wall` on each kind of tile and on the fabric around a stub tile at K = 8, and slang on the whole design |
| `make elab` | synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets |
| `make test BUILD=full` or `BUILD=min` | every unit and top-level test of that build; `SEEDS=N` adds N further seeds of each selected test, `TESTS=regex` selects |
| `make mutants` | the planted-fault table against its tests |
| `make coverage` | line and branch coverage of the RTL of both builds from the tests run in Verilator; fails under 90% of lines or branches (outside CI for now, see known issues) |
| `dv/cover_points.sh` | the verification plan's cover points against the logs of `make test` and `make coverage` of both builds (outside CI for now) |
| `make formal` | the default SymbiYosys proof tasks; fails on a failed or undecided task |
| `make model` | the protocol's Murphi models (outside CI; needs Debian's rumur) |
| `make syn-routers`, `make syn-unit UNIT=...` | synthesis and timing of one tile's routers or of one unit |
| `make synth` | synthesis and timing of the full 8 by 8 design |
| `make pnr` | release step: layout, sign-off timing at both corners and equivalence of the memory bridge tile (`make pnr-tile`), the 2 by 2 mesh (`make pnr-mesh2`) and one tile's router pair (`make pnr-routers`), then the netlist test (`make gls`) |
| `make gls` | the synthesized 2 by 2 mesh (`make syn-mesh2`) under the top-level testbench from X, every control output checked for X after reset |

`BUILD=min` defines `CZ_NO_AMO`, `CZ_NO_IOP` and `CZ_NO_FT`. The tools that
run each step and their versions are listed in `tools/README.rst`. The test
command that CI runs is `make ci`.

The full 8 by 8 design is synthesized by hierarchy: each kind of tile
(plain, memory bridge, I/O) is synthesized once with its node number as an
input strap, the fabric is synthesized with the tiles as black boxes, and
the whole is timed with the tiles as cells of timing models written from
their netlists.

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
| 8x8 response network, uniform random single-flit | 0.30 flits/node/cycle | 0.347 | `make test` (`mesh8_throughput`) |
| 7x7, paper's 14 failed links and failed node 24 | every minimally connected pair in its Manhattan distance, no hang | met, random and transpose, both networks, and coherent traffic at the top level | `make test` (`ft_paper_k7`, `ft_paper_bp_k7`, `top_chain_hops_k7`) |
| reachability against the paper's path count | nonzero count exactly where reachable | equal for every live pair | `make test` (`top_paths_k7`, `ft_paper_k7`) |
| 56 live tiles at K = 8 | coherent traffic, dead routers driving junk | every load and the final memory image checked | `make test` (`top_die56_k8`, `top_die56_reset_k8`, `top_die56_errors_k8`) |
| flip-flops of a tile's two routers | at most 14,000 | 13,598 | `make syn-routers` |
| 2.5 ns, plain / bridge / I/O tile | met | +68 / +36 / +43 ps, before the bridge split, the WRAP change and the agent's error sources | `make synth` |
| whole 8 by 8 design | synthesized and timed at 2.5 ns | 2,662,715 flip-flops, 14.5 million cells, 3.54 mm2 (1.53 mm2 of RAM macros), worst slack +36 ps, before the same three changes | `make synth` |
| bridge tile after those changes | 2.5 ns | 45,550 flip-flops, 245,228 cells, +67 ps | `make syn-unit UNIT=cz_tile` |
| layout of one tile's router pair | routed, no DRC violation, no negative slack at either corner, equal to the RTL | met: 19,745 um2 at 54% utilization; setup and hold +233.0 and +64.7 ps slow, +1,116.0 and +24.0 ps fast; routed netlist proved equal | `make pnr-routers` |
| layout of the memory bridge tile with its 14 RAM macros | the same | routed, no DRC violation, 346 um square at 54%; setup and hold +108.9 and +56.2 ps slow, +979.0 and +11.9 ps fast; equivalence undecided (see known issues); on the RTL before the bridge split, the WRAP change and the agent's error sources | `make pnr-tile` |
| netlist of the 2 by 2 mesh from X | one top-level test with loads, stores, AMOs and DMA; every control output known after reset | passed: 894,679 cells, 14,025 cycles, no X on 144 control signals after reset; on the RTL before the same three changes | `make gls` |

Planted faults (`make mutants`, run in CI): of 36 one-line RTL faults, 34
are caught by their tests, one is proved equivalent and one is waived with
its reason.

CI (`bash .ci/run` on a clean clone, 8 cores, nothing else running): 339
passed, 0 failed in 15 minutes. Coverage is not part of it yet (see known
issues).

Proofs (`make formal`, run in CI, 615 s in the last CI run): the router's
ten safety properties (no flit lost or duplicated, packet order per VC,
productive hops, the Y-hop VC, credits and buffers) are proved for all
time by induction on the request and the response router. The
reachability wave's settled table equals path existence on a 3 by 3 mesh
(k-induction). The home's single writer and acknowledgement counts hold
to depth 12 with two tiles and two lines. The router's grant bound is not
proved (see known issues). The protocol's Murphi models (`make model`),
with AMOs and the DMA requests, run clean.

Line and branch coverage (`make coverage`): the last whole run was on the
full build before the I/O port was added, 97.8% of lines and 98.8% of
branches as Verilator counts them, with the 8 by 8 and 7 by 7 tests left
out. Since then the I/O port's tests alone reached every line and branch
of `rtl/io`, and the agent's tests 99.1% of the agent's lines and every
branch, each in Verilator.

Seed sweep (outside CI, `make test SEEDS=N` and `dv/coverage.sh` with
`SEEDS=N`): every home unit test with 20 further seeds in the simulator
on both builds and 10 in Verilator (most of them), the other unit tests
with 5 and the top-level AMO tests at K = 2 with 2, all passing after two
testbench gaps and one false report of the home testbench were fixed. The
verification plan lists what was not swept.

## Known issues

| item | reason |
|---|---|
| router grant bound | not proved: the unbounded tasks stayed undecided (the request router at frame 8 after 26 minutes) and lie outside the default proof set; the grant bound is checked in simulation only |
| home proof | bounded: no failure of single writer and acknowledgement count to depth 12 (14 in a longer run); the cover task that looks for an Inv and a coarse entry with a dead member reached neither by step 13, so those cases rest on simulation |
| `make model` | the DMA configuration with victims took over 300 s with two checker threads on a loaded machine (221 s with three); the AMO and DMA configurations cut AMOs and DMA apart and reduce byte masks (the protocol specification says what they leave out) |
| directory hit latency | meets the 8-cycle budget with no cycle to spare since the NI's input register was added |
| layout of the bridge tile | `make pnr-tile` fails on equivalence: the check of the routed tile gave no answer after 52 minutes on one thread under 8 GB, and on four threads it passed 9 GB; layout and timing pass |
| layout of the 2 by 2 mesh | not laid out, so `make pnr` fails: the 894,679 cells of `make syn-mesh2` (+62 ps by the synthesis estimate) need about 16 GB by estimate, more than the build machine gives one job; no routed mesh was checked for equivalence |
| hold buffers | the layout flow times both corners in one mode, so it adds hold buffers that the per-corner sign-off does not need (29,047 on the tile, 11,800 on the router pair) |
| netlist test | only the synthesized netlist of the 2 by 2 mesh ran, with no delays and in the simulator only; Verilator could not build the 900,000-cell netlist within the memory of one job |
| `make synth` | not rerun after the bridge split, the WRAP change and the agent's error sources; the tile and whole-design rows are from the landing before |
| RAM macro timing | the fakeram and fakeregfile macros come with one timing table, not one per corner |
| seed sweep | partial: the top-level tests other than the AMO tests at K = 2, and every 7 by 7 and 8 by 8 test, got no further seeds, and in Verilator only the home tests and two others were swept |
| coverage in CI | `make coverage` and the cover-point check are built but not in CI: no whole run of both builds has finished. In a CI run on eight cores the top-level Verilator models took about 12 minutes each to build beside the tests, and from that and about 30 s per test we estimate a whole CI run with coverage at well over an hour, so it was stopped. The 90% threshold and the cover points are unchecked on the current design |
