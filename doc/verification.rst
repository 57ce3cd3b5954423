Carrizozo-DIR verification plan
===============================

The top-level testbench (``dv/top``) drives ``cz_fabric`` from models of
everything around it and checks the result against one transaction-level
reference model. It is written from "Carrizozo-DIR interface specification"
and "Coherence protocol" alone, never from the RTL. Where the two disagree,
the specification decides which one is fixed. The testbench uses plain
SystemVerilog classes, mailboxes and tasks, and it also compiles with
Verilator, which is where line and branch coverage is measured.

Testbench
---------

Every model runs off one cycle loop. At each rising edge it takes the
handshakes that happened at that edge, updates its state and drives its
next outputs with nonblocking assignments, so the models never race the
design.

===============  ===========================================================================
model            what it does
===============  ===========================================================================
L2 (per tile)    holds lines in I, S, E or M with their data, issues GetS, GetM, Upgrade,
                 PutE, PutM and AMO from a directed or random stream of loads, stores,
                 evictions and AMOs, answers probes at any time, holds random backpressure
                 on every channel
memory (per      AXI4 slave with random latency, out-of-order responses on distinct IDs,
bridge)          interleaved read beats, random ready, injected SLVERR and DECERR
DMA              AXI4 master on the I/O port: INCR, WRAP and FIXED bursts of any length, size
                 and alignment, random strobes, several IDs outstanding, W beats from the
                 cycle their AW is presented, random gaps and ready on R and B
APB              APB3 master with the register map of the specification
reference        golden memory, single-writer check, AMO results, cover counts
===============  ===========================================================================

The L2 model follows the L2 rules of the interface specification. It never
has two requests to one line, drops S lines silently, and keeps an evicting
line (answering probes for it) until the last beat of its Put is accepted.
A store writes a random doubleword, or now and then the whole line, into
its copy in M, and a store to E makes the line M with no request. Probe
responses may be returned out of order. The model installs a fill when its
last beat moves and applies a probe when the probe moves, with the fill
first when both move at one edge.

The memory is one array behind the four bridges, filled on first use with a
pattern derived from the line address and the seed. A write is performed
once its AW and all four W beats are in. A test can hold back the read data
of chosen lines, which we use to keep a tile's miss trackers busy.

How a test runs
~~~~~~~~~~~~~~~

A test resets the fabric, writes the fault map (fault-free unless the test
fuses a tile), the remap table when it changes it, IRQ_ENABLE for every
cause, and then CONTROL.COMMIT. It then runs its traffic. At the end it
evicts every line from every L2 and waits until the fabric is quiet. Next it
issues a GetS to every line the test touched (the tracker-leak check: a line
left busy at home, or a leaked tracker, shows as a request that does not
complete) and evicts again. Finally it compares the memory with the golden
memory for every touched line and prints the cover counts.

A reset in the middle of traffic drops the state of every model, as the
fabric keeps no data, and the golden memory restarts from the memory's
contents.

Checks
------

=============================================  ================================================
check                                          where
=============================================  ================================================
every copy handed to or held by an L2 equals   at each fill, load hit, store and probe
the golden memory
at most one L2 in E or M, and none in S        at every fill and probe handshake
beside it
a fill matches its outstanding request         GetS by FILL_S or FILL_E, GetM by FILL_M,
                                               Upgrade by FILL_UPGRADE (only while the copy is
                                               still S) or FILL_M, AMO by FILL_AMO
beat rules                                     four-beat fills with ``last`` on the fourth,
                                               same kind, line and ``err`` on every beat
probe ids                                      an id is reused only after its full response
no probe for a line whose fill is presented    at every probe handshake
every request completes                        per request, within ``+req_timeout`` cycles
                                               (20,000), and a cycle watchdog per test
memory after the final flush                   equals the golden memory, line by line
memory master rules                            ADDR, LEN 3, SIZE 4, INCR, CACHE 0011, PROT 0,
                                               the line's own bridge (``cz_fold2``), distinct
                                               IDs, at most 32 reads and 16 writes, one
                                               transaction per line outstanding at a time
handshakes                                     concurrent assertions on every channel: valid
                                               and payload held until accepted
reset                                          no valid or ready output while in reset, no
                                               unknown control value after it
interrupt                                      ``o_irq`` stays low in a test that injects no
                                               error
=============================================  ================================================

A fill with ``err`` set must follow an injected memory error on that line.
Its data is not checked, and the line is left out of the data checks for
the rest of the test. The same holds for a line whose memory write was
answered with an error, because the memory model then does not perform it.

AMOs and DMA writes
~~~~~~~~~~~~~~~~~~~

In the build with ``CZ_NO_AMO`` every AMO must complete with FILL_AMO and
``err`` set, and the testbench checks that nothing else happens. Otherwise
the reference model computes every AMO itself. When an AMO is issued it
takes the line's golden value, keeps the AMO until it is answered, and
learns the order in which home performed the AMOs of a line from the
evidence:

* an AMO result whose old value equals the AMO's word in the golden line
  places that AMO next (after any pending DMA writes that the value shows);
* a copy of the line seen by an L2 (fill, load hit, store or probe) or a
  DMA read that equals no known value is searched for an order of the
  pending AMOs and DMA writes that produces it.

The old value of a word AMO must be its word sign-extended to 64 bits. MIN
and MAX compare signed, MINU and MAXU unsigned, at the operand's size, and
a word operand is the low half of ``data[63:0]`` (the test fills the high
half with noise). A misaligned AMO or an unknown operation must complete
with ``err`` and leave the line as it was (home may log it, which the
interface specification leaves open, so the test allows the interrupt
there). An AMO with ``err`` must follow
an injected memory read error on its line. Contended AMOs need no evidence
from other tiles: their old values chain one AMO to the next, and an old
value that fits no order is reported once every AMO of the line has been
answered.

With ``CZ_NO_IOP`` every DMA burst must be answered with DECERR. In the
default build the model splits each write burst into one
piece per line (data and byte mask) when its AW is accepted. A piece is
applied to the golden memory when an L2 copy or the B response shows it.
Seeing a piece also applies every earlier write of the same AWID, because
those are performed in order. Two writes of different AWIDs never share a
line while pending, so the model knows their order. A DMA read beat must
equal, on all 16 bytes of its chunk, one value that its line held between
the AR handshake and the beat, so a read may return the value before or
after a concurrent store or DMA write, never a mix within the beat. With
``+dma_line_once``, which every test with DMA reads sets, the bytes that
one burst returns from one line must also equal one such value together,
because the port reads each line of a burst once. FIXED bursts expect
SLVERR, exclusive accesses OKAY. A beat of a line whose
memory read failed expects SLVERR with zero data, and a write to a line
whose memory write failed expects SLVERR on B. A line that a failed write
touched is left out of the data checks, because whether it reached memory
is not defined. With ``+dma_err_strict`` (lines that only the DMA port
uses) an OKAY is an error then. R beats are matched to the oldest read of
their RID and B to the oldest write of its BID, so responses out of order
within an ID fail on data or shape. While the port is in reset the driver
keeps its requests and checks that no ready is asserted, and it presents
them again in the first cycle after reset.

Tests
-----

Tests are listed in ``dv/top/tests.list`` with fixed seeds. ``tb_top`` is the
2 by 2 mesh, and ``tb_top_k3``, ``tb_top_k7`` and ``tb_top_k8`` are the 3 by
3, 7 by 7 and 8 by 8 meshes. ``tb_top_k2_d64`` and ``tb_top_k3_d64`` build
the fabric with 64 directory sets per slice (``DIR_SETS``, the 1,024-entry
slice of the 2 by 2 layout build), so that sets fill and victims are
frequent. ``tb_top_k7_die`` and ``tb_top_k8_die`` add the dead-router
drivers and the hop monitor described under "Harvested dies", which the
other builds leave out because they slow the simulator. ``+cover=`` names
cover points that a test must hit, or it fails.

========================  =====  ======================================================================
test                      K      stimulus
========================  =====  ======================================================================
top_smoke_k2              2      one line per tile read, written and evicted
top_txn_k2                2      GetS to I, E, S and M (with copy-back), GetM to S, E and M, store to E,
                                 Upgrade with one and two sharers, PutE then GetS to the same line,
                                 PutM then GetS
top_races_k2              2      two Upgrades on one line, Upgrade against a GetM, PutM against GetM
                                 and PutE against GetS and GetM swept over 18 offsets, a PutM whose
                                 last beat is held until another tile has the line (a stale Put,
                                 which must not reach memory)
top_amo_err_k2            2      AMO from a line in I, S, E and M, completed with ``err``
top_first_cycle_k2        2      20 requests per tile and a DMA read from the first cycle after
                                 reset, no completion before COMMIT, then all complete; twice
top_dma_decerr_k2         2      DMA reads and writes of every burst type answered with DECERR
                                 during L2 traffic
top_regs_k2               2      reset values, PSLVERR on undefined and unaligned addresses, ignored
                                 writes to read-only registers, wait states
top_latency_k2            2      zero-load GetS miss and GetS directory hit, see Targets
top_coarse_k3             3      every tile in turn writes a line that all other live tiles share
                                 (coarse entry), with tile 4 not live, and an Upgrade from a coarse
                                 entry, which must get data
top_dr1_k3                3      design review 1, below
top_dr2_k2                2      design review 2, below
top_random_k2             2      400 random operations per tile on 6 lines
top_random_bp_k2          2      the same with backpressure and gaps on every channel
top_random_bp_k3          3      200 operations per tile on 10 lines with backpressure
top_axi_err_k2            2      random traffic with 8% read and 4% write errors, then the error
                                 record, ERR_PENDING, IRQ_STATUS and ``o_irq``, and their clearing
top_reset_mid_k2          2      three resets in the middle of random traffic, each followed by
                                 requests from the first cycle after reset
top_random_init_k2        2      random traffic from a random initial state (``+random_init``)
top_hot_k8                8      design review 3 at the top: all 64 tiles on one line and on 41
                                 lines of one directory set of one home slice
top_smoke_k8              8      the full mesh elaborated, 8 random operations per tile
top_paths_k7              7      the reference fault set: path counts, fused tiles, the hardware's
                                 unreachable report (see below)
top_amo_ops_k2            2      all nine operations at both sizes on boundary operands (0, 1, the
                                 signed and unsigned extremes, carries out of bits 31 and 63), each
                                 word offset of a 16-byte beat and both halves of a doubleword, then
                                 misaligned AMOs and unknown operations, which must end in ``err``
top_amo_cases_k3          3      an AMO to a line in M or E at another tile, to a coarse line shared
                                 by every live tile (tile 4 not live), from a tile holding the line in
                                 S, E or M, and against the owner's PutM over 12 offsets
top_amo_stale_wb_k3       3      second review case R2 at the top, below
top_amo_single_k2         2      one AMOADD at a time from every tile at every word of a line no
                                 tile holds, then a load of the line
top_amo_contention_k3     3      every tile adds to one word 6 times at once, the final value exact,
                                 all old values different
top_amo_contention_k8     8      the same with 64 tiles, twice each
top_amo_random_bp_k2      2      random loads, stores, evictions and 15% AMOs with backpressure
top_amo_random_bp_k3      3      the same at K = 3
top_amo_axi_err_k2        2      random traffic with 25% AMOs and 8% memory read errors
top_amo_reset_k2          2      three resets in AMO traffic, an AMO from every tile in the first
                                 cycle after each
top_dma_bursts_k2         2      400 random bursts on two 4 KB pages: INCR, WRAP and FIXED, every size
                                 up to 16 bytes, lengths up to 256 beats, starts and ends inside lines,
                                 line-crossing, random strobes, exclusive accesses, backpressure on
                                 every DMA and memory channel
top_dma_cases_k3          3      full-line write to a coarse line with tile 4 not live and to a line in
                                 M, partial write to a line in M and to an uncached line, reads of
                                 lines in M and E (the owner keeps the line and hits, its eviction
                                 writes the right data), a write crossing the owner's PutM and a read
                                 crossing a FwdGetM over 12 offsets
top_dma_order_k2          2      six writes on one AWID to lines of different homes, the last line
                                 polled by an L2 until the data shows and then the earlier ones read;
                                 five reads on one ARID with the first one's memory data held back
top_dma_column0_k8        8      router 8 dead and the tiles that the path count asks for fused off,
                                 DMA reads of lines on the bridges of tiles 16 and 48 (review case R4)
top_dma_err_k2            2      DMA bursts on lines of their own with 20% memory read and write errors
top_dma_reset_k2          2      three resets in DMA and L2 traffic, the port refusing every transfer
                                 in reset, DMA bursts from the first cycle after each
top_mix_bp_k2             2      random L2 loads, stores and AMOs and DMA bursts on one line pool with
                                 backpressure on every port
top_mix_bp_k3             3      the same at K = 3
top_model_check_k2        2      the reference model alone on made-up events: AMO answers out of
                                 order, a copy showing a DMA write and an AMO before either is
                                 answered, a later write on an AWID applying the earlier one
top_dma_wrap_k2           2      WRAP reads of 2, 4, 8 and 16 beats that start inside a line, with
                                 containers of one, two and four lines, while an L2 writes a whole new
                                 line to the first line every one to three cycles (it holds the line
                                 in M before the read, or takes it with a GetM that races the read).
                                 Each line must get exactly one ReadOnce, counted at every NI's home
                                 request stream (``o_home_q_valid`` and ``i_home_q_ready``)
top_dma_wrap_k3           3      the same at K = 3 with backpressure on every port
top_dma_wrap_decerr_k2,   2, 3   the same in the build without the I/O port: DECERR on every beat and
top_dma_wrap_decerr_k3           no ReadOnce
top_dma_write_ids_k2      2      two writes of different AWIDs to the same two lines, full or partial,
                                 some lines in M at an L2. Each line must end as one order of the two
                                 writes leaves it (the golden model keeps one order, so the test
                                 checks these lines itself)
top_victim_upgrade_k3     3      a directory victim whose sharer has an Upgrade in flight, once with a
                                 pointer entry and once with a coarse entry (see "Victims and recalls")
top_put_cross_recall_k3   3      PutM crossing a forwarded GetM, PutE crossing a forwarded GetS and
                                 GetM, each followed by a victim recall of the line
top_victims_bp_k2         2      400 random operations per tile on lines crowded into two directory
                                 sets of a 64-set directory, backpressure everywhere, floors of 100
                                 victims and 200 recall probes
top_victims_bp_k3         3      the same with 200 operations per tile
top_die56_k8              8      the 56-tile bin with junk from reset on, coarse entries whose groups
                                 hold dead tiles, random traffic, every hop checked
top_die56_reset_k8        8      the 56-tile bin, reset twice in random traffic, the map written again
                                 with a wave, a request from every live tile waiting when injection
                                 opens
top_die56_errors_k8       8      error, unreachable and interrupt summaries and the per-tile readback
                                 of every node on the 56-tile bin
top_chain_hops_k7         7      coherent traffic between pairs whose minimal quadrant is cut by the
                                 reference fault set, every packet in its Manhattan distance
========================  =====  ======================================================================

The AMO and DMA tests run in the full build. top_amo_err_k2 and
top_dma_decerr_k2 check the build without the AMO unit and the I/O port.

Design review cases
~~~~~~~~~~~~~~~~~~~

Design review 1 (top_dr1_k3). Five tiles share line X, so its entry is
coarse, and tile 4 is not live. The test first finds how many reads tile A
(tile 0) takes while memory holds their data back. The agent takes one per
miss tracker plus the two entries of its request FIFO (18 in this release,
as top_dr1_k3 reports), and the next read stays presented at the L2 port. Tile A then sends exactly
that many held reads, followed by its Upgrade of X, which stays presented
with ready low. Tile B (tile 8) writes X, and the Inv reaches A's L2 while
the Upgrade is still presented. Tiles 1, 2, 3, 5 and 6 read X again, so
that the entry becomes coarse with A's group set. Only then is the memory
released, and the agent takes the Upgrade. It must complete with FILL_M.
The test fails if A's Upgrade was taken before the entry became coarse
again, since the case would then not have been reached.

Design review 2 (top_dr2_k2). Tile 0 holds X in M. Tile 1 writes or reads X
and holds its fill ready low for 1,500 cycles. Meanwhile tile 2 reads X,
tile 3 writes X, and tiles 2 and 3 read 32 more lines of X's directory set
so that victims are chosen. No probe for X may reach tile 1 while its fill
waits, and no other request for X may complete before tile 1 takes its fill.

Design review 3 needs a tiny directory, which is a parameter of the home
slice and not of ``cz_fabric``. At the top we load one set of one slice
with 41 lines from all 64 tiles (top_hot_k8), which fills the set and keeps
the slice's trackers busy.

Second review R2 (top_amo_stale_wb_k3). Tile 0 holds X in M. Tile 4 writes
X, 6 cycles later tiles 1, 2, 3, 5, 6 and 7 read it, 4 cycles later tile 8
sends an AMO to it, and only then does tile 0 evict X, over 12 offsets. Tile 0's PutM reaches home after
all of them, so its writeback buffer keeps the old data while the line
becomes coarse with tile 0's group set (tile 1 shares it) and the AMO's
recall reaches tile 0. The AMO's old value and the memory must hold tile 4's
newer data. The cover point counts rounds where tile 0's L2 saw no probe
with data, its PutM was accepted after the AMO and before both tile 4's fill
and the AMO's answer, and memory saw exactly two writes of X (tile 4's
copy-back and the AMO's), so the PutM was stale. With the test's seed 11 of
the 12 rounds reach the case.

Design review 7 is the PutE then GetS sequence in top_txn_k2, and the
tracker-leak check runs at the end of every test.

Corner cases
~~~~~~~~~~~~

The corner cases that the requirements name are run at the top level by
these tests:

=========================================  ================================================
corner case                                tests
=========================================  ================================================
a PutM crossing a forwarded GetM           top_races_k2, top_put_cross_recall_k3
a directory victim whose owner or sharer   top_victim_upgrade_k3, top_victims_bp_k2,
has an Upgrade in flight                   top_victims_bp_k3
a coarse group holding a dead tile         top_coarse_k3, top_dr1_k3, top_die56_k8
a destination behind a fault chain on its  top_chain_hops_k7
axis
56 live tiles                              top_die56_k8, top_die56_reset_k8,
                                           top_die56_errors_k8
=========================================  ================================================

Victims and recalls
~~~~~~~~~~~~~~~~~~~

A victim recall reaches the L2 as PROBE_INV, like an Inv or a FwdGetM. The
testbench takes a PROBE_INV as a recall when no other tile has a GetM or
Upgrade outstanding for the line, because an Inv or FwdGetM always belongs
to one, and its requester's fill can only follow the probe. A recall that
meets another tile's request is therefore not counted, and the counts are
floors. Recall probes of one line count as one victim until the line is
filled again. In make test, top_victims_bp_k2 counted 316 victims and 316
recall probes during its random traffic, and top_victims_bp_k3 295 and 307,
against floors of 100 and 200.

top_victim_upgrade_k3 fills one directory set with 15 lines that every tile
reads (coarse over all groups, nine recall targets). Line X then gets two
sharers, tiles 0 and 1 (a pointer entry, two targets), or five, tiles 0, 1,
2, 3 and 5 (coarse over groups 0 and 2, six targets). Tile 8 misses on
another line of the set, so X is the victim, since the victim has the
fewest recall targets. Tile 0 stores to X, an Upgrade, 2 to 22 cycles after
the miss. When the recall reaches tile 0 while its Upgrade is outstanding,
the Upgrade must complete with FILL_M and a memory read of X. After each
round both lines are read by more tiles, so that the next X is again the
only candidate. In this release the recall met the Upgrade in six of six
pointer rounds and four of six coarse rounds, and every time the agent had
already taken the Upgrade from the port (top_victim_upgrade_k3, make test).

top_put_cross_recall_k3 uses the same full set. Tile 0 holds X in M (or E)
and evicts it, tile 4 sends GetM (or GetS or GetM) 4 cycles before to 4
cycles after, and tile 8 misses in the set 50 or 70 cycles later. A forward
crossed the Put when tile 4 got the line without a memory read and tile 0's
L2 saw no probe with a copy. The cover points require rounds in which a
recall of X followed the crossing. The PutAck of the stale Put is not seen
at the ports, so whether the Put was still in the network when the recall
started cannot be checked.

Harvested dies
~~~~~~~~~~~~~~

The 56-tile bin (K = 8) has dead routers at nodes 7, 56 and 63, live routers
without a live core or slice at nodes 1, 9, 15, 29 and 32, and failed links
south of nodes 1 and 15, east of node 32 and east of node 62. Each fault is
placed so that every pair of live tiles keeps a minimal path, which the
test checks with the path count. Nodes 1, 15 and 32 themselves report
unreachable live nodes, and the summary checks expect that. The remap table
sends all 64 indices to the 56 live tiles, and the routers of node 0 and
the four bridges stay alive. Every output of a dead router (links, credits
and reach vector) is forced to new random values with unknown bits every
cycle. In top_die56_k8 and top_die56_errors_k8 the dead tiles' readback
word and summary bits are forced in the same way. Coarse entries whose
groups hold node 7 or 56 (dead routers) and node 9 (no live core) are
written by a GetM and an Upgrade, and the L2 ports of tiles that are not
live must see no fill or probe.

The hop monitor checks every head flit on every mesh link: the link must be
good, and the next node must be one step closer to the destination. At the
end the hops must add up to the Manhattan distance summed over the heads
ejected at their destinations, so every packet took exactly its Manhattan
distance. top_chain_hops_k7 also forces junk on the links, credits and reach
vector of the failed node. It takes the reference fault set of top_paths_k7
and fuses tiles as firmware would, but it also requires a minimal path
between every live tile and every bridge, because a home sends memory
traffic to a bridge whether or not the bridge tile is live. That fuses 28
tiles, against the firmware rules of the interface specification, which
ask only for paths between live tiles. Coherent traffic then runs between the 74 live pairs whose
quadrant the fault set cuts in part, with a store, a read by the line's
home tile and a second store per pair.

top_die56_reset_k8 resets the bin twice in random traffic, writes the map
and commits with a wave again, and has every live tile offer a request in
the cycle the commit ends, so that it waits through the wave and is
injected in the first cycle injection is allowed. top_die56_errors_k8
injects memory errors and then checks IRQ_STATUS, ERR_PENDING (the bridge
nodes with errors only), ``o_irq``, ERR_INFO of every node, ERR_LINE and
ERR_CAUSE at the bridges, masking by IRQ_ENABLE and clearing. Every error
response must be counted in its bridge's ERR_INFO.COUNT, with LOST set,
the node's ERR_LOST bit set and STATUS.ERR_LOST set when a bridge had two
or more. The test takes one error report per AXI response, also for a read
with several erroneous beats. A further
failed link (east of node 26) then cuts live pairs in row 3, and
UNREACH_PENDING and every node's UNREACH words must match the path count.

Minimal paths under faults
~~~~~~~~~~~~~~~~~~~~~~~~~~

top_paths_k7 takes the reference paper's 7 by 7 fault set, its 14 failed
links and failed node 24 in the paper's numbering (``7*y + x``), which is
node 27 here. For every ordered pair of alive routers it counts the minimal
paths that use no failed link or node in two ways. The first is the
paper's formula, the binomial count of minimal paths less the paths that
pass through a failed link, each path taken at the first failed link it
meets. The second walks the quadrant hop by hop. The two must agree. Of the
2,256 ordered pairs, 484 have no minimal fault-free path. The test then
fuses off tiles the way firmware would, always the tile with the most
unreachable partners, until every pair of live tiles is connected, and
commits that map with WAVE_START. After the wave, the hardware's
unreachable report (UNREACH_LO and UNREACH_HI of every alive node, which
name live destinations only) must equal the live destinations whose count
is zero.

Cover points
------------

The reference model counts named events at the ports and prints them as
``COVER name count`` at the end of each test. The testbenches have no SVA
cover property and no covergroup, so these counts are the cover points.

``make coverage`` reads the ``COVER`` lines of every passed test from both
simulators: the simulator's logs of ``make test`` of each build
(``build/full/test`` and ``build/min/test``) and Verilator's logs of its own
coverage runs. It fails when a point of the table below was hit in
neither. The first column is read by ``dv/cover_points.sh``, so every word
in it must be an exact cover name. The report
(``build/coverage/cover_points.txt``) gives each point's hits in each
simulator and the first test that hit it, and it lists the names the model
counted that the table leaves out. The 7 by 7 and 8 by 8 tests run in the
simulator only, so their points (``paths_counted`` or ``dead_router_junk_seen``
for example) are found in the simulator's logs. Run ``make test`` of both
builds before ``make coverage``.

=========================================  ===============================================  ========================
cover point                                event                                            required by
=========================================  ===============================================  ========================
fill_FILL_E_for_L2_GETS                    GetS answered in E                               top_txn_k2 (check)
fill_FILL_S_for_L2_GETS                    GetS answered in S                               top_txn_k2 (check)
fill_FILL_UPGRADE_for_L2_UPGRADE           Upgrade granted without data                     top_txn_k2 (check)
fill_FILL_M_for_L2_UPGRADE                 Upgrade answered with data                       top_races_k2
probe_PROBE_SHARE_on_L2_STATE_M            forward to a dirty owner                         top_txn_k2 (check)
probe_PROBE_INV_on_L2_STATE_I              Inv to a tile that dropped its S copy            top_txn_k2 (check)
probe_PROBE_INV_on_pending_upgrade         Inv reaching a waiting Upgrade                   top_races_k2
upgrade_turned_getm_after_inv              such an Upgrade completed with FILL_M            top_races_k2, top_dr1_k3
upgrade_answered_with_data_while_s         Upgrade to a coarse entry got data               top_coarse_k3
probe_on_evicting_L2_PUTM                  probe for a line whose PutM waits                top_races_k2
race_putm_crossing_fwdgetm                 PutM accepted before the forward, served from    top_races_k2
                                           the agent's buffer
race_probe_before_put_accepted             forward served by the L2 from the evicting line  top_races_k2
probes_in_flight_4                         four probes in flight at one L2                  random tests
probe_response_reordered                   probe responses returned out of order            top_random_bp_k2
fill_held_over_100                         a fill held more than 100 cycles                 top_dr2_k2
sharers_ge5                                five or more S copies of a line                  top_coarse_k3
dr1_sequence                               design review 1 reached                          top_dr1_k3
dr2_round                                  design review 2 round completed                  top_dr2_k2
amo_error_completion                       AMO completed with ``err``                       top_amo_err_k2
axi_read_interleaved                       read beats of two IDs interleaved                top_random_bp_k2
axi_write_response_reordered               B responses out of order                         random tests
fill_err                                   fill with ``err`` after a memory error           top_axi_err_k2
axi_error_logged                           error record and interrupt seen                  top_axi_err_k2
dma_read_answered,                         DMA bursts answered                              top_dma_decerr_k2
dma_write_answered
first_cycle_requests_done                  requests from the first cycle completed          top_first_cycle_k2
reset_in_traffic                           reset in traffic and recovery                    top_reset_mid_k2
latency_measured                           zero-load latency reported                       top_latency_k2
paths_counted                              path counts taken for the fault set              top_paths_k7
amo_SWAP_w,                                AMO result checked, by operation and size (word  top_amo_ops_k2
amo_SWAP_dw,                               and doubleword)
amo_ADD_w,
amo_ADD_dw,
amo_XOR_w,
amo_XOR_dw,
amo_AND_w,
amo_AND_dw,
amo_OR_w,
amo_OR_dw,
amo_MIN_w,
amo_MIN_dw,
amo_MAX_w,
amo_MAX_dw,
amo_MINU_w,
amo_MINU_dw,
amo_MAXU_w,
amo_MAXU_dw
amo_add_carry_31,                          AMOADD with a carry out of bit 31 or 63          top_amo_ops_k2
amo_add_carry_63
amo_word_at_beat_offset_0,                 word AMO at each word of a 16-byte beat          top_amo_ops_k2
amo_word_at_beat_offset_4,
amo_word_at_beat_offset_8,
amo_word_at_beat_offset_12
amo_error_bad_request                      misaligned AMO or unknown operation got ``err``  top_amo_ops_k2
amo_single_uncached                        one AMO and a load of its line checked           top_amo_single_k2
amo_line_in_m_elsewhere                    AMO to a line another tile holds in M            top_amo_cases_k3
amo_coarse_with_dead_tile                  AMO to a coarse line with a dead tile in a       top_amo_cases_k3
                                           marked group
amo_requester_in_s,                        AMO from a tile holding the line                 top_amo_cases_k3
amo_requester_in_m
amo_crossing_putm                          AMO took the line from the PutM's buffer         top_amo_cases_k3
amo_recall_stale_writeback                 review case R2 reached                           top_amo_stale_wb_k3
amo_contention_exact                       contended AMOADDs exact and all old values       top_amo_contention_*
                                           different
amo_result,                                AMO checked, and a copy showed an AMO or DMA     AMO random tests
line_seen_before_answer                    write before its answer
amo_error_from_memory                      AMO with ``err`` after a memory read error       top_amo_axi_err_k2
amo_reset_in_traffic,                      reset in AMO traffic, AMO from the first cycle   top_amo_reset_k2
amo_first_cycle_after_reset
dma_read_incr,                             burst type                                       top_dma_bursts_k2
dma_read_wrap,
dma_write_incr,
dma_write_wrap
dma_read_size0,                            each burst size                                  top_dma_bursts_k2
dma_read_size1,
dma_read_size2,
dma_read_size3,
dma_read_size4,
dma_write_size0,
dma_write_size1,
dma_write_size2,
dma_write_size3,
dma_write_size4
dma_read_crosses_line,                     burst across lines, from inside a line and of    top_dma_bursts_k2
dma_read_starts_inside_line,               256 beats
dma_read_len256,
dma_write_crosses_line,
dma_write_starts_inside_line,
dma_write_len256
dma_fixed_slverr,                          FIXED answered SLVERR, exclusive answered OKAY   top_dma_bursts_k2
dma_exclusive_okay
mem_partial_write                          partial write on a memory master                 top_dma_bursts_k2
dma_line_write_coarse_dead_tile            full-line write to a coarse line with a dead     top_dma_cases_k3
                                           tile in a marked group
dma_line_write_on_m,                       writes to a line in M                            top_dma_cases_k3
dma_partial_write_on_m
dma_partial_write_uncached                 partial write to a line no one holds             top_dma_cases_k3
dma_read_owner_m,                          read of an owned line by PROBE_READ              top_dma_cases_k3
dma_read_owner_e
dma_write_crossing_putm                    write took the line from the PutM's buffer       top_dma_cases_k3
dma_read_crossing_fwdgetm                  read accepted while a FwdGetM was under way      top_dma_cases_k3
dma_write_order_polled                     an L2 saw the last write of an AWID before B     top_dma_order_k2
dma_write_order_inferred                   seeing a write applied the earlier ones          top_dma_order_k2
dma_read_order_one_id                      reads on one ARID returned in order              top_dma_order_k2
dma_column0_read                           read of a bridge-16 or bridge-48 line completed  top_dma_column0_k8
dma_read_slverr,                           memory errors reached the DMA responses          top_dma_err_k2
dma_write_slverr
dma_refused_in_reset                       no ready while transfers waited in reset         top_dma_reset_k2
dma_first_cycle_after_reset,               burst from the first cycle after reset done,     top_dma_reset_k2
dma_reset_in_traffic                       recovery after reset in DMA traffic
dma_mixed_with_l2,                         DMA and L2 traffic on one pool                   top_mix_bp_*
dma_write_applied
model_checked                              the model's ordering rules gave no error         top_model_check_k2
dma_wrap_b2_l1_raced,                      WRAP read of 2, 4, 8 or 16 beats in one line,    top_dma_wrap_k2,
dma_wrap_b4_l1_raced,                      with a store to the line between the AR          top_dma_wrap_k3
dma_wrap_b8_l1_raced,                      handshake and the last beat
dma_wrap_b16_l1_raced
dma_wrap_b8_l2_raced,                      WRAP read of 8 or 16 beats over two lines, or    top_dma_wrap_k2,
dma_wrap_b16_l2_raced,                     16 over four, with a store to its first line     top_dma_wrap_k3
dma_wrap_b16_l4_raced                      between the AR handshake and the last beat
dma_wrap_readonce_counted                  ReadOnce count of a WRAP read checked            top_dma_wrap_k2,
                                                                                            top_dma_wrap_k3
dma_read_line_one_version                  the beats of a burst in one line matched one     top_dma_wrap_k2,
                                           version of the line                              top_dma_wrap_k3
dma_write_ids_in_order,                    two writes of different AWIDs left a line as     top_dma_write_ids_k2
dma_write_ids_overlap                      their AW order does, and wrote the same bytes
recall_probe,                              recall probe at an L2, new victim                top_victims_bp_k2,
victim_recalled                                                                             top_victims_bp_k3
victim_recall_on_pending_upgrade_pointer,  recall reached an L2 whose Upgrade of the        top_victim_upgrade_k3
victim_recall_on_pending_upgrade_coarse    victim was outstanding (pointer, coarse)
victim_upgrade_getm_from_memory_pointer,   that Upgrade completed with FILL_M and a memory  top_victim_upgrade_k3
victim_upgrade_getm_from_memory_coarse     read
putm_crossing_fwdgetm_with_recall,         Put crossed a forward and a recall of the line   top_put_cross_recall_k3
pute_crossing_fwdgets_with_recall,         followed
pute_crossing_fwdgetm_with_recall
coarse_dead_group_getm,                    coarse entry with dead tiles in its groups       top_die56_k8
coarse_dead_group_upgrade                  written by a GetM and by an Upgrade
hops_equal_distance                        every hop productive, hops equal to the          top_die56_k8,
                                           Manhattan distance                               top_chain_hops_k7
dead_readback_zero                         dead nodes read zero, summaries unaffected       top_die56_k8,
                                                                                            top_die56_errors_k8
die56_reset_in_traffic                     reset in traffic on the bin and recovery         top_die56_reset_k8
error_record_read_back,                    error records, summaries, unreachable report on  top_die56_errors_k8
error_summaries_cleared,                   the bin
unreachable_summary_read_back
chain_pairs_done                           traffic between pairs cut by the fault set       top_chain_hops_k7
dead_router_junk_seen                      a dead router's links showed the forced junk     top_die56_k8,
                                                                                            top_die56_reset_k8,
                                                                                            top_chain_hops_k7
=========================================  ===============================================  ========================

Entries marked "check" are also asserted directly by the test, which
expects that fill or probe at that step.

Coverage
--------

``make coverage`` (``dv/coverage.sh``) builds each testbench of each build
in Verilator with ``--coverage-line``, runs every test of that build on it
and merges the results of each build with ``verilator_coverage``. The unit
testbenches of the AMO unit (``dv/amo``) and the I/O port (``dv/iop``) run
in this flow like the others. Verilator 5.052 has no separate branch
option. Its line coverage places one point on each block of statements and
one on each side of every ``if`` and ``case`` item, and
``verilator_coverage --report summary`` counts the second kind as branch
coverage. Continuous assignments carry no points, so a condition written as
``?:`` in an ``assign`` is not measured.

A test passes as in the simulator flow, by exit status 0 and ``TEST
PASSED``. Only the points of passed tests are merged. The failure of a test
in the known-issues list is shown but not counted as a failure, and any
other failure fails the target.

Verilator keys each point by the parameter set of its module and by one
instance, so a router line run at K=2 and at K=4 would be two points. The
script takes both out of the keys before merging, and a point counts as
covered when any test of the build reaches it in any configuration. The
report (``build/coverage/full/summary.txt`` and the same for ``min``) gives
every RTL file, every unit and the whole RTL of the build. A unit is the
set of files of one block: ``cz_agent*`` (agent), ``cz_amo`` (amo),
``cz_home*`` and ``cz_dir*`` (home), ``cz_mem`` (mem), ``cz_ni*`` (ni),
``cz_reach`` (reach), ``cz_rtr*`` and ``cz_route`` (rtr), ``rtl/io`` (iop),
``rtl/top`` (top), ``rtl/common`` and ``rtl/ram``.

``make coverage`` fails when the whole RTL of either build is below 90% of
lines or below 90% of branches.

Exclusions
~~~~~~~~~~

No coverage pragma is used and no RTL file or line is filtered. The
following are left out of the figures, each with its reason in the place
where it is made.

==============================  ==================================================================
left out                        reason
==============================  ==================================================================
points outside ``rtl/``         testbench code is not measured (``dv/coverage.sh``)
points of a failed test         a failed run says nothing about what the design did right
                                (``dv/coverage.sh``)
the 7 by 7 and 8 by 8 tests     Verilator needs more than 3 GB and many minutes to build a mesh of
                                49 or 64 nodes. Every RTL file they run is also run by the 2 by 2
                                and 3 by 3 tests and the unit tests (``dv/coverage_skip.list``,
                                one line per test)
==============================  ==================================================================

Figures
~~~~~~~

The figures below come from an earlier form of ``make coverage``, which
merged the tests of both builds into one figure, counted the points of
failed tests and had no threshold. It ran on the full build, before the I/O
port (``rtl/io``) was added, so the I/O port is not in them. All 135 tests of
the full build outside the skip list ran. 123 passed, 11 failed that were
in the known-issues list at that time (the top-level AMO and DMA tests and
``top_dr1_k3``), and one failed that passes in the simulator:
``home_amo_parallel`` (seed 63) reports in Verilator that node 20 filled
line version 1 where the last store was version 3. Its points are
counted. The testbench was at fault, as "Seed sweep" explains. The build
without options (``BUILD=min``) was started after the I/O port arrived
and was stopped before it finished, so none of its tests are in these
figures.

.. list-table::
   :header-rows: 1

   * - file
     - line points
     - branch points
   * - ``coh/cz_agent.sv``
     - 80.0% (4/5)
     - 100.0% (6/6)
   * - ``coh/cz_agent_fill.sv``
     - 100.0% (8/8)
     - 100.0% (10/10)
   * - ``coh/cz_agent_mshr.sv``
     - 100.0% (41/41)
     - 100.0% (50/50)
   * - ``coh/cz_agent_probe.sv``
     - 100.0% (32/32)
     - 97.9% (47/48)
   * - ``coh/cz_agent_rx.sv``
     - 100.0% (5/5)
     - 100.0% (12/12)
   * - ``coh/cz_agent_tx.sv``
     - 100.0% (3/3)
     - 100.0% (8/8)
   * - ``coh/cz_agent_wb.sv``
     - 100.0% (15/15)
     - 100.0% (30/30)
   * - ``coh/cz_amo.sv``
     - 100.0% (23/23)
     - 100.0% (28/28)
   * - ``coh/cz_dir.sv``
     - 100.0% (4/4)
     - 100.0% (12/12)
   * - ``coh/cz_dir_ecc_chk.sv``
     - --
     - 100.0% (2/2)
   * - ``coh/cz_dir_ecc_enc.sv``
     - 40.0% (2/5)
     - --
   * - ``coh/cz_dir_ecc_fix.sv``
     - 100.0% (3/3)
     - --
   * - ``coh/cz_dir_match.sv``
     - 100.0% (9/9)
     - 100.0% (2/2)
   * - ``coh/cz_dir_victim.sv``
     - --
     - 100.0% (2/2)
   * - ``coh/cz_home.sv``
     - 100.0% (19/19)
     - 96.9% (31/32)
   * - ``coh/cz_home_action.sv``
     - 100.0% (32/32)
     - 100.0% (30/30)
   * - ``coh/cz_home_amo.sv``
     - 100.0% (4/4)
     - 100.0% (8/8)
   * - ``coh/cz_home_lbuf.sv``
     - 100.0% (7/7)
     - 100.0% (36/36)
   * - ``coh/cz_home_pipe.sv``
     - 100.0% (23/23)
     - 100.0% (46/46)
   * - ``coh/cz_home_resp.sv``
     - 100.0% (8/8)
     - 100.0% (2/2)
   * - ``coh/cz_home_seq.sv``
     - 100.0% (8/8)
     - 100.0% (12/12)
   * - ``coh/cz_home_trk.sv``
     - 100.0% (32/32)
     - 96.3% (104/108)
   * - ``coh/cz_home_tx.sv``
     - 95.5% (21/22)
     - 100.0% (24/24)
   * - ``coh/cz_mem.sv``
     - 97.8% (45/46)
     - 100.0% (62/62)
   * - ``common/cz_fifo.sv``
     - 100.0% (2/2)
     - 100.0% (12/12)
   * - ``common/cz_ram_1r1w.sv``
     - 100.0% (2/2)
     - 100.0% (4/4)
   * - ``common/cz_ram_sp.sv``
     - 100.0% (1/1)
     - 100.0% (4/4)
   * - ``common/cz_rr_arb.sv``
     - 100.0% (4/4)
     - 100.0% (10/10)
   * - ``net/cz_ni.sv``
     - 100.0% (4/4)
     - 100.0% (6/6)
   * - ``net/cz_ni_rx.sv``
     - 100.0% (7/7)
     - 100.0% (12/12)
   * - ``net/cz_ni_src.sv``
     - 100.0% (10/10)
     - 100.0% (14/14)
   * - ``net/cz_ni_tx.sv``
     - 100.0% (10/10)
     - 100.0% (16/16)
   * - ``net/cz_reach.sv``
     - 80.0% (8/10)
     - 100.0% (10/10)
   * - ``net/cz_route.sv``
     - 100.0% (5/5)
     - 100.0% (18/18)
   * - ``net/cz_rtr.sv``
     - 100.0% (16/16)
     - 94.4% (17/18)
   * - ``net/cz_rtr_input.sv``
     - 100.0% (14/14)
     - 100.0% (24/24)
   * - ``net/cz_rtr_output.sv``
     - 100.0% (5/5)
     - 100.0% (10/10)
   * - ``net/cz_rtr_salloc.sv``
     - 100.0% (6/6)
     - 100.0% (6/6)
   * - ``net/cz_rtr_valloc.sv``
     - 100.0% (5/5)
     - 100.0% (2/2)
   * - ``top/cz_axi_decerr.sv``
     - 100.0% (8/8)
     - 91.7% (11/12)
   * - ``top/cz_cfg_rx.sv``
     - 95.5% (21/22)
     - 100.0% (22/22)
   * - ``top/cz_csr.sv``
     - 98.5% (65/66)
     - 100.0% (48/48)
   * - ``top/cz_fabric.sv``
     - 0.0% (0/2)
     - 0.0% (0/2)
   * - ``top/cz_tile.sv``
     - 100.0% (2/2)
     - --
   * - all RTL
     - 97.8% (543/555)
     - 98.8% (810/820)

For all of the RTL both figures are above the requirements' 90%, for this
build and with the tests above left out. Four files are below 90%
(``cz_fabric.sv``, ``cz_dir_ecc_enc.sv``, ``cz_agent.sv`` and
``cz_reach.sv``), each because of a constant function or a property
declaration in the list below. The source lines and branches that no test
reaches are these, largest first:

.. list-table::
   :header-rows: 1

   * - place
     - what is not reached
     - test that will reach it
   * - ``cz_home_trk.sv``, the s5 update
     - an AMO or DMA write whose owner is not a live tile, so that the
       request goes on as if the owner had answered without data (7 lines
       and three branches)
     - a home test that kills the owner of a line in M before an AMO and a
       DMA write to it
   * - ``cz_fabric.sv`` ``bridge_at``, ``cz_reach.sv`` ``mesh_nodes``,
       ``cz_dir_ecc_enc.sv`` ``check_masks``
     - constant functions, evaluated only while the design is elaborated
       (21 lines and two branches)
     - none; these are candidates for exclusion with that reason
   * - ``p_hold`` in ``cz_agent.sv``, ``cz_mem.sv`` and ``cz_home_tx.sv``
     - the bodies of property declarations, which Verilator counts as
       blocks (9 lines)
     - none; candidates for exclusion as assertion code
   * - ``cz_home_trk.sv`` ``line_clash``
     - the check that two busy trackers never hold one line, which only a
       failing assertion reaches
     - none; a candidate for exclusion as assertion support logic
   * - ``cz_agent_probe.sv``, the error record of a reply
     - a probe reply that the agent finds unexpected
     - the agent's unexpected-message case, with a probe reply for a
       forward that is no longer pending
   * - ``cz_home.sv`` (``HAS_AMO`` false), ``cz_axi_decerr.sv`` (B held
       while not ready)
     - code of the build without AMOs and DMA, whose tests were not run
     - the ``BUILD=min`` half of ``make coverage``
   * - ``cz_rtr.sv``, the input entry that is not yet due
     - one branch of the entry timing
     - a router test with an entry that waits for its slot
   * - ``cz_cfg_rx.sv`` and ``cz_csr.sv`` ``default`` items
     - defaults of fully decoded cases
     - none; candidates for exclusion as unreachable

The present flow has not finished a run yet. Two runs were started as part
of whole CI runs and stopped before any coverage test ran (see Continuous
integration). So it is not yet known whether each build reaches 90% of
lines and branches or which units fall below it and need tests.
``home_amo_parallel`` passes in Verilator with its seed and ten more (see
Seed sweep).

Seed sweep
----------

Every test line carries one seed, and CI keeps it. To look past those
seeds, ``SEEDS=N`` makes ``make test`` and ``dv/coverage.sh`` run each
selected line N more times, as ``NAME.s1`` to ``NAME.sN`` with the listed
seed plus 1000 times i (``home_amo_parallel.s2`` runs seed 2063). Each run
keeps its own log and result and counts in the tally like any other test.
Without ``SEEDS`` nothing changes. ``SEEDS_FROM=M`` on ``make test`` runs
only ``NAME.sM`` to ``NAME.sN``, without the listed seed, so a sweep can go
on where an earlier one stopped. Note that the simulator and Verilator
draw different random streams from one seed, so a seed that fails in one
of them can pass in the other.

Every testbench draws from the seed, in its directed tests too: input
gaps, ready, network and memory delays, line addresses and payload noise
come from it in all of them, and the operations themselves in the random
tests. We therefore count every test as random.

Stale fill in home_amo_parallel
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The home unit's testbench names each value of a line by a version number.
A store makes the next version, whose pattern holds the version in the
low word, and an AMO or a partial DMA write makes a version whose
contents the testbench records. When data arrives (a fill, a memory
write, a DMA read) the testbench looks it up to find its version and
compares that with the line's last version.

An AMO sequence can bring a line back to contents it had before. With
seed 63 in Verilator, one line took an ADD, an XOR with 5 and an AND with
``0xffff_ffff_ffff_fff0`` on the doubleword at offset 24, whose low four
bits happened to be zero. The AND cleared the bits that the XOR had set,
so version 3 held exactly the contents of version 1. The lookup returned
the first match, version 1, and the fill check reported a stale fill
although home had delivered the right data. The simulator draws another
random stream from seed 63, with other line addresses and data, so the
case did not arise there. It was not a race between testbench processes
and the clock, and the RTL is unchanged.

The lookup now takes data equal to the line's last version as that
version, because the two cannot be told apart. ``home_amo_revisit``
(seed 70) runs four such sequences and reads each line back: an XOR
undone by the same XOR on an uncached line, the three AMOs of the
failing case with a fill between each, a word AMO that leaves zero in the
version word, and an XOR undone while a tile holds the line in M. With
the old lookup the simulator reports a stale fill in all four. The
top-level reference model compares line contents, not version numbers, so
it cannot report this.

Writes at home in iop_many_ids
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``iop_many_ids`` requires 8 line writes at home at once, the number the
interface specification promises for DMA. The port sends a write of an
AWID only after the older write of that AWID has its WriteDone, so 8 at
home need 8 open line writes of distinct AWIDs, each with all of its W
data, among the eight oldest that the port holds.

With seed 2003 the peak was 7. We traced the run on the design as it was
then and counted, in every cycle, the line writes that were allowed at
home together in that sense. There were never more than 7, so the port
had no chance to reach 8, and the RTL is unchanged. Seeds 3 and 1003 had
151 and 124 cycles with 8 allowed, and the port reached 8 within 16
cycles of the start of each such window that lasted 17 cycles or more.
After the later changes to the read side the same seed reaches 8, but
seed 3003 then peaks at 7 with a longest window of 13 cycles, so the floor
had depended on the seed all along.

The testbench now keeps this count itself. In every window where 8
writes are allowed for 56 cycles or more (``+WRITE_WINDOW``), the port
must have 8 at home at some point, or the test fails. The 56 cycles are
eight WritePartials of 6 flits at one flit a cycle, plus 8 cycles through
the port. To make every seed offer such a window, the master sends a
write train halfway through the operations. It waits until every earlier
write has been answered and then sends 4 rounds of whole-line writes on 8
distinct AWIDs, and the home model answers these with a WriteDone latency
between half of ``LAT_MAX`` and ``LAT_MAX``. A test with
``MIN_WRITES_OUT`` fails if no window was seen. In the simulator, seeds 3,
1003, 2003, 3003 and 4003 now see 3 to 6 such windows, the longest lasting
188 to 240 cycles, and the port reaches 8 in each. A copy of the port limited to 7 write
entries, and one that holds back a write while 7 wait for their
WriteDone, both fail ``iop_many_ids`` with seed 2003.

AMO errors from memory in top_amo_axi_err_k2
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cover point ``amo_error_from_memory`` is hit when an AMO ends with
``err`` after a read error was injected on its line while the AMO was
waiting. With seed 1028 and 8 lines, 28 read errors were injected, and 27
of them fell on a line with no AMO waiting or on one that an earlier fill
error had already left unchecked. The reference model no longer follows
the AMOs of an unchecked line, so their errors cannot be counted. One
of them (cycle 5422) fell while an AMO was waiting, but the failed read
was a fill for another tile, whose error left the line unchecked. No AMO
of a checked line met a failed read, so this was a gap in the stimulus and
not a fault.

After the random traffic, the test now sends one AMO from each tile to a
line that no cache holds and has the memory model fail that line's next
read. The AMO must read memory and end with ``err``, and either failure is
reported as an error. Tests without AMOs in their traffic skip this step.
A copy of the home unit that drops the memory error for AMOs fails the
test with seed 1028, in the random traffic and at each of these AMOs.

A Put overtaken by a GetS in top_txn_k2
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top_txn_k2`` drives each transaction on a line of its own and names the
fill it expects. Two of its steps evict a line from its owner and then
load it from another tile, expecting ``FILL_E`` because the Put has
emptied the entry. An eviction ends for the L2 when the port takes the
last beat of the PutE or PutM, and the L2 port has no acknowledgement of
the Put. The next load can therefore reach home before the Put does.

With seed 3002 in both builds, tile 1 had line ``0x19614a05bb8`` in M and
its PutM was taken at cycle 1497. Tile 0's GetS reached home first, home
forwarded it to tile 1, and tile 1's agent answered from its writeback
buffer with a PROBE_SHARE on the L2, which no longer held the line (cycle
1525). Tile 0 got ``FILL_S`` at cycle 1550. This is the race "PutE or PutM
crossing FwdGetS" of the protocol specification, and the answer was
right, so the testbench was at fault and the RTL is unchanged.

Both steps now wait until the fabric is idle after the eviction, as the
copy-back step of the same test already did. Seed 3002 passes in the
simulator after the change and stays in the suite as
``top_txn_k2_seed3002``.

Probe responses reordered in top_random_bp_k2
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top_random_bp_k2`` requires the cover point ``probe_response_reordered``.
The L2 model could reorder only when two probe responses waited at once,
and then it picked the response to send at random among all of them, so
a chance reordered with probability 1/2 times 1/2 when two waited. With
seeds 2013 and 5013 in the full build and 4013 in the build without
options the point was not hit, and every other check passed. We counted
the chances with seed 2013. Two responses waited at one L2 five times in
the whole test, and none of them was reordered. Seed 1013, which passed,
had 12 such chances and three reorders. So the stimulus missed the point,
and nothing points at the agent or the home.

The L2 model now reorders at the first chance in a test and at the asked
rate (50% with ``+bp_all``) after that, and a reorder always sends a
response other than the oldest. Seeds 2013 and 5013 then pass with four
reorders each, and the three seeds stay in the suite as
``top_random_bp_k2_seed2013``, ``top_random_bp_k2_seed5013`` (full build)
and ``top_random_bp_k2_seed4013`` (build without options). A seed that
never has two responses waiting at one L2 would still miss the point.

Read interleaving in top_random_bp_k2
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top_random_bp_k2`` also requires ``axi_read_interleaved``, which the
memory model hits when it sends a beat of another read while a burst is
half sent. It picked the next read at random among those ready, so two
reads had to be ready in the middle of a burst, and then it switched with
probability 1/2. The six lines of the test spread over the four bridges,
which seldom have more than one read out, so this chance is rare. After the change to the probe responses had moved the random
streams, seeds 2013 and 4013 of the build without options missed the
point, with every other check passing. Seed 2013 had three chances in the
whole test and switched at none. The bridges had two reads out at once,
so they did not hold reads back, and this was another gap in the stimulus.

The memory model now interleaves at its first chance in each test, and
then at random as before. Seeds 2013 and 4013 of the build without options
then pass, with 3 and 19 interleaves, and seed 2013 stays in the
suite as ``top_random_bp_k2_seed2013`` of that build, beside
``top_random_bp_k2_seed4013``. Here too a seed without a single chance
would miss the point.

Page bursts in top_dma_bursts_k2
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top_dma_bursts_k2`` requires a read and a write of 256 beats
(``dma_read_len256`` and ``dma_write_len256``). Besides its random bursts
the test sends a whole page every 64 operations, seven in all with
``+ops=400``, each a read or a write at random. To keep the golden memory
in AXI order, the test sends a write whose lines meet pending writes of two
AWIDs as a read instead, and a page write meets such writes most of the
time. With seed 1030 all seven page bursts went out as reads, so the write
point was missed, while every data and response check passed. That was a
gap in the stimulus.

The first page burst is now a write, sent after one random burst when no
other write can be pending, and the second is a read. The rest are still
drawn. Seed 1030 then passes with three writes and four reads of 256
beats, and it stays in the suite as ``top_dma_bursts_k2_seed1030``.

Runs
~~~~

Each batch below ran at nice 10 beside other jobs, with a load average
between 25 and 70 on eight cores, so the wall times are far above what an
idle machine needs. Every seed of a batch is the listed one plus 1000
times i. Where the further seeds are given as a count N, i runs from 1 to
N and the listed seed ran as well. Where they are given as a range, i runs
over the range and the listed seed did not run (``SEEDS_FROM``). The
simulator batches are ``make test`` with ``SEEDS``, and the Verilator
batches are ``dv/coverage.sh`` with ``SEEDS`` and ``COVERAGE_OUT``.

.. list-table::
   :header-rows: 1
   :widths: 34 8 12 10 10 14 12

   * - tests
     - build
     - simulator
     - further seeds
     - runs
     - outcome
     - wall time
   * - every home test (32)
     - full
     - the simulator
     - 20
     - 672
     - all passed
     - 30 min
   * - every home test (18)
     - min
     - the simulator
     - 20
     - 378
     - all passed
     - 21 min
   * - every agent, AMO unit, register block, I/O port, memory bridge, NI,
       2 by 2 mesh, router and reachability test (85)
     - full
     - the simulator
     - 5
     - 510
     - 509 passed, ``iop_many_ids`` with seed 2003 failed
     - 17 min
   * - the same units (59)
     - min
     - the simulator
     - 5
     - 354
     - all passed
     - 9 min
   * - home_txn, home_races, home_buffers, home_latency, home_rate,
       home_ecc, home_dbe, home_reset, home_stray, home_random,
       home_random_dead, home_random_bp
     - full
     - Verilator
     - 10
     - 132
     - all passed
     - 51 min
   * - home_amo, home_amo_err, home_amo_parallel, home_amo_same_line,
       home_amo_revisit, home_dma_read, home_dma_write,
       home_dma_amo_buffers, home_dbe_dma, home_owner_ack, home_random_amo
     - full
     - Verilator
     - 10
     - 121
     - all passed
     - 17 min
   * - top_amo_ops_k2, top_amo_random_bp_k2, top_amo_axi_err_k2,
       top_amo_reset_k2, top_amo_single_k2
     - full
     - the simulator
     - 2
     - 15
     - 14 passed, top_amo_axi_err_k2 with seed 1028 failed
     - 10 min
   * - home_victims, home_trackers, home_random_small, home_random_hot,
       home_random_amo_small
     - full
     - Verilator
     - 10
     - 55
     - all passed
     - 21 min
   * - iop_many_ids and iop_many_ids_seed2003, after the change
     - full
     - the simulator
     - 2
     - 6
     - all passed
     - under 1 min
   * - top_amo_axi_err_k2, top_amo_axi_err_k2_seed1028 and top_axi_err_k2,
       after the change
     - full
     - the simulator
     - 2
     - 9
     - all passed
     - 2 min
   * - top_axi_err_k2, after the change
     - min
     - the simulator
     - 0
     - 1
     - passed
     - under 1 min
   * - iop_many_ids, iop_many_ids_seed2003, top_amo_axi_err_k2 and
       top_amo_axi_err_k2_seed1028, after the change
     - full
     - Verilator
     - 2
     - 12
     - all passed
     - 10 min
   * - every top-level test at K = 2 and K = 3 (``tb_top``, ``tb_top_k3``,
       ``tb_top_k2_d64``, ``tb_top_k3_d64``), 40 lines, without the lines
       that pin a seed
     - full
     - the simulator
     - 1 to 5
     - 200
     - 197 passed, ``top_random_bp_k2`` with seeds 2013 and 5013 and
       ``top_dma_bursts_k2`` with seed 1030 failed
     - 130 min
   * - the same, 24 lines
     - min
     - the simulator
     - 1 to 5
     - 120
     - 119 passed, ``top_random_bp_k2`` with seed 4013 failed
     - 90 min
   * - top_txn_k2, top_random_bp_k2 and top_dma_bursts_k2 with the lines
       that pin their failing seeds, after the changes to top_txn_k2, the
       probe responses and the page bursts
     - full and min
     - Verilator
     - 3
     - 44
     - all passed
     - 54 min
   * - the agent, AMO unit, register block, I/O port, memory bridge, NI,
       2 by 2 mesh, router and reachability tests as above, 91 lines
       (``iop_many_ids_seed2003`` left out)
     - full
     - the simulator
     - 6 to 10
     - 455
     - all passed
     - 9 min
   * - agent_err_same_cycle, iop_wrap_read_2, iop_wrap_read_4,
       iop_wrap_read_8, iop_wrap_read_16 and iop_wrap_read_mixed, added
       after the batch with 5 seeds
     - full
     - the simulator
     - 1 to 5
     - 30
     - all passed
     - 1 min
   * - the same 91 lines as for seeds 6 to 10
     - full
     - the simulator
     - 11 to 20
     - 910
     - all passed
     - 17 min
   * - the lines that pin a failing seed of top_txn_k2, top_random_bp_k2
       and top_dma_bursts_k2, after the last change
     - full and min
     - the simulator
     - 0
     - 7
     - all passed
     - 5 min
   * - every top-level line at K = 2 and K = 3, pinned seeds included,
       after the last change
     - full
     - the simulator
     - 0
     - 45
     - all passed
     - 19 min
   * - the same, 27 lines
     - min
     - the simulator
     - 0
     - 27
     - all passed
     - 13 min
   * - top_txn_k2, top_random_bp_k2 and top_dma_bursts_k2 (the last is
       full only, so two lines), after the last change
     - min
     - the simulator
     - 1 to 5
     - 10
     - all passed
     - 3 min

The batches were run with these commands, each with ``nice -n 10`` in
front and with ``OUT=`` or ``COVERAGE_OUT=`` set to a folder of its own so
that one batch does not clear another's results. The first Verilator
batch was stopped during home_random_coarse, the first test it had not
finished, and the AMO and DMA tests were run as a batch of their own. The
last one was stopped when its full build was done, before it built the
model of the build without options.

.. code-block:: sh

   make test BUILD=full TESTS='^home_' SEEDS=20 JOBS=2
   make test BUILD=min TESTS='^home_' SEEDS=20 JOBS=2
   make test BUILD=full TESTS='^(agent_|amo_|csr_|iop_|mem_|ni_|mesh2_|rtr_|reach_fv)' SEEDS=5 JOBS=2
   make test BUILD=min TESTS='^(agent_|amo_|csr_|iop_|mem_|ni_|mesh2_|rtr_|reach_fv)' SEEDS=5 JOBS=2
   COVERAGE_OUT=build/sweep_verilator SEEDS=10 JOBS=1 dv/coverage.sh '^home_'
   COVERAGE_OUT=build/sweep_verilator_amo SEEDS=10 JOBS=1 \
       dv/coverage.sh '^home_(amo[a-z_]*|dma[a-z_]*|dbe_dma|owner_ack|random_amo) '
   make test BUILD=full TESTS='^top_amo_[a-z_]*_k2 ' SEEDS=2 JOBS=2
   COVERAGE_OUT=build/sweep_verilator_small SEEDS=10 JOBS=1 \
       dv/coverage.sh '^home_[a-z_]+ +[a-z]+ +tb_home_small '

The runs after the two changes below used the test runner directly, with
``TEST_OUT`` set to a folder of their own, which is what ``make test``
does for each build.

.. code-block:: sh

   TESTS='^iop_many_ids' SEEDS=2 JOBS=1 dv/run_tests.sh
   TESTS='top_amo_axi_err_k2_seed1028|top_axi_err_k2' SEEDS=2 JOBS=2 dv/run_tests.sh
   TESTS='^top_amo_axi_err_k2 ' SEEDS=2 JOBS=2 dv/run_tests.sh
   BUILD=min SIM_DEFINES='+define+CZ_NO_AMO +define+CZ_NO_IOP +define+CZ_NO_FT' \
       TESTS='^top_axi_err_k2 ' JOBS=1 dv/run_tests.sh
   COVERAGE_OUT=build/cov_seeds SEEDS=2 JOBS=2 \
       dv/coverage.sh '^(iop_many_ids|top_amo_axi_err_k2)'

``iop_many_ids`` with seed 2003 and ``top_amo_axi_err_k2`` with seed 1028
failed in these batches. Both were gaps in the testbench's stimulus, and
the two sections above give the cause and the change. Each seed stays in
the suite as a test of its own (``iop_many_ids_seed2003`` and
``top_amo_axi_err_k2_seed1028``).

In two runs of home_random_coarse in the build without options (seeds 3051
and 4051) the simulator noted an internal fault of its own and started the
run again, which took 267 and 234 s against 8 to 20 s for the same test in
the full build. Both passed.

The top-level batches at K = 2 and K = 3 were run as below. A first start
with the listed seeds was stopped after ``top_smoke_k2``, ``top_txn_k2``
and part of ``top_races_k2`` to leave the listed seeds out, so
``top_smoke_k2`` counts from it. There ``top_txn_k2`` failed with seed 3002
in both builds, and the change described above was made before the
second start, which ran ``top_txn_k2`` again. The changes to the probe
responses and the page bursts were made while the full build's batch ran,
so the tests it started after each change ran with it.

.. code-block:: sh

   make test BUILD=full OUT=build/sweep/top_full SEEDS=5 SEEDS_FROM=1 JOBS=2 \
       TESTS='^top_([^s]|s[^m])[^ ]*_k[23] +[^ ]+ +tb_top(_k3|_k2_d64|_k3_d64)? '
   make test BUILD=min OUT=build/sweep/top_min SEEDS=5 SEEDS_FROM=1 JOBS=1 \
       TESTS='^top_([^s]|s[^m])[^ ]*_k[23] +[^ ]+ +tb_top(_k3|_k2_d64|_k3_d64)? '

The unit and pinned-seed batches after the top-level ones used the same
runner, each with ``OUT=build/sweep/NAME`` of its own.

.. code-block:: sh

   U='^(agent_|amo_|csr_|iop_|mem_|ni_|mesh2_|rtr_|reach_fv)([^ _]|_[^ s]|_s[^ e])* '
   make test BUILD=full TESTS="$U" SEEDS=10 SEEDS_FROM=6 JOBS=2
   make test BUILD=full TESTS="$U" SEEDS=20 SEEDS_FROM=11 JOBS=2
   make test BUILD=full TESTS='^(agent_err_same_cycle|iop_wrap_read_[0-9a-z]+) ' \
       SEEDS=5 SEEDS_FROM=1 JOBS=2
   make test BUILD=full TESTS='^top_(txn_k2|random_bp_k2|dma_bursts_k2)_seed[0-9]+ ' JOBS=1
   make test BUILD=min TESTS='^top_(txn_k2|random_bp_k2|dma_bursts_k2)_seed[0-9]+ ' JOBS=1
   make test BUILD=min TESTS='^top_(txn_k2|random_bp_k2|dma_bursts_k2) ' \
       SEEDS=5 SEEDS_FROM=1 JOBS=1
   T='^top_[^ ]*_k[23](_seed[0-9]+)? +[^ ]+ +tb_top(_k3|_k2_d64|_k3_d64)? '
   make test BUILD=full TESTS="$T" JOBS=2
   make test BUILD=min TESTS="$T" JOBS=1
   COVERAGE_OUT=build/sweep/vl_fixed COVER_POINTS=0 SEEDS=3 JOBS=1 \
       dv/coverage.sh '^top_(txn_k2|random_bp_k2|dma_bursts_k2)[ _]'

The first pattern leaves out ``iop_many_ids_seed2003``, whose further seeds
would repeat those of ``iop_many_ids``. The Verilator batch exits with a
failure because its few tests reach less than 90% of the lines and
branches of the build without options, which is not a result of the sweep.

The changes to the L2 and memory models alter the random stream of every
top-level test. The seeds 1 to 5 of the K = 2 and K = 3 tests ran before
the last change, so after it we ran the listed seed of every such line
once more in both builds (the last two ``make test`` lines above), and
seeds 1 to 5 of the three tests that had failed again in the build
without options. In the full build only their pinned seeds ran again. The
Verilator batch ran before the change to read interleaving.

Not swept, for want of machine time:

* in the simulator, seeds 6 to 20 of the top-level tests at K = 2 and
  K = 3 in both builds, seeds 6 to 20 of the unit tests of the build
  without options (they have seeds 1 to 5, and ``agent_err_same_cycle``
  has none), and every 7 by 7 and 8 by 8 test (``ft_*``, ``mesh8_*``,
  ``top_*_k7``, ``top_*_k8``), none of which ran with the last changes to
  the top-level testbench;
* in Verilator, every unit other than home, the top-level tests other than
  the three above, the home tests of the build without options, and
  home_victim_b2b, home_random_full, home_random_coarse and
  home_random_amo_bp. The 7 by 7 and 8 by 8 tests do not run in Verilator
  at all (``dv/coverage_skip.list``).

Targets
-------

===============================================  ==============================================================
target                                           how it is measured
===============================================  ==============================================================
directory hit, first message within 8 cycles     inside the home slice, from the head flit at the home router's
                                                 ejection register, in the home unit's testbench. At the top
                                                 only the L2 and memory ports are seen, so top_latency_k2
                                                 reports the cycles from a GetS handshake to the memory read
                                                 it causes, with home, bridge and requester in one tile, for a
                                                 directory miss and for a hit on S. That figure holds the
                                                 8-cycle budget plus the agent, the network interface and the
                                                 local router in both directions and the bridge. It is reported,
                                                 not checked against a number, because the specification gives
                                                 none at the ports.
zero-load hop latency, 3 cycles (2 single-flit)  mesh8_latency and rtr_*_latency (make test)
0.30 flits per node per cycle                    mesh8_throughput (make test), 8 by 8 response network under
                                                 uniform random single-flit traffic
7 by 7 fault set                                 ft_paper_k7 and ft_paper_bp_k7 (make test): delivery in the
                                                 Manhattan distance with the reference fault set.
                                                 top_paths_k7 (make test) compares the hardware's unreachable
                                                 report after a wave with the path count. top_chain_hops_k7
                                                 (make test) runs coherent traffic on the fault set and checks
                                                 every packet's hops against its Manhattan distance.
router flip-flops, at most 14,000 per tile       make syn-routers
coverage, 90% of lines and branches              make coverage (see Coverage above)
===============================================  ==============================================================

Formal proofs
-------------

``make formal`` runs the default tasks of every SymbiYosys job under
``formal/``, three at a time (``FORMAL_PROCS``), and fails unless every one
of them ends with a PASS status, so a failure, an undecided induction, a
time-out or a crash all fail it. Jobs whose file name ends in ``_long`` and
tasks outside a job's default set run only on request
(``FORMAL_LONG=1``, or ``sby -f JOB.sby TASK`` in the job's folder). The
jobs read the RTL with the SystemVerilog front end of Yosys, which takes no
implication, so each job has an environment module that computes its
properties as signals and a top that asserts each one as an expression.
The same properties are written as concurrent assertions in the checkers
``dv/sva/cz_rtr_sva.sv`` and ``dv/sva/cz_home_sva.sv``, which are bound
into every ``cz_rtr`` and ``cz_home`` of the router, mesh, home and
top-level testbenches and run in every one of their tests.

Router
~~~~~~

``formal/rtr/rtr_prop.sby`` puts one router at the centre of a 3 by 3 mesh,
the smallest mesh in which all five ports lead somewhere, once as the
request router (2 VCs) and once as the response router (4 VCs, class F on
VCs 0 and 1, class R on VCs 2 and 3). Flits on the five inputs and credits
from the five downstream buffers are free inputs held only to the link
protocol: a flit needs a credit, packets on a VC do not interleave, a head
names a node of the mesh and leaves the route field clear, and a credit
returns only a flit that the downstream buffer holds. The usable-port
table and the neighbours' potentially-faulty bits are free in every cycle.
Two flits carry marker bits in their payload, which the router never reads:
flit A, chosen freely, and B, the next flit on A's input VC.

The environment holds every payload bit at zero except the ones the router
reads (destination, ``ybit`` and route field) and the two marker bits. The
router only carries the other bits from its input buffer to its output
register, so their values cannot reach its control, and dropping them cuts
a buffer slot from 130 to 15 bits. The contents of the payload beyond these
fields are checked in simulation, where ``cz_rtr_sva`` compares every flit
that leaves with the one that entered.

=========================  =====================================================
property                   statement
=========================  =====================================================
credits never overflow     no credit arrives for a full output credit counter
no buffer overflow         no flit is written into a full input VC
productive hop             every head leaves on a port that brings it closer
Y hop VC                   a head on the north or south port uses the VC of its
                           ``ybit``
no interleaving            heads and bodies alternate correctly on every output
                           VC
A leaves once              A leaves at most once, with its head and tail bits,
                           destination and class
B after A                  B leaves at most once and never before A
held in order              A and B stay in their input VC at the position
                           counted, B right behind A
read is sent               A and B appear on an output link exactly in the cycle
                           after they are read
packet order               when A and B belong to one packet, B leaves on A's
                           output VC with no flit between them
grant bound                a ready input VC is granted within the bound of the
                           router document (10 and 40 cycles on the request
                           router, 20 and 80 on the response router)
=========================  =====================================================

Together, "A leaves once", "held in order" and "read is sent" say that a
flit that enters is neither lost nor duplicated, and the grant bound says
that it leaves.

The first ten properties are proved for all time by induction of depth 1
(tasks ``req_ind`` and ``rsp_ind``, smtbmc with Bitwuzla). The properties
alone are not inductive, because a free starting state can hold flits,
credits and markers that reset never leads to. The proof therefore asserts
a set of invariants beside them, and proves them too:

=========================  =====================================================
invariant                  statement
=========================  =====================================================
input credit loop          for every input VC, the sender's credits, the flits
                           buffered and a credit on its way back add up to 3
output credit loop         for every output VC, the router's credits, the
                           downstream fill and a flit in the link register add
                           up to 3
packet structure           in every input VC a tail is followed by a head and
                           any other flit by a body, the sender's packet state
                           matches the newest flit, an empty VC is active
                           exactly while its sender is inside a packet, and an
                           idle VC has a head at its front
routes                     both ports named by a buffered head are in range and
                           productive
held VCs                   an active input VC holds its output VC, which is open
                           downstream exactly once its head has left, and a
                           head still waiting in an active VC has a productive
                           port and the VC of its ``ybit``
holders                    every held output VC has exactly one holder, no VC
                           is open downstream without being held, and the
                           pointers of the five-way arbiters are below 5
markers                    A and B are at the positions counted and in no
                           other slot, and A's stored head, tail and
                           destination match the flit
tracking                   the flags of A and B are consistent, and while B is
                           still to come after a non-tail A, A's input VC keeps
                           A's output VC and only B can be sent on it
=========================  =====================================================

The invariants read the environment's own counters and the router's
internal registers, so they exist only in the proof. The properties are
immediate assertions, which makes each step of the induction check its
own state, and they are checked in reset cycles as well, so that a reset
inside the induction window does not remove a step's hypothesis. A planted
fault in a copy of the router (a Y hop allowed on either VC) made the
induction of ``req_ind`` end undecided on the invariant, which ``make
formal`` counts as a failure.

The grant bound has no such invariants yet. Its tasks (``req_grant`` and
``rsp_grant``, PDR) stay outside the default set, and a bounded check cannot
replace them within the time budget: a violation needs a VC to wait 10 to
80 cycles after the buffers have filled, and the bounded checks of the
safety properties stopped at depth 6 to 7. ``cz_rtr_sva`` checks the bound
in every router, mesh and top-level test.

``formal/rtr/rtr_mesh8_long.sby`` is the older PDR proof of the first two
properties on the request router at node 27 of an 8 by 8 mesh, kept as a
long run.

Home
~~~~

``formal/home/home.sby`` runs one home slice with two tiles (nodes 0 and 1
of a 2 by 2 mesh) and two lines that share set 0 of a 4-set directory, the
smallest the directory allows. The tracker and line buffer counts are
package constants, so the proof keeps all 32 trackers and 8 buffers. The
tiles send only the requests that their line state allows (GetS and GetM
from I, Upgrade from S, PutE and PutM from E or M, one at a time per tile
and line, silent eviction from S, and AMOs from any state), and each
response answers a message that the home sent, from the node that was
asked, in any order and after any delay. An Unblock follows as many Invs as
the requester was promised. The live mask is a free constant with both
tiles live, and the stream ready inputs are free.

=========================  =====================================================
property                   statement
=========================  =====================================================
single writer              E or M is granted (by MemRead, Grant, Data or
                           FwdGetM) to a tile only while no other tile holds
                           it. A forward, Inv or Recall to the holder, or its
                           Put, ends its permission.
acknowledgement count      the Invs sent for a line never exceed the count
                           promised in its MemRead or Grant, they are equal at
                           the requester's Unblock, and every Inv belongs to a
                           GetM or Upgrade in progress
live targets               forwards, Invs and Recalls go to live tiles and never
                           to the requester
no error                   the home logs no unexpected message
=========================  =====================================================

With two tiles and four sharer pointers an entry never turns coarse. The
home therefore has a parameter ``SHARER_PTRS``, the pointers in use before
an entry turns coarse, which is ``DIR_PTRS`` (4) in the shipped design and
1 in the proof's ``cover`` task. With one pointer, a GetS to an owned line
makes the entry coarse instead of S2, so tile 1's GetS after tile 0's makes
group 0 coarse, and tile 0's Upgrade then invalidates it. Nodes 2 and 3 of
group 0 are outside the 2 by 2 mesh, and the live mask is free for them.
The task covers four events, and passes only when all of them are reached:

========================  =====================================================
cover                     event
========================  =====================================================
``c_owner_moves``         a FwdGetM hands a write permission to the other tile
``c_inv_sent``            an Inv leaves the home
``c_acks_settled``        a requester that was promised one acknowledgement
                          sends its Unblock
``c_coarse_dead``         a coarse entry whose group has a dead node is
                          invalidated
========================  =====================================================

The home unit's tests home_random_dead and home_random_coarse reach the
same cases in simulation, where ``cz_home_sva`` checks the counts.

Reachability wave
~~~~~~~~~~~~~~~~~

``formal/reach/reach.sby`` is described in "Reachability wave", section
Proof. Both of its tasks are in the default set.

Results
~~~~~~~

The figures below are from one ``make formal`` run (3 tasks at a time) on
this session's machine while other jobs kept it at a load average of 40 to
60 on eight cores, so the wall times are several times what a quiet
machine needs. The processor time of each task, summed over its processes,
is the closer guide to a quiet machine. The whole run took 996 s of wall time and 631 s of processor time, most of
it in the home task, whose elaboration alone took over ten minutes of wall
time.

.. list-table::
   :header-rows: 1
   :widths: 24 30 22 24

   * - job and task
     - properties
     - engine and result
     - wall time (processor time)
   * - ``rtr_prop.sby`` req_ind
     - the ten safety properties and the invariants, request router
     - smtbmc with Bitwuzla, induction of depth 1, proved
     - 324 s (62 s)
   * - ``rtr_prop.sby`` rsp_ind
     - the same, response router
     - smtbmc with Bitwuzla, induction of depth 1, proved
     - 574 s (166 s)
   * - ``home.sby`` bmc
     - single writer, acknowledgement count, live targets, no error
     - abc bmc3, depth 12 reached
     - 991 s (344 s)
   * - ``reach.sby`` prove
     - the reachability wave against path existence
     - smtbmc with Yices, induction of depth 8, proved
     - 238 s (39 s)
   * - ``reach.sby`` cover
     - a finished wave
     - smtbmc with Yices, reached
     - 159 s (20 s)

These tasks are outside the default set:

.. list-table::
   :header-rows: 1
   :widths: 24 30 22 24

   * - job and task
     - properties
     - engine and result
     - wall time (processor time)
   * - ``rtr_prop.sby`` req_grant
     - grant bound, request router
     - abc pdr, undecided at frame 8, stopped
     - 26 min (5 min)
   * - ``rtr_prop.sby`` rsp_grant
     - grant bound, response router
     - abc pdr, undecided in an earlier run, stopped
     - 79 min
   * - ``rtr_mesh8_long.sby``
     - credits never overflow, no buffer overflow, node 27 of 8 by 8
     - abc pdr, proved in an earlier run
     - 41 min (6 min)
   * - ``home.sby`` bmc, depth raised to 20
     - single writer, acknowledgement count, live targets, no error
     - abc bmc3, no failure to depth 14, stopped in depth 15
     - 19 min
   * - ``home.sby`` cover
     - the four covers, one sharer pointer
     - smtbmc with Bitwuzla, no cover reached by step 11, stopped
     - 9 min

The home bmc task is the only bounded task of the default set, and its
depth does not cover the sequences that its properties need. In the
earliest failing trace of an earlier harness the first forward of a line
left at cycle 17, so 12 cycles hold the first transaction of each line and
its Puts, but no forward and no Inv, and the acknowledgement count is
checked only where it is zero. An Inv needs three transactions on one line
(a miss, a GetS that shares the line or turns the entry coarse, then a GetM
or Upgrade), which lies well beyond cycle 17. The cover task aims there
with one sharer pointer. It is the check that must pass before the home
proof can claim the coarse and dead-tile cases, and until it does those
cases are covered only in simulation, by home_random_dead and
home_random_coarse. Both cover engines were stopped far short of it: Yices
at step 13 after 7 minutes of solving and Bitwuzla at step 11 after 3.5
minutes, with every step slower than the one before.

The checkers ran in the simulator with ``make test TESTS='rtr|home'
JOBS=2`` (49 tests, all passed, 174 s of wall time), after the home gained
its pointer parameter.

Netlist simulation
------------------

The netlist test runs the synthesized 2 by 2 mesh under the top-level
testbench. The netlist is the one that ``make syn-mesh2`` writes for the
layout: ``cz_fabric`` with K = 2 and 64 directory sets per slice, flat, at
ASAP7's slow corner. It is simulated with the PDK's Verilog models of the
standard cells (the RVT files in
``$FLOW_HOME/platforms/asap7/verilog/stdcell``) with their specify blocks
turned off, so the run has no delays, and with the project's own models of
the RAM macros in ``rtl/ram``.

``tb_top_gl`` instantiates ``tb_top`` as it stands, so the L2, memory, DMA
and APB models, the reference model and the test sequence are those of the
RTL tests. Synthesis keeps the top's port names but flattens every
unpacked array and struct into one vector, with element 0 in the high bits.
For example ``i_l2_req`` becomes ``[739:0]``, with tile 0's request in bits
739 down to 555. We map the vectors back by hand in ``dv/top/cz_fabric_gl.sv``,
a module named ``cz_fabric`` with the RTL's ports that instantiates the
netlist. The netlist's own top is renamed ``cz_fabric_netlist`` when the
test is built, so the file that is simulated is the file that goes to
layout. The wrapper stops the elaboration for any size other than K = 2
and 64 sets. ``tb_top`` leaves out the die monitor's text in this build
(``CZ_NETLIST``), because it names RTL signals that the netlist does not
have.

Starting from X
~~~~~~~~~~~~~~~

Every flip-flop of the cell models and every word of the RAM models starts
at X, and the run does not use the simulator's random two-state start.
``tb_top_gl`` checks the signals below at every rising edge from the first
one after reset is released to the end of the test, and reports the first
X or Z of each signal as an error. Before the first edge it counts how many
of them are X and fails if none is, so a run that did not really start from
X cannot pass.

==================  ===================================================================  =====
group               signals                                                              count
==================  ===================================================================  =====
L2 ports            ``o_l2_req_ready``, ``o_l2_fill_valid``, ``o_l2_probe_valid`` and    16
                    ``o_l2_presp_ready`` of every tile
memory masters      ``o_mem_aw_valid``, ``o_mem_w_valid``, ``o_mem_b_ready``,            20
                    ``o_mem_ar_valid`` and ``o_mem_r_ready`` of every bridge
DMA slave           ``o_dma_aw_ready``, ``o_dma_w_ready``, ``o_dma_b_valid``,            5
                    ``o_dma_ar_ready`` and ``o_dma_r_valid``
APB                 ``o_apb_pready``, ``o_apb_pslverr`` and ``o_irq``                    3
links               valid of every router output and NI transmitter, credit valid and    100
                    VC of every router input and NI receiver
==================  ===================================================================  =====

The flat netlist names no nets, but its flip-flops keep the names of the
RTL registers, so the links are read at the output pins of their
flip-flops (for example
``g_row[0].g_col[0].u_tile.u_req_rtr.g_output[2].u_output.link_valid_r``).
The run script takes the list from the netlist each time the test is
built, so it follows a new netlist, and it stops when either router of a
tile gives no link valid or no credit, as it would after a change of names
in synthesis. Outputs toward the edge of the mesh
were removed by synthesis and are not in the list. The pin is the
flip-flop's inverted output, which has no bearing on an X.

Traffic
~~~~~~~

The sequence is that of top_mix_bp_k2 with seed 36: 400 random loads,
stores, evictions and AMOs (10%) per tile on 6 lines, and random DMA read
and write bursts on the same lines, with backpressure and gaps on every
port. The test must hit the cover points req_L2_GETS, req_L2_GETM,
req_L2_AMO, amo_result, dma_read_incr, dma_write_incr and
dma_write_applied. Its checks are those of every top-level test, down to
the final flush, the tracker-leak check and the comparison of memory with
the golden memory.

Results
~~~~~~~

The figures below were taken with ``make gls SYN_THREADS=2`` on a machine
shared with other jobs (a load average near 50 on eight cores), so the
times are wall times and above what an idle machine needs.

===========================  ===================================================================
item                         result
===========================  ===================================================================
netlist                      894,679 cells, 172,081 flip-flops, 40 ``fakeram7_256x256``,
                             8 ``fakeregfile_128x64`` and 8 ``fakeregfile_64x64``
test                         passed with no error in 14,025 cycles, every cover point hit
X check                      all 144 signals X before the first edge, none X or Z in the
                             14,014 cycles after reset
time, netlist present        223 s (compile and simulation), 2.0 GB of memory
time, with synthesis         605 s, of which synthesis took about 6.5 minutes on 2 threads
===========================  ===================================================================

No control signal stayed X, so no register was found that lacks a reset.
The RTL run of the same sequence and seed (``tb_top_k2_d64``) ended in the
same cycle with the same count on each of its 80 cover points. The netlist
has not been checked for equivalence with the RTL.

The sequence of top_dma_reset_k2 (seed 35, three resets in DMA and L2
traffic) was also run once on the netlist, through the same run script with
that test's plusargs in place of ``make gls``'s. It passed in 10,959 cycles
(186 s), with no control signal X or Z after the first reset or after any
of the three later ones.

We checked once that the X check catches a register without a reset. In a
copy of the netlist, the flip-flop of one link valid (tile 0, request
router, output 2) was made to load its own output, so that reset could not
clear it. With the smoke test the check reported that link valid as X in
the first cycle after reset and the X reaching tile 1's router 46 cycles
later, and the test failed. The copy was made by hand under ``build/`` and
the fault is in no file of the project.

Running it
~~~~~~~~~~

``make gls`` synthesizes the netlist first when it is missing or older than
an RTL file, the file list or the constraints, and then runs the test. It
fails on a missing netlist, a compile error, an X on a control signal, a
failed check or cover point, and a log without both ``TEST PASSED`` and
``X CHECK PASSED``. It is a release step beside the layout and not part of
``make ci``. The tools that run it are listed in ``tools/README.rst``.

The testbench code of this build elaborates in Verilator (lint only, with
the netlist replaced by its ports and the probed nets). The netlist itself
has not been run in Verilator, which has no X and would make the X check
empty.

Continuous integration
----------------------

CI (``make ci``, which ``.ci/run`` calls) runs these checks and ends with
one line, ``N passed, N failed``, in which every check counts:

=======================  ==============================================================
check                    counted as
=======================  ==============================================================
``make test``            one per test, for each build
``make mutants``         one per mutant row
``make lint``            one per build
``make elab``            one per build
``make formal``          one, failed by any task that fails or ends undecided, or by
                         proofs still running after 25 minutes
=======================  ==============================================================

The longest jobs start first. The proofs start in the background, then the
lints and structural checks of both builds one after the other, while the
tests of both builds share the remaining cores with the 8 by 8 and 7 by 7
tests first. The mutants run once the tests are done. On 8 cores the
script gives six cores to the tests and one proof job at a time to
``make formal``.

``make coverage`` and the cover-point check (``dv/cover_points.sh``) are
written to run in CI, and each fails as the Coverage section says, but
they are left out of ``make ci`` for now. No whole coverage run of both
builds has finished. In a CI run with coverage beside the tests, on 8
cores, the top-level Verilator models took about 12 minutes each to build
and a Verilator test takes about 30 s, so with 35 models and about 270
tests a CI run would take well over an hour by our estimate, against the
half hour CI aims at. That run was stopped once the proofs, the lints, the
structural checks and the minimal build's tests had passed, with 132 of
the full build's tests passed and no coverage test run.

Lint
~~~~

``make lint`` runs Verilator ``-Wall`` in four parts at K = 8 and then slang
on the flat 8 by 8 fabric. Each kind of tile is linted as its own top:
plain, memory bridge and I/O, with ``IS_BRIDGE`` and ``IS_IO`` set as the
fabric sets them. Because the node number is an input strap, every module
below the fabric appears in one of these three tiles with exactly the
parameters the fabric gives it, so every line of the tile is linted once
with the shipped parameters. The fourth part is ``cz_fabric`` at K = 8 with
a stub in place of ``cz_tile``. ``dv/lint.sh`` writes the stub from the
tile's own port list with every output tied to zero, so the fabric, the
register block and the links between tiles are linted against the real
ports. The stub's inputs and the packages' constants are read only inside
the tiles, so the fabric part waives the unused warnings for them
(``dv/lint_fabric.vlt``), and the tile parts still report them.

On the RTL as it stands the split lint reports no warning in either build.
To check that it loses nothing against the flat lint (Verilator ``-Wall``
on ``cz_fabric`` at K = 8, as ``make lint`` ran before), we planted three faults in a scratch copy of the RTL: an undriven,
unread signal in the router, a truncating assignment to an unread signal in
the I/O port and the same in the fabric. The flat lint printed five
warnings for them. It was stopped after 16 minutes on a shared machine
without printing more, so its run is not complete. The split lint reported
the same five: the router's in all three tile parts, the I/O port's in the
I/O tile and the fabric's in the fabric part. Note that Verilator does not
report an unused signal whose name contains ``unused``, so a planted signal
must be named otherwise.

Each part takes about 11 s of processor time and 150 MB, and slang takes a
few seconds. The flat Verilator lint took about seven minutes and 6.5 GB
for each build.

Measured time
~~~~~~~~~~~~~

The last whole run of ``bash .ci/run`` on a clean clone (8 cores, nothing
else running, an empty ``HOME``) took 15 minutes and 6 seconds and ended
with 339 passed and 0 failed: 188 tests of the full build and 110 of the
minimal build, 36 mutant rows, the lints and structural checks of both
builds and the proofs. The tests of both builds were done after 874 s, the
mutants after 903 s and the proofs after 615 s. The longest single tests
were ``top_hot_k8`` (359 s) and ``top_die56_reset_k8`` (224 s). The run
used 6,552 s of processor time, and no process took more than 2.5 GB.

Not run yet
-----------

The 7 by 7 and 8 by 8 tests have not been run in Verilator (see the skip
list under Coverage), and the seed sweep left out the tests listed under
Seed sweep. The router grant bound is undecided and outside the default
proof set, and the home proof is bounded (see Formal proofs). Only the
synthesized netlist of the 2 by 2 mesh has been simulated, with no delays
(see Netlist simulation). The layout and equivalence results are in
"Synthesis and timing".
