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
   |  L2 port == cz_agent           cz_home + cz_dir           |
   |                 \                  /                      |
   |                  +---- cz_ni -----+---- cz_mem == AXI4    |
   |                        |    |          (bridge tiles)     |
   |            request cz_rtr  response cz_rtr                |
   |               (2 VCs)      (2 VCs per class)              |
   |                 cz_route in each, cz_reach per tile       |
   +-----------------------------------------------------------+
   DMA AXI4 slave at node 0 (answers DECERR in this release)
```

## Features

- Sparse MESI directory, 16 ways by 512 sets per slice, SECDED-protected
  entries with four sharer pointers or a coarse vector, victims recalled by
  their own trackers. 32 trackers and 8 line buffers per slice, one
  transaction per line.
- Coherence agent per tile with 16 miss trackers and 4 writeback buffers,
  serving every forward in every state.
- Two 128-bit meshes: a request network (2 VCs) and a response network
  with classes F and R on 2 VCs each. Five-port wormhole routers, two
  stages, credit flow control, double-Y virtual channels.
- Fault-tolerant minimal routing after the MinFT rules of M. Ahmed,
  V. Laxmi and M. S. Gaur, "Performance analysis of minimal path fault
  tolerant routing in NoC" (Journal of Electronics (China), 2011),
  section III, gated by a per-destination usable-port table that a
  reachability wave computes after boot.
- AXI4 memory bridges with 32 reads and 16 writes outstanding.
- APB3 register block with remap table, fault map, error log and interrupt;
  C header in `sw/cz_regs.h`.

The documents are in `doc/`: "Carrizozo-DIR interface specification"
(ports and registers), "Coherence protocol", "Carrizozo-DIR
microarchitecture" with a document per unit, "Carrizozo-DIR verification
plan", "Design review", "Planted faults (mutants)" and the synthesis
report.

## Build and test

| command | what it does |
|---|---|
| `make ci` | the CI checks: lint, structural check and tests of both builds, and the mutants; ends with `N passed, N failed` |
| `make lint BUILD=full` or `BUILD=min` | Verilator `-Wall` and slang on the whole design |
| `make elab` | synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets |
| `make test BUILD=full` or `BUILD=min` | every unit and top-level test of that build |
| `make mutants` | the planted-fault table against its tests |
| `make coverage` | line and branch coverage of the RTL from the tests run in Verilator (outside CI) |
| `make formal` | the SymbiYosys proofs (outside CI) |
| `make model` | the protocol's Murphi models (outside CI; needs Debian's rumur) |

`BUILD=min` defines `CZ_NO_AMO`, `CZ_NO_IOP` and `CZ_NO_FT`. The tools that
run each step and their versions are listed in `tools/README.rst`. The test
command that CI runs is `make ci`.

## Measured results

Each figure names the make target that measured it. Synthesis figures are
at ASAP7's slow corner with a 2.5 ns clock and the RAM wrappers as black
boxes; the synthesis report in `doc/` has the details.

| target | requirement | measured | by |
|---|---|---|---|
| zero-load hop, multi-flit head | 3 cycles | 3 cycles | `make test` (`mesh8_latency`, `rtr_*_latency`) |
| zero-load hop, single-flit packet | 2 cycles | 2 cycles | `make test` (`mesh8_latency`) |
| directory hit to first message | at most 8 cycles | 7 (5 in home, 2 in the NI) | `make test` (`home_latency`) |
| 8x8 response network, uniform random single-flit | 0.30 flits/node/cycle | 0.347 (0.349 without fault tolerance) | `make test` (`mesh8_throughput`) |
| 7x7, paper's 14 failed links and failed node 24 | every minimally connected pair in its Manhattan distance, no hang | met, random and transpose, both networks | `make test` (`ft_paper_k7`, `ft_paper_bp_k7`) |
| reachability against the paper's path count | nonzero count exactly where reachable | equal for every live pair | `make test` (`top_paths_k7`, `ft_paper_k7`) |
| flip-flops of a tile's two routers | at most 14,000 | 13,598 | `make syn-routers` |
| 2.5 ns, routers / NI / home / agent / bridge / registers | met | +33 / +17 / +63 / +2 / +44 / +464 ps | `make syn-routers`, `make syn-unit UNIT=...` |
| 2.5 ns, one bridge tile | met | -4 ps (see known issues) | `make syn-unit UNIT=cz_tile` |

Planted faults (`make mutants`, run in CI): of 36 one-line RTL faults, 34
are caught by their tests, one is proved equivalent and one is waived with
its reason. The last six, over the AMO unit and the I/O port, were run on
their own.

Proofs (`make formal`): the router's credit counters never overflow and no
flit is written into a full VC (request router, unbounded), and the
reachability wave's settled table equals path existence on a 3 by 3 mesh
(k-induction). The protocol models (`make model`) run clean in about two
minutes.

## Known issues

| item | reason |
|---|---|
| AMO unit not built | every AMO completes with an error, in every build |
| I/O port not built | the DMA slave answers every request with DECERR, in every build |
| `top_dr1_k3` fails | the testbench does not reach the design-review-1 sequence at the top level (the Upgrade meets the Inv at the agent instead of reaching a coarse entry); home unit tests cover the home side |
| bridge tile misses 2.5 ns by 4 ps | bridge line-buffer read data to the NI's reachability check to the bridge's metadata read enable, one cycle across two units |
| `make synth` not run | the full 8 by 8 design does not fit a 24 GB machine as one flat run |
| layout | `make pnr-routers` ran once: routed without DRC errors and met setup at both corners, but missed fast-corner hold at the outputs by 12.8 ps because of the port constraints; the tile with SRAM macros and the 2 by 2 mesh were not laid out, and no routed netlist was checked for equivalence |
| coverage, top-level formal | line and branch coverage is not measured yet, and only the router and wave have proofs |
