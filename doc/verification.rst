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
                                               unknown control value after it, and the link
                                               port and ``o_irq`` quiet from the first reset
                                               edge (see "Reset at the pins")
interrupt                                      ``o_irq`` stays low in a test that injects no
                                               error
=============================================  ================================================

A fill with ``err`` set must follow an injected memory error on that line,
or be a miss in a directory set that holds a retired way (see "Directory
errors" below). Its data is not checked, and the line is left out of the data checks for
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
                                 PutM then GetS. top_txn_k2_seed3002 runs it with seed 3002 as well
top_races_k2              2      two Upgrades on one line, Upgrade against a GetM, PutM against GetM
                                 and PutE against GetS and GetM swept over 18 offsets, a PutM whose
                                 last beat is held until another tile has the line (a stale Put,
                                 which must not reach memory). Then tile 0 evicts 11 M lines of one
                                 home while memory answers after 400 cycles, so that the home's line
                                 buffers and tile 0's four writeback buffers are all taken, and the
                                 PutM or PutE of a line of another home waits at the L2 port while
                                 tile 1's GetM or GetS for it starts 0 to 450 cycles later.
top_amo_err_k2            2      AMO from a line in I, S, E and M, completed with ``err``
top_first_cycle_k2        2      20 requests per tile and a DMA read from the first cycle after
                                 reset, no completion before COMMIT, then all complete; twice
top_dma_decerr_k2         2      DMA reads and writes of every burst type answered with DECERR
                                 during L2 traffic
top_regs_k2               2      reset values, PSLVERR on undefined and unaligned addresses, ignored
                                 writes to read-only registers, wait states
top_sock_regs_k2          2      bridge registers with the link port tied off: reset values, refused
                                 SOCKET writes, LINK_STATUS and LINK_ERR with the link down, the link
                                 enabled alone with two sockets (TRAINING), and ERR_CONFIG at node
                                 K-1, where the link must stay DOWN
top_sock_regs_k3          3      the same at K = 3
top_latency_k2            2      zero-load GetS miss and GetS directory hit, see Targets
top_coarse_k3             3      every tile in turn writes a line that all other live tiles share
                                 (coarse entry), with tile 4 not live, and an Upgrade from a coarse
                                 entry, which must get data
top_dr1_k3                3      design review 1, below
top_dr2_k2                2      design review 2, below
top_random_k2             2      400 random operations per tile on 6 lines
top_random_bp_k2          2      the same with backpressure and gaps on every channel.
                                 top_random_bp_k2_seed2013, top_random_bp_k2_seed4013 and
                                 top_random_bp_k2_seed5013 run it with those seeds as well
top_random_bp_k3          3      200 operations per tile on 10 lines with backpressure
top_axi_err_k2            2      random traffic with 8% read and 4% write errors, then the error
                                 record, ERR_PENDING, IRQ_STATUS and ``o_irq``, and their clearing
top_write_err_k2          2      memory writes answered with SLVERR or DECERR behind a PutM, a dirty
                                 copy-back to a GetS, a directory victim (17 lines of one set in M at
                                 one tile) and an AMO (full build), three of each: one memory write
                                 and no retry, the bridge's record (AXI, MemWrite, the line) and
                                 IRQ_STATUS, the AMO's answer without ``err``, and a later GetS that
                                 gets E (S after the copy-back, whose sharers keep the new data) with
                                 memory's old data and no ``err``. ERR_PENDING, STATUS.IRQ and
                                 ``o_irq`` are read five cycles after each IRQ_ENABLE write.
top_err_log_traffic_k2    2      random traffic with 20% memory read and write errors while the bridge
                                 tiles' records are read as ERR_INFO, ERR_LINE_LO, ERR_LINE_HI and
                                 ERR_INFO again, and every fourth one cleared. VALID, CODE and MSG must
                                 agree, COUNT only grow with LOST set from 2 on, and the line must be
                                 one with an error at that bridge
top_dir_dbe_k2            2      a double-bit error planted in the directory way of a line held in M,
                                 in E, or in S at two tiles, then its PutM, its PutE, or one sharer's
                                 silent eviction and the other's Upgrade, three rounds of each. See
                                 "Directory errors" below. top_dir_dbe_bp_k2 runs it with
                                 backpressure and gaps on every channel
top_dir_dbe_dma_k2        2      the same planted error in a line held in E, found by its PutE or by a
                                 DMA read, or in M, found by a full-line DMA write, then DMA reads and
                                 writes that miss in the set or hit in its other ways, six rounds over
                                 homes 1 to 3 and three at node 0 (see "Directory errors").
                                 top_dir_dbe_dma_bp_k2 runs it with backpressure and gaps on every
                                 channel
top_reset_mid_k2          2      three resets in the middle of random traffic, each followed by
                                 requests from the first cycle after reset
top_reset_pins_k2         2      36 resets (34 in the minimal build) in L2, AMO and DMA traffic with
                                 backpressure, each asserted while one chosen channel holds a valid or
                                 moves a beat, or as PREADY or a LinkInit is due, and held one cycle or
                                 2 to 8 (see "Reset at the pins"). top_reset_pins_long_k2 holds every
                                 reset 2 cycles or more
top_commit_traffic_k2     2      up to 12 commits of unchanged tables during random L2 traffic with
                                 backpressure and DMA bursts (full build), each after the fault map is
                                 written again and a remap entry is changed, read back and restored.
                                 Every request must complete and check, and at least 6 commits must
                                 start with requests outstanding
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
top_amo_axi_err_k2        2      random traffic with 25% AMOs and 8% memory read errors, then one AMO
                                 per tile to a line whose memory read fails (see "AMO errors from
                                 memory in top_amo_axi_err_k2"). top_amo_axi_err_k2_seed1028 runs
                                 it with seed 1028 as well
top_amo_reset_k2          2      three resets in AMO traffic, an AMO from every tile in the first
                                 cycle after each
top_dma_bursts_k2         2      400 random bursts on two 4 KB pages: INCR, WRAP and FIXED, every size
                                 up to 16 bytes, lengths up to 256 beats, starts and ends inside lines,
                                 line-crossing, random strobes, exclusive accesses, backpressure on
                                 every DMA and memory channel. top_dma_bursts_k2_seed1030 runs it
                                 with seed 1030 as well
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
top_dma_smoke_k2          2      the same without AMOs, 200 operations per tile on 6 lines. The bytes a
                                 read burst returns from one line must come from one version of it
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
top_dma_page_wrap_k2      2      INCR writes and reads that run past their 4 KB page, of 256 16-byte
                                 beats from inside and from the start of a line, and short ones of 2,
                                 4 and 12 beats of 16, 4 and 8 bytes, aligned or not, each uncached
                                 and with the page's first line in M at an L2. The testbench wraps the
                                 beat addresses to the page's start, the bursts must end OKAY with no
                                 interrupt, and each line must get one memory write or ReadOnce per
                                 run of the burst (two for the first line of a wrapping 256-beat
                                 burst) and the next page's first line none
top_victim_upgrade_k3     3      a directory victim whose sharer has an Upgrade in flight, once with a
                                 pointer entry and once with a coarse entry (see "Victims and recalls")
top_put_cross_recall_k3   3      PutM crossing a forwarded GetM, PutE crossing a forwarded GetS and
                                 GetM, each followed by a victim recall of the line.
                                 top_put_cross_recall_k3_seed13022 runs it with seed 13022 (full
                                 build), which missed a cover point on an earlier testbench (see
                                 "Seed sweep")
top_put_cross_victim_k2   2      tile 0's PutM against tile 3's miss in a set whose other 15 lines every
                                 tile shares, so that tile 0's line is the victim, swept over 27
                                 offsets. The line must be written to memory once, with tile 0's data,
                                 and in some rounds the recall must reach tile 0 after its L2 handed
                                 over the Put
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

Directory errors
~~~~~~~~~~~~~~~~

The top-level testbench plants directory errors through the RAM wrapper's
bit-flip backdoor, which is testbench code inside ``ifndef SYNTHESIS``.
This is the one place where it names the design's hierarchy below the
fabric's ports: tb_top watches the row writes of both directory banks of
every home slice (``u_home.u_pipe.u_dir.g_bank[b].u_ram``) while a test
asks for it, and calls the backdoor of a bank when a test queues a flip.
The test finds a line's way in the last row written to its set, using the
entry layout of "Directory and home microarchitecture" (Directory), and
flips two random bits of that entry. The netlist build leaves all of this
out.

top_dir_dbe_k2 runs nine rounds, three of each kind, over all four homes
and with one to three other lines of the set held in E at another tile, so
the retired way is way 1, 2 or 3. A round expects what the interface
specification (Interrupt and error log, Where requests meet) and "Coherence
protocol" (Directory errors) state:

=====================================  =====================================================
step                                   expected
=====================================  =====================================================
the owner's PutM or PutE, or the       home's record is VALID with CODE DIR_DBE, MSG the type
Upgrade of a sharer whose partner      of that request, COUNT 1, LOST 0 and the line in
dropped its copy                       ERR_LINE. ERR_CAUSE and IRQ_STATUS hold DIR_DBE alone,
                                       SBE_COUNT is 0, ERR_PENDING names the home and
                                       ``o_irq`` is high
the Upgrade                            FILL_M with ``err``
the owner's next GetS of the line      completes, which it can only once home has
                                       acknowledged the Put, with FILL_S, ``err`` and zero
                                       data
another tile's GetM of the line        FILL_M with ``err``, and its PutM is dropped too
memory                                 no write of the line, which keeps its old value
a GetS of another line of the set      served as a hit, forwarded to its owner, without
                                       ``err``
the record after these misses          unchanged, since an error fill logs nothing
a GetS of each line after reset        FILL_E from memory without ``err``
=====================================  =====================================================

The PutAck itself is not seen at the ports. S copies leave silently, so a
line shared by two tiles reaches the retired way only through a request
such as the Upgrade. Without the planted flips the test fails at the first
record check, which we tried once on a scratch copy.

top_dir_dbe_dma_k2 does the same for the I/O port. In each round a third
tile holds two other lines of the set, one in E and one in M, and the
owner holds the line in E (or in M when a DMA write is to find the error)
before two bits of its entry are flipped. The request that finds the error
is the owner's PutE, an INCR read of the line and its two neighbours, or a
full-line write of those three lines. The DMA requests that miss go to the
retired line, once its owner has evicted it, or to fresh lines of the set
that no tile has held. The round expects what the interface specification
(DMA slave, Errors, and Interrupt and error log) and "Directory and home
microarchitecture" (Protocol step) state:

=====================================  =====================================================
step                                   expected
=====================================  =====================================================
the request that finds the error       home's record holds DIR_DBE with that request's type
                                       (PutE, ReadOnce or WriteLine) and the line, COUNT 1.
                                       When it is a DMA burst, node 0's record also holds
                                       ERR_DMA (Data after the read, WriteDone after the
                                       write), and IRQ_STATUS and ERR_PENDING show both
INCR read of three lines, the middle   RRESP SLVERR and zero data on the four beats of the
one missing, and a read from inside a  missing line, OKAY and the golden data on the others
fresh line into the next line
full-line write of three lines, the    BRESP SLVERR, and the two other lines are written
middle one a fresh line of the set
partial write of the retired line      BRESP SLVERR
each of these misses                   node 0's record holds one ERR_DMA, with MSG Data for
                                       a read or WriteDone for a write and the missing line.
                                       Home logs nothing, IRQ_STATUS holds DMA alone and
                                       ERR_PENDING names node 0
memory                                 no read or write of a missing line, which keeps its
                                       value
reads of the E and the M line          OKAY with the golden data, and the tile keeps both
                                       copies
full-line write of the E line,         OKAY, both copies invalidated, and memory equal to
partial write of the M line            the golden memory
after reset                            a DMA read of each retired line gets memory's data
                                       with OKAY, full-line and partial writes of the fresh
                                       lines are written, and a GetS gets FILL_E without
                                       ``err``
=====================================  =====================================================

The reference model has no rule for a retired set. Once a burst with a
missing line is accepted, the test therefore counts an error at home for
that line, as the memory model does for an injected error, and the test
runs with the strict setting of top_dma_err_k2, so that the model demands
SLVERR and zero data for that line's run or on B. The test also checks the
responses itself.

The last three rounds put the line's home at node 0, where home and the
I/O port share one error record. Home reports the double error before the
port sees the Data or WriteDone with ``err``, so when a DMA burst finds the
error, node 0's record holds home's DIR_DBE with COUNT 2 and LOST set, and
ERR_CAUSE holds both causes. The misses after the clear each leave one
ERR_DMA, as at the other homes.

Without the planted flips this test fails at the first record check and at
every SLVERR check, and without the reset it fails at the first DMA read
after it. We tried each once on a scratch copy of the testbench.

Reset at the pins
~~~~~~~~~~~~~~~~~

The interface specification (Reset and start-up, Link port) asks for every
ready and valid output to be low in every cycle with ``i_rst_n`` low, the
first one included, and for ``o_sock_tx_valid`` and ``o_sock_rx_credit`` to
be low from the first rising edge in reset. ``o_irq`` is low from that edge
too, because IRQ_ENABLE resets to zero. A checker in ``tb_top``
(``cz_tb_reset_pins``) watches these pins in every top-level test. It
samples each rising edge twice: just before it, where the models take
their handshakes, and 1 time unit after it, where it sees the first reset
cycle as soon as reset is asserted. The link port and ``o_irq`` are checked
from the first reset edge through the first cycle after reset, because a
flit that leaves in the cycle in which reset is asserted is still valid.
At the edge where reset is asserted, the checker also counts each kind of
channel on which the fabric held a valid that was not accepted or on which
a beat moved. These counts are the ``reset_on_held_*`` and
``reset_on_*_beat`` cover points.

top_reset_pins_k2 goes twice over 18 cases:

* a fill or probe held at an L2, with that channel's ready held low;
* an AW, W or AR held at a bridge, with that channel's ready held low;
* a B or R held at the DMA port, with BREADY and RREADY held low;
* a beat moving on each of the other seven ready and valid pairs;
* an APB read with one or four wait states, or a write, with reset
  asserted in the cycle in which PREADY is due;
* in the full build, the link port training alone with SOCKETS = 2, and
  the next LinkInit due in the first reset cycle (first pass) or in the
  second (second pass).

The reset lasts one cycle or 2 to 8 cycles, alternating, so every case is
seen both ways. Before each reset the test writes RB_NODE and REMAP[5].
Afterwards STATUS, IRQ_ENABLE, RB_NODE, REMAP[5], SOCKET, LINK_CTRL and
LINK_STATUS must read their reset values. Every live tile offers a request
in the first cycle after reset, and the DMA master an AR and an AW. None
may complete in the 100 cycles before the commit (the DMA bursts only in
the full build, since the port of the minimal build answers at once), and
all must complete after it. In the full build the AR and the AW must be
accepted at the first edge, because the port's AWREADY and ARREADY are high
in that cycle. Traffic then runs again to completion and is checked against
the reference model, whose golden memory restarts from memory's contents at
each reset.

A reset of one cycle ends at the edge after the one where it is asserted.
At that edge the simulator starts an attempt of every concurrent assertion
on the values from before reset took effect, and ``disable iff`` does not
stop it, because ``i_rst_n`` is already high again. So every assertion in
the design and in the testbench's port checkers that spans more than one
edge has the sampled ``i_rst_n`` in its antecedent, one that compares with
the cycle before has ``$past(i_rst_n)``, and one that relates an output
gated with reset to state that reset has not cleared yet has ``i_rst_n``
too. Both tests pass every pin, register and data check in both builds,
with no assertion failing, in the simulator and in Verilator.
top_reset_pins_long_k2 holds every reset two cycles or more, and CI runs
top_reset_pins_k2 in the simulator as well as in Verilator (see
Continuous integration). We checked
the checker once on a scratch copy of ``tb_top`` that kept a held AR valid
and a LinkInit one cycle into reset at the checker's inputs, and it
reported both.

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

Two sockets
~~~~~~~~~~~

The two-socket testbench (``dv/sock``) joins two ``cz_fabric`` instances,
each with its own L2, memory, DMA and APB models from ``dv/top``, through
a model of the PHY. ``tb_sock_k2``, ``tb_sock_k3`` and ``tb_sock_k8`` build
it at K = 2, 3 and 8 with ``LINK_DELAY`` = 8. The file list
``dv/sock/tb_pd4.f`` builds the K = 2 top with a 4-set proxy directory,
which it passes to the fabric's ``SOCK_DIR_SETS``. The straps are 0 and 1, and both sockets share one clock and
have resets of their own.

The PHY model carries each direction as a queue of what one socket put on
its outputs in a cycle (the flit with its class, and the three credit
bits). An entry reaches the other socket exactly ``LINK_DELAY`` cycles
after it was sent, or later when a stall holds the direction. Nothing is
dropped, duplicated or reordered. A test can turn on random stalls of a
whole direction of 1 to 32 cycles, add a fixed extra delay, hold one
direction for as long as it likes (every 33 cycles beats pass until one
carries a flit, so no stall is longer than the 32 cycles a PHY may take),
cut the link,
which drops everything in flight in both directions, and plant a flit of
its own into one direction. The model also checks what each socket sends:
packet framing per class and the flit count of every kind, known kinds, no
unknown values, and quiet outputs from the second cycle of a reset on.
An end that leaves UP sends its LinkDown and nothing more of the packets it
had started, and the far end, which is no longer UP, drops their flits. A
LinkDown therefore ends every packet that its sender had open, and the
model counts these cut packets and prints them at the end of the test.
After a stall no other starts until a flit has passed, because beats of
credits alone leave the far end's time-out running. A test fails when a
flit that was due waited more than 48 cycles, the 32 of a stall and up to
16 beats ahead of it, since a sender that is UP sends a flit at least
every 16 cycles.

The PHY model also checks the hold of design review 14 at the port, in
every test. Once a socket has sent a RemotePutE, RemotePutM or Downgrade
for a line, no REQ packet for that line may leave it until the RemoteAck
has arrived. A LinkDown or LinkInit from that socket, its reset or a cut
of the PHY ends the wait, because the closing link frees every give-up. A
test can also watch one line, and the model then records, for each
direction, class and kind, the first cycle in which a head for the line was
sent and the first in which it arrived.

One reference model spans both sockets. Socket s's L2 models are tiles
``s*K*K`` to ``s*K*K + K*K - 1`` of the one-socket model, so its golden
memory, its AMO and DMA evidence search and its single-writer check cover
both sockets. A line's home socket is ``A[SOCK_BIT]``, and each socket's
memory model may only see reads and writes of lines it homes. Both memories
start from one pattern, and at the end every touched line in the memory of
its home socket must equal the golden memory. Tests with one socket give
each socket the lines with its own value of ``A[47]``, so the same check
holds.

The reference places every AMO and DMA write in one order per line,
where the evidence puts it: an AMO's old value, a copy that an L2 or the
DMA port sees, or a BRESP. A DMA line write takes effect at the line's
home socket once every copy in both sockets is gone, after every earlier
line write of its AWID has completed and before its BRESP. A write seen
performed therefore places the earlier writes of its AWID too. An AMO is performed at the home socket at some moment between its
issue and its FILL_AMO, and a remote requester may get FILL_AMO long after
tiles of the home socket have taken the line again. An AMO that changes
its line shows up in the next copy anyone sees. One that leaves the line
unchanged (an AMO_MAX whose operand is below the old value, for example)
shows nothing, so when its old value fits no later value of the line, it
is placed at an earlier point after its issue where the home could have
performed it. These points are the data of every fill of the line and the
line as another AMO's answer is placed, and the AMO must leave the value
of the point it takes unchanged.

The model applies the DMA writes of one line in AXI order, so each
socket's DMA port writes with one AWID of its own, and a DMA write waits
until no other DMA write to its line is pending. A write holds its line
from the start of its burst, before its AW is accepted, until its BRESP
has come and the reference has placed it. Two DMA writes of different
AWIDs therefore never overlap on one line in these tests, and the
reference fails a test in which they do.

Boot follows the firmware rules for two sockets: SOCKET, a remap table that
maps index ``i`` to the ``i``-th live tile other than tile K-1, IRQ_ENABLE
for every cause and COMMIT in each socket, then LINK_CTRL.ENABLE in both,
and LINK_STATUS is polled until it reads UP. After UP each end must show
the full credit figures (48, 4 and ``2*LINK_DELAY + 5``) and no mismatch.

Error completions are predicted from the link state that the testbench
knows. Each socket keeps a phase, UP from its own read that shows UP until
the test disturbs the link, DOWN from the read that shows the end closed
(DOWN or TRAINING) until the test brings the link back, and changing in
between. A test keeps a socket in the DOWN phase only while the other end
cannot pair with it, because inside the bridge the link is up from the
LinkInit exchange on, even while STATE still reads TRAINING. A request for
a remote line must complete without ``err`` when it was issued and
answered within one UP phase, and with an error completion when issued and
answered within one DOWN phase: FILL_S with ``err`` for GetS, FILL_M for
GetM and Upgrade, FILL_AMO for an AMO, SLVERR for a DMA read or write.
Either answer is accepted across a change, so a request issued while STATE
reads TRAINING may be served over the link, and data without ``err`` is
checked as usual. LINK_ERR.ERR_COMPL must equal the error completions
counted this way.

Every read of LINK_STATUS goes through one task of the testbench, which
checks the rules of the register at each read. The credit fields must read
zero unless STATE reads UP. When STATE reads UP, no L2 of the socket may
hold a copy from an error completion. From that read until the end sends a
LinkDown (it sends one whenever it leaves UP, and the PHY model counts
them) or is reset, a FILL_S or FILL_M with ``err`` for a request of the
socket fails the test, whenever the request was issued. No allowance is
made for a change of phase here.

Where a race leaves two grants open, the test gives the L2 model exactly
those two and asks the link afterwards which way the race went. The home
socket's GetS right after the other socket's PutM of the line is the case
in point. When the RemotePutM reaches the home first, the entry is invalid
and the GetS gets FILL_E. When the GetS is first, the home sends FwdGetS
to the giving socket, its proxy home answers from the give-up buffer with
CopyBack, and the GetS gets FILL_S ("Carrizozo-DIR interface
specification", Where requests meet across sockets, give-up against a
snoop). FILL_E is accepted only when the RemotePutM has arrived and no
FwdGetS for the line has, and FILL_S only when a FwdGetS went out and its
CopyBack came back. The data is checked in both cases.

By default the L2 model drops a line it was given with ``err`` at once, an
S line silently and an M line with a PutM of the undefined data, which the
proxy home must acknowledge without counting it in LINK_ERR.LOST or
logging it. The model never checks the data of such a copy.

An L2 may also keep the line in the state the fill grants, and the
closing link must then take it. Every copy that an error completion of
the link-down gives out is invalidated (PROBE_INV after the fill) before
STATE reads UP again, whether it was given during the close or while the
link was DOWN or TRAINING. A copy held in M answers that probe with its
data, which is no error at the agent, and the proxy home neither counts
nor logs it. With ``+keep_error_fills`` the L2 model keeps such copies
until a probe takes them. Two checks of the reference model apply in every
test, whichever way the L2 model goes:

* at every read of LINK_STATUS that shows UP, no L2 of that socket may
  hold a copy from an error completion, and
* a fill without ``err`` fails when another tile of the same socket still
  holds a copy of the line from an error completion.

With ``+use_error_copies`` (which implies ``+keep_error_fills``) the L2
model behaves as a real L2 once STATE reads UP. It uses every line it
holds, so a copy from an error completion that is still held at a read of
UP, or that still arrives after it, is used like any other. An M copy
becomes the line's golden value and is stored to at once, and the store
goes into the golden value. Such a copy breaks the check above, and a
recall that then drops the store also shows as a data miscompare at the
next tile that reads the line. The tests of error completions open at
link-up run with this option. In them each tile stores one byte of its
own (tile i of the list writes byte i), so the final reader can tell
whose store is missing.

A link that goes down takes with it the newest value of every line of the
other home that this socket held dirty. When the link goes down, every
line of a home whose golden value is neither in that home's memory nor in
an E or M copy there becomes a candidate. The next fill of it must bring
the golden value or the home memory's value, and once the closing has
ended and the models are quiet each remaining candidate takes the memory's
value. A hit or a probe of a candidate settles nothing, because it reads
the dirty copy that the closing socket's flush is about to drop. A line that changes this way is lost, and its home must
then show ERR_LINE_LOST.

LINK_ERR.LOST counts the lines whose dirty data the proxy home dropped
because the link was down. With traffic stopped before the link goes
down, that is exactly the M lines of remote homes that the socket's L2
models held then, and the count must not change while remote requests get
error completions afterwards.

======================================================  ===============
event while the link is not UP                          counted in LOST
======================================================  ===============
M copy of a remote line recalled by the flush           yes
RemotePutM or dirty Downgrade awaiting RemoteAck        yes
PutM from the tile that the proxy entry names as owner  yes
E or S copy recalled, or a PutE                         no
PutM of a line that was given with ``err``              no
probe answer of a line that was given with ``err``      no
======================================================  ===============

A reset of one socket rebases the golden copy of every line that socket
homes onto its memory, since writebacks in flight may or may not have
reached it. Tests that reset a socket in traffic keep the other socket off
the reset socket's lines, which lets the reset socket use its own lines at
once under the firmware rules for two sockets.

The lines of the other home become lost candidates as for a link that goes
down, and so do those that the reset socket's L2s had asked for with GetM
or Upgrade when the reset came. Until the other end notices the reset, its
home can still grant such a request that crossed the link before. The
local owner's data then goes to the restarted socket, which drops it, and
the home later serves memory's value and logs the line ("Carrizozo-DIR
interface specification", Reset of one socket). A candidate that a tile
of its home socket still holds in E or M once the closing has ended is
kept.

=================================  =====  ===================================================================
test                               K      stimulus
=================================  =====  ===================================================================
sock_one_k2, sock_one_k3           2, 3   both sockets with SOCKETS = 1 and the link disabled, random loads,
                                          stores, evictions, 10% AMOs and DMA bursts on each socket's own
                                          lines. SOCKET must read 0x2F01 with the strap in bit 16,
                                          LINK_STATUS 0, and no flit or credit may cross the link
sock_link_up_k2                    2      boot with two sockets and no traffic: UP with 48/4/21 credits, CONFIG.SOCK,
                                          no SOCK_CFG_ERR, LINK_ERR zero, only CTRL flits, at least one every
                                          16 cycles
sock_remote_txn_k2,                2, 3   from each socket on lines of the other: GetS to I (E), a local GetS
sock_remote_txn_k3                        served inside the socket (S, Downgrade), Upgrade of a remote S line
                                          (FILL_UPGRADE, home and local sharers invalidated), GetM, PutM and
                                          PutE followed by the home socket's requests
sock_tile_k1_k2,                   2, 3   design review 13: tile K-1 of the home socket shares, owns and
sock_tile_k1_k3                           upgrades a line the other socket requests, the other socket's PutM
                                          crosses tile K-1's GetM over 12 offsets, and tile K-1 of the other
                                          socket owns a remote line the home wants
sock_victim_overtake_k2            2      design review 14: 17 lines of one proxy set in M so that an owned
                                          line becomes a victim, each followed at once by a GetM for it, then
                                          an Upgrade right after a Downgrade, while socket 0's tiles load its
                                          request network
sock_giveup_buffers_k2             2      design review 15: eight give-ups, eight remote reads and a snoop
                                          for a ninth owned line while socket 0's direction of the link is held
sock_stream_read_k8                8      design review 15: every tile of socket 1 streams 40 remote reads,
                                          and the RSP class out of socket 0 must carry a flit in at least 90%
                                          of 2,000 cycles
sock_both_stream_k3                3      design review 16: both sockets stream remote reads and writes with
                                          tile K-1 among them, 16 misses per tile, and 10,000 cycles without a
                                          completion fail
sock_reset_k2, sock_reset_k3       2, 3   design review 17: one socket resets in mid-traffic (each in turn),
                                          the other closes (DOWNS 1, ERR_LINK at node K-1, cause 6), keeps
                                          serving its own lines, reads every lost line back with
                                          ERR_LINE_LOST, the reset socket's L2s send requests in the first
                                          cycle after reset, and traffic crosses the link again after it boots
sock_races_k3                      3      each case of "Where requests meet across sockets" that traffic can
                                          show, swept over offsets, and a commit of unchanged tables in both
                                          sockets during traffic
sock_amo_dma_k3                    3      AMOs on remote lines from I, S and M and from the home socket,
                                          DMA reads with and without a local owner, full and partial DMA writes,
                                          home DMA on lines the other socket holds, and coarse entries of all 18
                                          tiles met by a store, an AMO and a DMA write
sock_small_dir_k2                  2      random traffic on 40 lines with a 4-set proxy directory
sock_small_dir_victims_k2          2      the same on 200 lines, so that each socket holds more remote lines
                                          than the 64 ways of its proxy directory and proxy victims are
                                          frequent
sock_link_k2                       2      SOCKET refused while enabled and for SOCKETS 0 and 3 or SOCK_BIT 14
                                          and 48, LinkDown (reason 2), a time-out (reason 0) with LOST at each
                                          end equal to its remote lines in M at the cut, another SOCK_BIT
                                          and equal straps (TRAINING with MISMATCH, reason 4), a data flit
                                          outside a packet and an unknown kind (reason 3), and REQ, RSP and
                                          CTRL flits through a reset and its first four cycles, which must be
                                          dropped without a credit or an error
sock_link_bp_k2                    2      random traffic with 3% stall starts, 24 cycles of extra delay and
                                          backpressure on every port
sock_link_down_k2                  2      traffic stopped, ENABLE = 0 at one socket and then the other: LINK_ERR
                                          and ERR_LINK at the far end only, LOST, then a load, store, AMO or DMA
                                          burst on every line from both sockets, with error completions for the
                                          remote ones, ERR_COMPL, and the link back up
sock_link_cut_k2                   2      the same with the PHY cut instead, a time-out at both ends
sock_first_cycle_k2                2      a request from every tile in the first cycle after a reset of both
                                          sockets and of each alone, on lines whose home the commit keeps, none
                                          completed before the commit
sock_random_k2, sock_random_k3     2, 3   random traffic from both sockets on lines of both homes, 10% AMOs,
                                          DMA bursts, backpressure everywhere and link stalls
sock_random_err_k2,                2, 3   the same in rounds, with the link disabled by one socket between
sock_random_err_k3                        rounds and a half round of traffic with predicted error completions
sock_giveup_snoop_k2               2      each give-up (PutE, PutM, and the Downgrade of a local GetS) against
                                          a home load, store, AMO and full DMA write that snoop the giving
                                          socket, with a request of that socket right behind the give-up, over
                                          24 offsets and with 30 cycles of extra link delay
sock_snoop_behind_local_k2         2      a GetM served by the local owner in one socket while the home
                                          socket's load, store or AMO snoops it, over 12 offsets
sock_coarse_remote_k3              3      seven tiles of the home socket, tile K-1 among them, and two of the
                                          other share a line, so the entry is coarse with the remote-socket bit.
                                          Then a remote Upgrade (FILL_UPGRADE), a home GetM, a remote GetM from
                                          a tile without a copy, and a home GetS before a remote Upgrade
sock_link_bp_l2_k2                 2      as sock_link_bp_k2 with L2 traffic only, no AMOs or DMA
sock_random_l2_k2,                 2, 3   as sock_random_k2 and sock_random_k3 with L2 traffic only
sock_random_l2_k3
sock_random_err_l2_k2,             2, 3   as sock_random_err_k2 and sock_random_err_k3 with L2 traffic only
sock_random_err_l2_k3
sock_amo_rejected_k2,              2, 8   with the link UP and nothing else running, a tile sends a doubleword
sock_amo_rejected_k8                      AMOADD at offset 4 and then an AMO of operation 13 to lines of the
                                          other home. Both get FILL_AMO with ``err``, no REQ packet leaves the
                                          socket, node K-1 holds one UNEXPECTED record with MSG AMO, the first
                                          line and COUNT 2, its ERR_CAUSE and IRQ_STATUS read 0x4, and the
                                          other socket logs nothing
sock_error_copies_flushed_k2,      2, 8   tiles 0 and 28 (0 and 2 at K = 2) send GetS and GetM of two remote
sock_error_copies_flushed_k8              lines, the far socket disables its link while their REQ heads are held
                                          in the PHY and then resets. Both tiles keep their error completions.
                                          When STATE leaves CLOSING both copies must be gone by PROBE_INV, with
                                          DOWNS 1, ERR_COMPL 2 and LOST 0. Once the link is UP again tile 45
                                          (tile 3) takes both lines in M with no other copy in the socket
sock_error_upgrade_flushed_k2,     2, 8   two tiles share a remote line, one's Upgrade goes over REQ and the far
sock_error_upgrade_flushed_k8             socket disables its link before it arrives. The FILL_M with ``err`` is
                                          kept in M and the flush's PROBE_INV takes both copies. IRQ_STATUS
                                          must read 0x40, the upgrading tile's node must hold no record, and
                                          LINK_ERR must show DOWNS 1, ERR_COMPL 1 and LOST 0
sock_keep_link_down_k2,            2      as sock_link_down_k2, sock_link_cut_k2 and sock_random_err_k2 with the
sock_keep_link_cut_k2,                    L2s keeping every error-completion copy until a probe takes it, so
sock_keep_random_err_k2                   that the checks of kept copies run in traffic (12, 12 and 1,360
                                          copies kept and probed on the listed seeds in the simulator)
sock_err_copy_lock_k8,             8, 2   sixteen tiles (0 to 15, or 0 to 2 at K = 2) store to one remote line
sock_err_copy_lock_k2                     as for a lock, each to a byte of its own. Socket 1 disables its link
                                          with the first RemoteGetM held in the PHY, resets and boots again at
                                          once, so the others complete with errors during the close and over
                                          the link after it. Once STATE reads UP, the tiles that have not
                                          stored try again, and tile 40 (tile 3) must read every byte stored
sock_err_copy_held_fill_k8,        8, 2   tile 41 (0) sends GetS of a remote line and holds its fill for 800
sock_err_copy_held_fill_k2                cycles, and tile 62 (2) sends GetM of it as the RemoteGetS leaves.
                                          Socket 1 disables its link and enables it again at once. Tile 9 (3)
                                          must then read tile 62's store
sock_status_settle_k2              2      socket 0 trains alone after a LinkDown, and tile 0's GetM gets its
                                          error completion, whose fill the L2 holds for 600 cycles. Socket 1
                                          then trains at once and reads UP. Socket 0 must read TRAINING with
                                          zero credits until tile 0 has answered the PROBE_INV of the copy,
                                          and tile 3's remote GetS meanwhile may be served over the link
=================================  =====  ===================================================================

The counterexamples of "Coherence protocol" (Two-socket counterexamples) run
as directed sequences under their own names, each swept over start offsets
because the bridge's inner order cannot be steered from the ports. The
tests check values, completion and the error log. They cannot show that a
run reached the exact interleaving of the counterexample.

=================================  ========================================================================
test                               sequence
=================================  ========================================================================
sock_agent_tracker_per_line        every tile of socket 1 takes a remote line in M and evicts it at once
sock_snoop_meets_remote_wait       socket 1 in S, socket 0's Upgrade against socket 1's GetS over 30
                                   offsets, then socket 1's Upgrade against socket 0's GetM, which must
                                   come back as FILL_M
sock_link_down_open_snoop          socket 1's GetM, socket 1 reset 20 to 370 cycles after it, socket 0's
                                   load while the link is down gets memory's value and the home logs
                                   ERR_LINE_LOST
sock_restart_snoop_nocopy          the same with the link back up before the load, and no UNEXPECTED at
                                   socket 1
sock_restart_owner_request         the same with the restarted socket's own GetS
sock_pute_snoop_cross              socket 1's PutE with its direction of the link held, socket 0's load
                                   over 25 offsets
sock_local_gets_downgrade          a local GetS served inside socket 1, then socket 0 reads socket 1's value
sock_downgrade_then_remote_gets    a Downgrade and a second GetS of socket 1 over 20 offsets, every other
                                   round with socket 0's direction of the link held
sock_victim_then_remote_gets       an owned line (E or M) made a proxy victim by 17 lines of its set, and
                                   asked for again at once
sock_snoop_passes_remote           a shared line's third GetS goes remote while socket 0's GetM snoops
sock_snoop_cuts_in                 two GetS behind a local forward while socket 0's GetM snoops
sock_snoop_behind_request_in_pipe  two GetS at once on a shared line while socket 0's GetM snoops
sock_home_reset_stale_copy         socket 0 disables the link while socket 1 reads its S copy and socket 0
                                   stores, which the firmware rules forbid. It is a known issue and fails
=================================  ========================================================================

Each requirement of the two-socket specification is met by the tests
below. The design review rows are those of "Design review", and the
sections are those of "Carrizozo-DIR interface specification" (interface)
and "Coherence protocol" (protocol).

==========================================================  ============================================================
requirement                                                 tests
==========================================================  ============================================================
one socket, link quiet (interface, Two sockets)             sock_one_k2, sock_one_k3
link-up, credits, LinkIdle (interface, Link-up and          sock_link_up_k2
link-down)
remote GetS, GetM, Upgrade, PutE and PutM (protocol,        sock_remote_txn_k2, sock_remote_txn_k3
Proxy home)
design review 13, tile K-1's own L2 on lines the other      sock_tile_k1_k2, sock_tile_k1_k3, sock_coarse_remote_k3
socket requests
design review 14, requests held behind a give-up            sock_victim_overtake_k2, sock_victim_then_remote_gets,
                                                            sock_downgrade_then_remote_gets, sock_giveup_snoop_k2, and
                                                            the PHY model's hold check in every test
design review 15, line buffers and RSP throughput           sock_giveup_buffers_k2, sock_stream_read_k8
design review 16, both sockets streaming                    sock_both_stream_k3
design review 17, reset of one socket                       sock_reset_k2, sock_reset_k3, sock_link_down_open_snoop,
                                                            sock_restart_snoop_nocopy, sock_restart_owner_request
snoop against a request waiting on the link, and the        sock_snoop_meets_remote_wait, sock_snoop_passes_remote
Upgrade that comes back as data (protocol, Snoops)
snoop against a transaction inside the snooped socket       sock_snoop_behind_local_k2, sock_snoop_cuts_in,
                                                            sock_snoop_behind_request_in_pipe, sock_races_k3
the Downgrade after a local GetS                            sock_local_gets_downgrade, sock_remote_txn_k2,
                                                            sock_remote_txn_k3
each give-up against a snoop, and the request held          sock_giveup_snoop_k2, sock_pute_snoop_cross,
behind it                                                   sock_remote_txn_k2, sock_remote_txn_k3,
                                                            sock_downgrade_then_remote_gets
proxy home victims                                          sock_small_dir_k2, sock_victim_then_remote_gets,
                                                            sock_victim_overtake_k2
coarse entries with the remote-socket bit (protocol,        sock_coarse_remote_k3, sock_amo_dma_k3
Global home)
AMOs, DMA reads, full and partial DMA writes on remote      sock_amo_dma_k3, sock_races_k3, sock_random_k2,
lines                                                       sock_random_k3
link backpressure and PHY stalls                            sock_link_bp_k2, sock_link_bp_l2_k2, sock_giveup_buffers_k2
link down, cut and back up (interface, Link-up and          sock_link_down_k2, sock_link_cut_k2, sock_link_k2,
link-down, Bridge errors)                                   sock_random_err_k2, sock_random_err_k3
reset of one socket in traffic and the link coming back     sock_reset_k2, sock_reset_k3, sock_link_k2
(interface, Reset of one socket)
an access in the first cycle after each reset (interface,   sock_first_cycle_k2, sock_reset_k2, sock_reset_k3,
First cycle after a reset)                                  sock_link_k2
SOCKET, LINK_CTRL, LINK_STATUS, LINK_ERR and the bridge     sock_link_up_k2, sock_link_k2, sock_link_down_k2
errors (interface, Bridge registers and Bridge errors)
every two-socket counterexample (protocol, Two-socket       the test of the same name in the table above
counterexamples)
random traffic over both sockets at K = 2 and 3, with       sock_random_k2, sock_random_k3, sock_random_err_k2,
backpressure and errors, on fixed seeds                     sock_random_err_k3, sock_link_bp_k2, and the same with L2
                                                            traffic only (sock_random_l2_k2, sock_random_l2_k3,
                                                            sock_random_err_l2_k2, sock_random_err_l2_k3,
                                                            sock_link_bp_l2_k2)
a misaligned or unknown AMO rejected at the proxy home      sock_amo_rejected_k2, sock_amo_rejected_k8
(protocol, Proxy home)
copies of error completions taken back before STATE reads   sock_error_copies_flushed_k2, sock_error_copies_flushed_k8,
UP again, and not logged (interface, Reset of one socket)   sock_error_upgrade_flushed_k2, sock_error_upgrade_flushed_k8
LINK_STATUS reads UP only once every copy of an error       sock_err_copy_lock_k8, sock_err_copy_lock_k2,
completion is back, and its credit fields read zero         sock_err_copy_held_fill_k8, sock_err_copy_held_fill_k2,
outside UP (interface, Bridge registers and Reset of one    sock_status_settle_k2, and the checks at every read of
socket)                                                     LINK_STATUS
the open issue of a home socket's reset                     sock_home_reset_stale_copy
==========================================================  ============================================================

``dv/plan_tests.sh`` checks that every test of the counterexample tables of
"Coherence protocol", the two-socket tables included, is in a
``tests.list``, apart from the modelling slips.

sock_one_k2 and sock_one_k3 run in both builds, and the build without the
bridge answers AMOs and DMA bursts as its defines say. The other two-socket
tests run in the full build only. Those that fail on the design as it
stands are listed in ``dv/known_issues.list`` with the failure seen. The
cover points named in their
``+cover=`` lists join the Cover points table once they pass.
``sock_stream_read_k8`` and the other two-socket tests at K = 8 run in the
simulator only, like the other 8 by 8 tests.

Unit tests
~~~~~~~~~~

Every unit has a testbench of its own under ``dv/``, and the unit's document
describes what that testbench checks on every message. The tables below
give what each test adds. Seeds and plusargs are in the unit's
``tests.list``, and a test runs in both builds unless the table says "full
build". A test named in the "Counterexamples" table of "Coherence protocol"
drives that counterexample's sequence and fails when the sequence was not
reached.

The coherence agent runs against an L2 model and a home model (``tb_agent``).

================================  ==========================================================
test                              what it adds
================================  ==========================================================
agent_random_1                    2,000 random requests on 12 lines
agent_random_2                    3,000 random requests on 12 lines
agent_hot_lines                   random traffic on 4 lines, with the other tiles' forwards,
                                  Invs and Recalls started twice as often
agent_many_lines                  40 lines and 40 requests open with slow fills, so every
                                  tracker is busy
agent_stalls                      long stalls on every channel, network delays up to 120
                                  cycles, 10% Data errors and 10% AMOs
agent_reset                       four resets in traffic, a request in the first cycle after
                                  each
agent_fwd_wb                      FwdGetS, FwdGetM, FwdReadOnce and an owner Recall served
                                  from a writeback buffer after PutE and PutM, then the Put,
                                  then a miss that must wait for the PutAck
agent_upgrade_inv                 Inv and Recall meeting an Upgrade that is at home and one
                                  still in the agent, which must leave as GetM, and an
                                  Upgrade that gets Grant
agent_recall_stale_wb             a Recall without ``owner`` and an Inv meeting a buffer
                                  that has served a FwdGetS, both answered without data
                                  (review case R2)
agent_acks_first                  InvAcks long before their Data or Grant, and long after
                                  the Data
agent_full                        every tracker busy with fills stalled, then every
                                  writeback buffer busy with PutAcks held
agent_put_loses                   a Put held at the L2 port while FwdGetM, FwdGetS and an
                                  owner Recall take its line
agent_unexpected                  stray Data, InvAck, PutAck and Grant, a class F type the
                                  agent never serves, a forward for a line the tile does not
                                  hold and an Inv that finds M, each reported and dropped
agent_amo                         AMOs with the line in M, E, S and I at the L2, behind a
                                  pending writeback, on extreme operands at both sizes, and
                                  every error outcome
agent_readonce                    FwdReadOnce served from the L2 in E and M and from a
                                  writeback buffer, the state kept for a later forward
agent_err_same_cycle              error reports from several agent sources in the same cycle
                                  as an intake report, none of them lost
agent_amo_random                  3,000 random requests on 8 lines, a quarter of them AMOs,
                                  with 5% Data and AmoResult errors
agent_inv_to_acked_wb             an Inv reaching a writeback buffer after PutE and after
                                  PutM, once home has taken the Put and while its PutAck is
                                  held in the network, answered with InvAck before the
                                  PutAck frees the buffer. It fails unless the Inv was taken
                                  with the PutAck in flight.
agent_inv_keeps_upgrade_copy      an Inv reaching an S line whose Upgrade waits at home
                                  takes the L2 copy, and the Upgrade ends with FILL_M. It
                                  fails unless the Inv probed the S copy while the Upgrade
                                  was outstanding.
agent_upgrade_after_silent_evict  an Upgrade from a tile named by a pointer, held at home
                                  for 200 cycles and answered with Grant, ends in M with the
                                  line the L2 kept in S
agent_sock_remote_0               random traffic with two sockets, SOCK_BIT 18 and socket 0:
                                  requests, Puts and Unblocks of remote lines go to node K-1
                                  as ``UNIT_SOCK_HOME``, answers to its forwards too, and
                                  every request carries ``runit`` ``UNIT_AGENT``
agent_sock_remote_1               the same as socket 1, on 24 lines with AMOs
agent_sock_units                  random traffic with 30% of the other tiles' forwards and
                                  Invs sent for the other socket's proxy agent, whose Data
                                  and InvAck must carry ``dunit`` ``UNIT_SOCK_AGENT``
================================  ==========================================================

The proxy agent of the multi-socket bridge runs against a link model and
a network model of its own (``tb_sock_agent``). The link model plays the
far proxy home, which sends REQ packets under REQ and line credits and
answers with RemoteUnblock, and the far socket, which answers each SNP.
The network model plays this socket's homes, which answer each request
with InvAcks from other tiles before and after their Data or Grant, and
send snoops from many homes at once. Every request, combined answer,
Unblock, SNP and passed-on snoop answer is checked against what the models
expect, and every error report must be one that the test provoked. Every
test has a REQ head and a snoop on the inputs in the first cycle after
reset, random ready on every output stream and gaps on every input
stream, and it ends with every credit back and ``o_closed`` set.

=========================  ==================================================================
test                       what it adds
=========================  ==================================================================
sock_agent_random_1        2,000 requests and 600 snoops
sock_agent_random_2        4,000 requests and 1,500 snoops
sock_agent_stalls          ready at 25% on every output, 40% gaps, homes up to 120 cycles
sock_agent_full            slow homes, so all 48 trackers are busy for long stretches
sock_agent_data            90% of the requests with data, so all 4 line buffers fill, and
                           20% error answers
sock_agent_acks            up to 12 InvAcks a request, long before and after the Data
sock_agent_snoops          4,000 snoops from many homes at once and few requests
sock_agent_link_down       four link-downs in traffic, each closed and trained again
sock_agent_reset           four resets in traffic
sock_agent_down_and_reset  three link-downs and three resets in traffic
sock_agent_unexpected      stray Data, InvAck and PutAck, a MemRead, a RemoteUnblock for no
                           tracker, a CopyBack for no snoop and an answer of a kind that its
                           snoop cannot have, each reported and dropped, then three reports
                           of different sources in one cycle, then traffic again
sock_agent_latency         the request path (1 cycle to the request register) and the
                           response path (3 cycles to the RemoteData header) at zero load,
                           then eight waiting answers sent in 40 back-to-back RSP flits
sock_agent_lowest_free     all 48 trackers held by reads whose RemoteUnblocks wait, then four
                           rounds that free a random set (the highest tracker in one, the
                           lowest in another) and send as many requests, then a mixed batch.
                           The model predicts each tracker, lowest free first, at the REQ head
sock_agent_second_snoop    six second F messages from a home whose snoop is open, in the
                           arrival queue or forwarded, each reported and dropped while the
                           first snoop ends as usual, and each home's next F message sent as
                           soon as the answer has left
sock_agent_error_burst     8 unexpected InvAcks, 8 MemReads and 6 RemoteUnblocks back to back,
                           faster than the error port takes them, and exactly one report per
                           error, each with a record of its own source, then traffic again
sock_agent_hand_back       ten GetMs granted M whose answers wait at the link when it goes
                           down, each handed back with PutM, and before the PutAck a snoop of
                           each kind for its line, the forwards and the owner Recall answered
                           from the tracker's data
sock_agent_hand_back_two   eight rounds of the same hand-back with two snoops for the line
                           before the PutAck. After a FwdReadOnce the next snoop is again
                           served from the tracker's data, after any other forward or owner
                           Recall it gets NoCopy
=========================  ==================================================================

The AMO datapath runs against the testbench's own AMO model (``tb_amo``,
full build).

======================  ==================================================================
test                    what it adds
======================  ==================================================================
amo_edges_random        every operation at both sizes on pairs of boundary operands at
                        every offset, then 20,000 random operations back to back
amo_gaps                the same boundary runs, then 5,000 random operations with idle
                        cycles between them
======================  ==================================================================

The register block runs with the configuration receivers of every tile
(``tb_csr_k2``, ``tb_csr_k7`` and ``tb_csr_k8``). Each of the six tests
runs at K = 2, 7 and 8, and its name ends in the mesh size. The
configuration receiver of node K-1 is built with the bridge's controls,
unless the build has ``CZ_NO_SOCK``.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - test
     - what it adds
   * - csr_regs_k2, csr_regs_k7, csr_regs_k8
     - reset values, writes under their masks, read-only registers that
       ignore writes, PSLVERR on every undefined and unaligned address
   * - csr_commit_k2, csr_commit_k7, csr_commit_k8
     - no link or injection open before the first COMMIT, then commits of
       the fault-free map, of the reference die with node 27 dead (K = 7)
       and of four random maps with remap tables, every message and link
       record checked, a write held until a commit ends, and the summaries
       and ``o_irq`` on the last map
   * - csr_errors_k2, csr_errors_k7, csr_errors_k8
     - error causes with and without their enables, write-one-to-clear,
       ERR_CLEAR, per-tile readback, saturating counts, an error in the
       cycle its clear arrives, and a dead tile driving junk that must
       reach no read and no interrupt
   * - csr_multi_k2, csr_multi_k7, csr_multi_k8
     - reports from two, three and all units of one tile in one cycle
       (which is kept, which is counted as lost), reports in the cycle of a
       clear, and random bursts
   * - csr_reset_k2, csr_reset_k7, csr_reset_k8
     - reset during a readback, during a commit and during a write held by
       a commit, and an access in the first cycle after reset
   * - csr_sock_k2, csr_sock_k7, csr_sock_k8
     - SOCKET reset values with both straps, every refused write (SOCKETS
       0 or 3, SOCK_BIT outside 15 to 47, ENABLE set, two sockets without
       the bridge), delivery by a commit and the decoded line mask in every
       tile, LINK_CTRL and the LINK_ERR clear at node K-1 at once,
       LINK_STATUS and LINK_ERR read from node K-1 with 4 wait states (zero
       from a dead node K-1), and ERR_CONFIG, its count, cause 8 and
       STATUS.SOCK_CFG_ERR, set and cleared again

The fault-routing tests build a K by K mesh of both routers and ``cz_reach``
in every tile (``tb_ft_k7`` and ``tb_ft_k8``), and the last two run the
wave's proof harness in simulation (``tb_reach_fv`` at K = 3 and
``tb_reach_fv_k4``). All run in the full build.

======================  ==================================================================
test                    what it adds
======================  ==================================================================
ft_paper_k7             the reference 7 by 7 fault set (14 failed links and a dead node),
                        two waves, traffic between every pair with a minimal path
ft_paper_bp_k7          the same at full injection with sinks draining a quarter of the
                        cycles
ft_chain_k7             fault chains on the row and column of node (5, 5), traffic into it
ft_none_k7              no faults, traffic offered from reset on, then a wave that must
                        give the reset table
ft_none_k8              the same at K = 8
ft_random_k7            four random maps with dead, failed and fused-off tiles
ft_random_k8            three random maps at K = 8
reach_fv_k3             400 random maps with restarts and resets, every wave settled
reach_fv_k4             300 random maps at K = 4
======================  ==================================================================

The home slice runs against agent, bridge and I/O port models
(``tb_home`` at 64 sets, ``tb_home_small`` at 4 and ``tb_home_full`` at
512). Random tests spread their lines over a few sets of the directory.

===========================  ===============================================================
test                         what it adds
===========================  ===============================================================
home_txn                     every row of the transaction table, and sharer pointers turning
                             coarse
home_races                   PutM against FwdGetM, PutE against FwdGetS, an Upgrade meeting
                             an Inv, two Upgrades, and every request on one line at once
home_victims                 a full set recalled with owned, shared and coarse victims, and
                             a victim whose sharer has an Upgrade in flight
home_victim_b2b              a GetM right behind the miss that takes its line as the victim
home_trackers                48 requests on one line, then 40 lines of one set, so that the
                             intake rule holds and every way is busy
home_buffers                 PutMs and CopyBacks against slow memory, so that every line
                             buffer is bound
home_latency                 a hit and a miss at zero load, at most 5 cycles from the head
                             at the input to the first message
home_rate                    the accepted rate with the requests spread over both banks, in
                             one bank and in one set
home_ecc                     single-bit errors once, and a stuck read bit in a bank
home_dbe                     a double-bit error, then misses and a hit in that set
home_reset                   reset in traffic, and a request waiting through the init sweep
home_stray                   stray requests and responses, an Unblock from the wrong node
                             and requests from the owner, logged and dropped
home_random                  4,000 random operations from 8 nodes on 24 lines
home_random_small            4 sets, 40 lines in two of them and 12 nodes, so sets fill and
                             victims are frequent
home_random_dead             16 nodes with dead tiles in their coarse groups
home_random_bp               ready at 30%, stalls and input gaps
home_random_full             512 sets, 96 lines over 64 of them (full build)
home_random_hot              4 sets, 48 lines in two of them, 16 nodes, ready at 50%
home_random_coarse           24 nodes on 6 lines with dead tiles in their groups and up to 3
                             requests open per node, so entries stay coarse
home_amo                     every AMO operation at both sizes on an uncached line, and AMOs
                             on lines owned, shared, held by the requester and coarse with a
                             dead tile (full build, as are all AMO and DMA tests below)
home_amo_err                 misaligned and unknown AMOs, memory read errors on an uncached
                             and a shared line, and a memory write error
home_amo_parallel            20 AMOs at once on lines in every state, at least 4 running
                             together
home_dma_read                ReadOnce from memory, from owners in E and M that keep the
                             line, from an owner at the I/O port's node, from shared and
                             coarse lines, and read errors
home_dma_write               WriteLine to owned, shared, coarse and uncached lines,
                             WritePartial with and without dirty owner data, and write
                             errors
home_dma_amo_buffers         partial DMA writes and AMOs while PutMs and CopyBacks against
                             slow memory hold all eight line buffers
home_dbe_dma                 AMO and DMA misses beside a retired way, which end in errors
                             without a memory access, and an AMO that hits in that set
home_random_amo              random traffic with 15% AMOs and DMA requests
home_random_amo_small        the same at 4 sets with 40 lines in two of them
home_random_amo_bp           20% AMOs and DMA requests with heavy backpressure and dead
                             tiles
home_owner_ack               an owner that answers its Recall without data, so the AMO reads
                             memory and the WritePartial is written with its mask
home_amo_same_line           four tiles' AMOs on one line at once at their own offsets, on
                             12 lines
home_amo_revisit             AMO sequences that bring a line back to an earlier value, each
                             read back
home_pute_waits_memack       PutE from the owner on four lines, each answered with one
                             PutAck and no MemWrite, its tracker free at once
home_copyback_unwaited       FwdGetS to a clean and to a dirty owner with the CopyBack held
                             400 cycles, so the line stays busy past the Unblock until the
                             CopyBack is in and memory is current
home_dead_tile_ack           GetM on a coarse entry whose group holds dead node 3, with six
                             Invs counted and none sent to the dead node
home_coarse_upgrade_grant    an Upgrade held while another sharer's Upgrade invalidates its
                             copy and five GetS make the entry coarse with its group set,
                             then answered with Data and never Grant
home_put_miss_allocates      a PutE held while a miss makes its line the victim and recalls
                             it from the writeback buffer, then answered as a stale Put, and
                             the new line keeps its entry
home_held_row_replay         a stuck read bit in bank 1 under 12 requests, each fixed at
                             most once and replayed from the held row, then four pairs of
                             misses to sets 3 and 1 due in one cycle. A fix replay must leave
                             the array's read port idle, and the test fails unless one
                             replay met the fix write of the request ahead of it.
home_amo_dirty_owner         AMOs on lines owned in M after a store, with the owner
                             recalled, no memory read, and the result and memory taken from
                             the owner's data (full build)
home_partial_dirty_owner     WritePartial on lines owned in M after a store, with the dirty
                             RecallData merged under the mask and written as a full line
                             (full build)
home_match_retiring_tracker  random traffic at 4 sets with the tracker watch (no two busy
                             trackers on one line, no intake with fewer than two trackers
                             free, no request asleep behind a tracker that retired as it
                             matched). It fails unless a request matched a retiring tracker.
home_match_self_reuse        the same, and it fails unless a retiring tracker that was
                             matched lay below the lowest free one, so that counting it free
                             would have reused it
home_victim_same_cycle       the same, and it fails unless a request met a victim tracker
                             allocated in its cycle 1 and another met one in its cycle 2 or
                             3
home_intake_one_free         the same at 1 set and 32 nodes, and it fails unless a request
                             waited with one tracker free and a victim took the last one
home_sock_txn                two sockets: remote GetS, GetM, Upgrade named by the bit and
                             not, PutM and PutE, a DMA read forwarded to the other socket,
                             a DMA write and AMOs that recall it (full build)
home_sock_tile_k1            design review row 13: tile K-1's own agent sharing, owning and
                             upgrading beside the other socket, and remote Puts crossing a
                             forward that makes tile K-1 the owner
home_sock_f_limit            forwards and Invs to the other socket for ten lines at once.
                             It fails when a second one leaves before the first is answered,
                             or unless a request waited for the open one.
home_sock_downgrade          clean and dirty Downgrades, stale ones crossing a FwdGetM and a
                             FwdGetS, a remote Upgrade after one, and one that misses
home_sock_nocopy             the other socket reset: NoCopy for FwdGetS, FwdGetM, FwdReadOnce
                             and the owner Recalls of an AMO and a WritePartial, each logged,
                             a stale remote bit, and remote GetS and GetM that find the other
                             socket named as owner (full build)
home_sock_nocopy_victim      owned victims of the reset socket answered by NoCopy at 4 sets
home_sock_coarse             coarse entries with the remote-socket bit under GetM, remote
                             GetM and Upgrade, AMO and DMA write (full build)
home_sock_random             random traffic with the other socket beside tile K-1's agent
home_sock_random_small       the same at 4 sets, with victims the other socket holds
home_sock_random_bit20       socket 1 and SOCK_BIT 20, with backpressure and input gaps
home_sock_random_amo         the same as home_sock_random with 15% AMOs and DMA requests
                             (full build)
home_sock_random_coarse      24 nodes on 6 lines with dead tiles in their groups
===========================  ===============================================================

home_held_row_replay checks the fix replay at the directory's read port,
because a replay that reads the array cannot be told apart at the home's
ports. The cycle 6 patch replaces every way of the replay's row, so such a
replay, as in the protocol's counterexample, would get the same row and
send the same messages. A copy of the home whose replays read the
array passed the earlier version of the test. The present version fails
on every replay of that copy, and ``cz_dir``'s bank conflict assertion
also fires where a replay meets a row write in its bank.

The I/O port runs between a random AXI master and a model of the homes
(``tb_iop``, full build).

======================  ==================================================================
test                    what it adds
======================  ==================================================================
iop_smoke               200 mixed bursts
iop_rand                3,000 mixed bursts
iop_many_ids            32 IDs and a slow home, 8 reads and 8 line writes at their homes at
                        once, checked in every window where 8 writes are allowed (see
                        "Writes at home in iop_many_ids")
iop_many_ids_seed2003   the same with seed 2003
iop_narrow_wrap         mostly narrow and WRAP bursts with sparse strobes
iop_long                long INCR bursts on one page
iop_same_line           reads and writes on two lines of one page
iop_errors              30% of lines answered with ``err``, 15% unsupported bursts and
                        messages that nothing waits for
iop_backpressure        R and B ready at 10%, slow request streams and gaps
iop_both_full           R and B ready at 2% with AWs held back, and AR and AW both refused
                        in at least 100 cycles
iop_reset               six resets in traffic
iop_mixed               resets, errors, unsupported bursts and strays together
iop_wrap_lines          mostly WRAP bursts with full strobes, so split lines become
                        WriteLines
iop_wrap_read_2         WRAP reads of 2 beats of 16 bytes that start inside a line, while
                        the homes change every line they have just read
iop_wrap_read_4         the same with 4 beats
iop_wrap_read_8         the same with 8 beats, at least 700 of them coming back to their
                        first line
iop_wrap_read_16        the same with 16 beats, over four lines each
iop_wrap_read_mixed     mostly WRAP reads and writes of every size starting inside a line,
                        with the same churn, errors and R ready at 40%
iop_sock_remote_0       two sockets, SOCK_BIT 20 and socket 0: ReadOnce, WriteLine,
                        WritePartial and Unblock of remote lines go to node K-1 as
                        ``UNIT_SOCK_HOME``, and every request carries ``runit``
                        ``UNIT_IOP``
iop_sock_remote_1       the same with SOCK_BIT 47 as socket 1, with errors
======================  ==================================================================

The memory bridge runs against an AXI4 memory model (``tb_mem``).
mem_smoke and mem_reset run in both builds, the others in the full build.

======================  ==================================================================
test                    what it adds
======================  ==================================================================
mem_smoke               300 mixed reads and writes
mem_rand                10,000 mixed operations
mem_rand_read_heavy     80% reads and 60% partial writes over 16 lines
mem_full                bursts of 100 against slow memory, 32 reads and 16 writes
                        outstanding at once
mem_same_line           writes piling up on three lines
mem_axi_err             SLVERR and DECERR on 30% of the lines
mem_reset               six resets in traffic, a message in the first cycle after each
mem_stray               unexpected message types with and without bodies
mem_backpressure        AXI ready at 30% and a mostly blocked class R stream
mem_mixed               resets, errors and strays together on eight lines
======================  ==================================================================

The bridge's proxy home runs alone against agents and a far global home
(``tb_sock_home`` at 64 sets, ``tb_sock_home_small`` at 4,
``tb_sock_home_big`` at 512, ``tb_sock_home_many`` with 56 agents), as
"Multi-socket bridge microarchitecture", Proxy home testbench, describes.
All of them run in both builds, except those that need AMOs or the I/O
port (the ``sock_home_kinds`` tests and ``sock_home_amo_reject``), which
run in the full build only.

==========================  ==================================================================
test                        what it adds
==========================  ==================================================================
sock_home_remote            two passes of GetS, GetM and Upgrade, local forwards, Downgrades
sock_home_remote_bp         the same with outputs and the link ready 40 to 50% of cycles
sock_home_remote_lines      24 lines over 4 sets
sock_home_link_not_up       error completions while the link is not up
sock_home_puts              owner Puts turned into RemotePutE and RemotePutM, held requests
sock_home_puts_bp           the same with stalls
sock_home_snoops            all five snoops on owned, shared, missing and given-up lines
sock_home_snoops_bp         the same with stalls
sock_home_mix_bp            Puts and snoops on 5 lines with stalls
sock_home_victims           directory victims at 4 sets
sock_home_victims_snoops    the same with snoops and stalls
sock_home_link_down         a link down, the close and traffic after it comes back
sock_home_link_down_dir4    the same at 4 sets with victims
sock_home_latency           the zero-load latencies of the proxy home
sock_home_flush             the close's walk at 512 sets, empty and with 48 lines held
sock_home_flush_dir4        the same at 4 sets with 24 lines
sock_home_trackers          56 agents, at least 49 requests in the proxy home at once
sock_home_kinds             ReadOnce, AMO, WriteLine and WritePartial on lines with no copy,
                            shared and owned
sock_home_kinds_random      the four kinds in random traffic, each on all three kinds of entry
sock_home_kinds_bp          the same with stalls
sock_home_kinds_victims     the four kinds with directory victims at 4 sets
sock_home_kinds_down        each kind open when the link goes down, with its error answer
sock_home_kinds_link_down   the four kinds in traffic across a link down
sock_home_kinds_not_up      error answers of the four kinds while the link is not up
sock_home_amo_reject        a doubleword AMOADD at offset 4 and an AMO with operation 13, each
                            refused with AmoResult ``err``, one UNEXPECTED record and no REQ
sock_home_err_copies        copies of error fills recalled before the close ends, a PutM that
                            crosses such a Recall, nothing counted or logged
sock_home_err_copies_bp     the same with stalls
sock_home_err_copies_dir4   the same at 4 sets
sock_home_link_down_err     a link down in traffic, error copies evicted at once and their
                            Recall answers held
sock_home_remote_err        grants whose data carries err, recorded as any grant
sock_home_settled_open      three first-pass error fills whose Recall answers are held 150 to
                            450 cycles while the link comes up, then the close's own error
                            fills with held answers
sock_home_settled_pipe      one request taken 0 to 10 cycles before the link comes up, which
                            gets an error fill or is served over the link
sock_home_settled_pipe_bp   the same with the agents' ports ready half the time
sock_home_settled_sleeper   a GetM asleep behind one that the close fails gets its error fill
                            after the close, with the link down and then with it up
sock_home_settled_big       the same at 512 sets
sock_home_settled_hold      an error fill held 600 cycles on R with the link up, and a GetS
                            fill held 800 cycles across a link down with a GetM asleep behind
sock_home_settled_random    four link downs in traffic, the link up 30 cycles after each close
                            while Recall answers of error fills are held
sock_home_settled_kinds     the same with AMOs and the I/O port, three link downs
==========================  ==================================================================

Every proxy home test also checks the settled flag (``o_settled``), which
LINK_STATUS needs before it reads UP. We take the copy of an error fill as
open from the first cycle its head is offered on R until the proxy home
takes the head of its Recall answer (the answer's data is dropped). The
flag must be low while any such copy is open, and it must not have been
high with the link up at any time since the link was last not up when the
fill appears. It must never fall while the link stays up. Once no copy is
open and no request that may still fail is waiting, it must rise within
32 cycles, except while the link closes, since the close's walk keeps it
low.

The network interface runs alone against modelled router ports
(``tb_ni``, and ``tb_ni_sock`` for the bridge's node), and the meshes of 2 by 2 and 8 by 8 tiles with both routers and
an NI per tile (``tb_mesh_k2`` and ``tb_mesh_k8``).

======================  ==================================================================
test                    what it adds
======================  ==================================================================
ni_unit_s1              credits, VC classes and header fields at the link, unreachable
                        drops and reports, held injection, a stalled agent F stream,
                        reset in traffic, long packets back to back (seed 1)
ni_unit_s2              the same with seed 2
ni_unit_s3              the same with seed 3
ni_sock_s1              the NI of node K-1 with the bridge's streams: random packets from
                        all eleven sources with every unit, each checked at the consumer
                        the decode table names, and VC 1 of the request link taken by
                        exactly the proxy agent's requests (consumers ready 70%)
ni_sock_s2              the same with consumers ready 30% and 300 packets a source
mesh2_random_s1         random traffic in every class with backpressure, until drained
mesh2_random_s2         the same with sinks stalled half of the cycles
mesh2_transpose         node (y, x) sends to (x, y)
mesh2_reset             three resets in traffic, traffic from the first cycle after each
mesh2_hold              injection held from reset and in traffic, nothing lost
mesh2_unreach           a random fifth of the destinations unreachable from each tile
mesh2_stream            one source streaming to one consumer, locally and across the mesh
mesh8_random            random traffic at 3% injection
mesh8_transpose         transpose traffic at 4% injection
mesh8_latency           3 cycles per hop for a multi-flit head and 2 for a single flit
mesh8_stream            one source streaming to one consumer at one flit per cycle
mesh8_throughput        uniform random single-flit class R at saturation, at least 0.30
                        flits per node per cycle
mesh8_reset             three resets in traffic
mesh8_unreach           a fifth of the destinations unreachable from each tile
======================  ==================================================================

The request router (``tb_rtr_req``) and the response router
(``tb_rtr_rsp``) run one router against modelled neighbours. Each test runs
on both, with ``req`` or ``rsp`` in its name.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - test
     - what it adds
   * - rtr_req_random, rtr_rsp_random
     - 6,000 cycles of random traffic on every port and VC
   * - rtr_req_random_stall, rtr_rsp_random_stall
     - heavier injection and credit delays of up to 40 cycles
   * - rtr_req_corner, rtr_rsp_corner
     - random traffic at corner nodes 0 and 63, the off-mesh ports driven
       with noise
   * - rtr_req_faults, rtr_rsp_faults
     - random usable tables and PF bits (full build)
   * - rtr_req_latency, rtr_rsp_latency
     - a hop of 3 cycles for a head and 2 for a single flit on every input,
       one flit a cycle inside a packet, and a stream without gaps
   * - rtr_req_reset, rtr_rsp_reset
     - resets in traffic with noise during reset, and a flit on every input
       in the first cycle after
   * - rtr_req_deadlink, rtr_rsp_deadlink
     - failed links driven with random values and X
   * - rtr_req_route, rtr_rsp_route
     - lone packets at random nodes and tables, checked against the routing
       rules and for alternating ties
   * - rtr_req_tie, rtr_rsp_tie
     - 8 rounds of lone heads with ties, which must take X, Y, X in turn
       from each reset, with resets while a tie is pending
   * - rtr_req_entry, rtr_rsp_entry
     - 4,000 cycles of west and local single-flit packets to one east
       output with slow credits, where the local input must get at least
       one packet in 25 (Entry into the mesh in the router document)

The link layer of the multi-socket bridge runs as two ``cz_sock_link``
ends, socket 0 (A) and socket 1 (B), joined by a PHY model
(``tb_sock_link`` at ``LINK_DELAY`` 8, ``tb_sock_link_d3`` at 3 and
``tb_sock_link_d1`` at 1). It is
written from "Two sockets" in the interface specification and the link
layer of "Multi-socket bridge microarchitecture", never from the RTL.

==================  ==========================================================================
model               what it does
==================  ==========================================================================
PHY                 carries each direction's flits and credits at least ``LINK_DELAY`` cycles,
                    in order, and holds a whole direction for 1 to 32 cycles at random. A
                    test can cut it, which loses every beat of both directions, or pace one
                    direction to one beat every 33 cycles
corruptor           puts flits of its own into a direction behind what the end sent
proxy home          drives REQ and RSP kinds 5 to 11, takes RSP kinds 0 to 4 with random
                    ready, holds 4 snoop trackers for a random time each and returns a line
                    credit when the answer to a REQ packet with data arrives
proxy agent         drives SNP and RSP kinds 0 to 4, takes RSP kinds 5 to 11 with random
                    ready, holds 48 request trackers for a random time each and answers
                    every REQ packet with data on RSP
scoreboard          a queue per stream of every packet the link took, in order
==================  ==========================================================================

A transmit stream presents a packet's flits back to back and starts a
packet only while its end is UP. The scoreboard expects every packet at
the far end's output of its stream, intact and in order. A packet taken
while both ends were not UP, or still on its way when either end left
UP, may be lost or cut short, but never changed, duplicated, reordered or
delivered in a later session. The testbench also checks at the ports:

* every flit an end sends: framing and flit count per kind, a REQ or SNP
  head and every RSP flit only with a credit counted from the far end's
  credits, at most 4 REQ packets with data open, nothing but CTRL outside
  UP, a LinkIdle after exactly 15 silent cycles and never 16 while UP, a
  LinkInit at least every 16 cycles in TRAINING, one round in all the
  LinkInits of a training, the first LinkInit with ``ack`` sent in the
  register cycle the first good LinkInit arrives, one LinkDown each time
  the end leaves UP and none when it leaves TRAINING, and in DOWN a
  LinkDown at least 64 cycles after the last one,
* every state change, CLOSING left only after both closed inputs were
  high, TRAINING entered again after TRAINING or UP only once a LinkDown
  or a LinkInit with ``ack`` clear came in since the end left, no credit
  returned outside UP, zero credit figures outside UP, MISMATCH only in
  TRAINING,
* at most 48 request trackers and 4 snoop trackers busy at the far end,
  RSP kinds 0 to 4 only to the proxy home and 5 to 11 only to the proxy
  agent, a waiting RSP flit held until taken,
* every ERR_LINK report (reason and line 0), the DOWNS and LINK_ERRS
  pulses against what the test expects, and 48, 4 and 2·``LINK_DELAY`` + 5
  credits at both ends once a test has drained.

Cycles are counted as in "Link-up and link-down" of the interface
specification, where a flit is sent a cycle before it is on
``o_sock_tx_*`` and received a cycle after it was on ``i_sock_rx_*``. A
LinkInit is judged in the state its end has in the cycle it is received,
and in TRAINING one received before the end's first LinkInit, or one with
``ack`` set that echoes another round, must be ignored.
From the LinkInits at the ports the testbench finds the cycle in which
each end goes UP, the later of the cycles in which it sent and received
one with ``ack``. It counts the far end's credits from that cycle, and
STATE must read UP in the next one.
Reset of one end holds LINK_CTRL.ENABLE low until a few cycles after the
reset, as the registers of that socket would, except in
sock_link_restart_enabled. The PHY model keeps its random holds at least
64 cycles apart, and the paced PHY of sock_link_credit_hold gives the
worst case that the interface specification allows, a hold of 32 cycles
after every beat. A cycle with credits alone counts as a beat received, so
the time-out is measured from the last beat. Each test prints the
PHY holds, lost and cut packets, peak tracker counts and how late STATE
was.

===============================  =========================================================================
test                             what it adds
===============================  =========================================================================
sock_link_random                 1,500 random packets on each of the 8 transmit streams, REQ with 0, 1,
                                 4 and 5 data flits, PHY holds
sock_link_random_slow            800 packets a stream with few gaps, ready at 30%, request trackers held
                                 up to 1,500 cycles, so all 48 request trackers, all 4 snoop trackers
                                 and all 4 line credits are taken at both ends (full build, as are all
                                 below but sock_link_random_d3 and sock_link_restart)
sock_link_random_d3              sock_link_random at ``LINK_DELAY`` 3
sock_link_random_d3_far          800 packets a stream at ``LINK_DELAY`` 3 with a PHY delay of 12, which
                                 must cost throughput only
sock_link_up_timing              A and B enabled 3 cycles apart at ``LINK_DELAY`` 8 without holds. B's
                                 first LinkInit, B's and A's LinkInits with ``ack``, STATE at A and B,
                                 A's first credit out and at B must be on the ports in cycles 3, 10, 13,
                                 20, 23, 21 and 29 after A's first LinkInit, which is the example in
                                 register cycles, then 48, 4 and 21 credits at both ends.
sock_link_rsp_rate               RSP alone from A once every credit is back, measured over 2,000 cycles,
                                 one flit every cycle
sock_link_rsp_rate_d3            the same at ``LINK_DELAY`` 3
sock_link_class_block            B's request trackers held, then its snoop trackers, its RSP consumers
                                 and its answers, so that REQ, SNP, RSP and the line credits of A run
                                 out in turn, while the other classes deliver 40 packets each
sock_link_timeout                B held in reset in traffic. STATE at A leaves UP 66 cycles after the
                                 last beat was on its receive port, with ERR_LINK reason 0, then both
                                 train again.
sock_link_restart                6 resets of A and B in turn in traffic, each shorter than the time-out,
                                 with a flit in the first cycle after each. The other end goes down with
                                 reason 1.
sock_link_restart_d3             the same at ``LINK_DELAY`` 3
sock_link_restart_enabled        8 resets with LINK_CTRL.ENABLE held high, so the reset end trains
                                 from its first cycle, and half of the first-cycle flits a good
                                 LinkInit with ``ack``, which the reset end must ignore. The link must
                                 come up again after each reset.
sock_link_enable_off             ENABLE = 0 at A in traffic, with the closed inputs held back 200 and
                                 250 cycles. B goes down with reason 2, A reports nothing, A stays DOWN
                                 and B TRAINING until A is enabled again.
sock_link_rule_credit            4 SNP heads from the corruptor with B's snoop trackers busy, which B
                                 takes, then a fifth. B goes down with reason 3, A with reason 2.
sock_link_rule_credit_rsp        the same with 21 RSP flits and B's RSP consumers not ready, then one
                                 more
sock_link_rule_data              a REQ data flit outside a packet
sock_link_rule_kind              a REQ head of kind 10 to 15
sock_link_rule_kind_rsp          an RSP head of kind 12 to 15
sock_link_rule_kind_ctrl         a CTRL flit of kind 3 to 15
sock_link_rule_count             a RemoteWriteLine with 2 data flits
sock_link_mismatch               another SOCK_BIT, then the same socket number, for 300 cycles each.
                                 MISMATCH, one ERR_LINK with reason 4 and one LINK_ERRS count at each end
                                 per training, no ``ack``, then the link comes up with the right straps.
sock_link_drop                   flits of every class from the corruptor at an end in DOWN, in TRAINING
                                 and in CLOSING, none delivered, credited or reported, and an end held
                                 in DOWN by ``i_train_ok`` with ENABLE at 1
sock_link_train_abort            B disabled after its first LinkInit and before A's reaches it, so A
                                 answers and sets ``ack`` in every later LinkInit, then B enabled
                                 again 40 cycles later. The link must come up.
sock_link_train_abort_twice      the same, but B trains again on A's first LinkInit, which reaches it
                                 after the first abort, and is disabled again after its next LinkInit.
                                 Enabled again, B waits in DOWN and its repeated LinkDown restarts A's
                                 training.
sock_link_cut                    the PHY cut in traffic for 300 cycles after both ends time out, so both
                                 LinkDowns of the time-outs and at least one repeated LinkDown of each
                                 end are lost. Once it is joined, both ends must be UP within
                                 64 + 8·(``LINK_DELAY`` + 2) + 40 cycles, with ERR_LINK reason 0 at
                                 each end only, and the traffic drains.
sock_link_cut_d1                 the same at ``LINK_DELAY`` 1
sock_link_credit_hold            B's direction paced to one beat every 33 cycles for 4,000 cycles while A
                                 sends plain requests, so B sends credits and LinkIdles only. A must
                                 see more than 64 cycles without a flit while UP, and neither end may
                                 leave UP.
sock_link_random_d1              sock_link_random at ``LINK_DELAY`` 1, where RSP has 7 credits
sock_link_rsp_rate_d1            sock_link_rsp_rate at ``LINK_DELAY`` 1
sock_link_restart_d1             sock_link_restart at ``LINK_DELAY`` 1
sock_link_rule_credit_rsp_d1     sock_link_rule_credit_rsp at ``LINK_DELAY`` 1, 7 RSP flits and one more
===============================  =========================================================================

Cover points
------------

The reference model counts named events at the ports and prints them as
``COVER name count`` at the end of each test. The testbenches have no SVA
cover property and no covergroup, so these counts are the cover points.

``dv/cover_points.sh`` reads the ``COVER`` lines of every test that passed
in the last run, from both simulators: the simulator's logs of
``make test`` of each build (``build/full/test`` and ``build/min/test``)
and Verilator's logs of ``make coverage`` (``build/coverage/full`` and
``build/coverage/min``). It fails when a point of the table below was hit
in neither, when no passed test of either simulator printed a cover point,
or when a word of the table's first column is not a cover name. CI runs it
after both the simulator's tests and coverage. ``make coverage`` also runs
it at the end, unless ``COVER_POINTS=0``. The report
(``build/coverage/cover_points.txt``) gives each point's hits in each
simulator and the first test that hit it, and it lists the names the model
counted that the table leaves out. The 7 by 7 and 8 by 8 tests run in the
simulator only, so their points
(``paths_counted`` or ``dead_router_junk_seen`` for example) are found in
the simulator's logs alone.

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
dir_dbe_dma_read_found,                    a DMA read or full-line write found a planted    top_dir_dbe_dma_k2
dir_dbe_dma_write_found                    directory error and ended in SLVERR
dir_dbe_dma_read_miss_slverr,              DMA reads, full-line writes and partial writes   top_dir_dbe_dma_k2
dir_dbe_dma_write_miss_slverr,             that missed beside a retired way ended in
dir_dbe_dma_partial_miss_slverr,           SLVERR, were logged once at node 0 and left
dir_dbe_dma_logged_at_port,                memory untouched
dir_dbe_dma_memory_untouched
dir_dbe_dma_read_hit_served,               DMA reads and writes that hit beside a retired   top_dir_dbe_dma_k2
dir_dbe_dma_write_hit_served               way were served
dir_dbe_dma_cleared_by_reset               DMA reads and writes served after reset          top_dir_dbe_dma_k2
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
sock_agent_req_gets,                       each REQ kind answered over RSP and checked      sock_agent_random_1
sock_agent_req_getm,
sock_agent_req_upgrade,
sock_agent_req_readonce,
sock_agent_req_amo,
sock_agent_req_writeline,
sock_agent_req_writepartial,
sock_agent_req_pute,
sock_agent_req_putm,
sock_agent_req_downgrade
sock_agent_error_answer                    an answer with ``err`` passed on                 sock_agent_data
sock_agent_snoop_invack,                   each snoop answer passed on to the network       sock_agent_random_1
sock_agent_snoop_recallack,
sock_agent_snoop_recalldata,
sock_agent_snoop_copyback,
sock_agent_snoop_data,
sock_agent_snoop_nocopy
sock_agent_copyback_dirty                  a dirty CopyBack sent as Data and CopyBack       sock_agent_random_1
sock_agent_snoop_answered_locally          a snoop answered while the link was not UP       sock_agent_link_down
sock_agent_invack_before_data,             InvAcks before and after the Data or Grant       sock_agent_acks
sock_agent_invack_after_data
sock_agent_link_down_in_traffic,           link down in traffic, closed, trained again      sock_agent_link_down
sock_agent_link_up_after_closed
sock_agent_unblock_in_closing              Unblock without RemoteUnblock after link-down    sock_agent_link_down
sock_agent_hand_back_pute,                 a grant made after link-down handed back with    sock_agent_link_down
sock_agent_hand_back_putm                  PutE, and with PutM and its data
sock_agent_hand_back_snoop                 a snoop answered from handed-back data           sock_agent_hand_back
sock_agent_reset_in_traffic                reset in traffic and recovery                    sock_agent_reset
sock_agent_first_cycle_flits               REQ and F flits in the first cycle after reset   every sock_agent test
sock_agent_trackers_all_busy               all 48 request trackers busy                     sock_agent_full
sock_agent_line_buffers_all_busy           all 4 line buffers busy                          sock_agent_data
sock_agent_snoops_16_open                  16 snoop queue entries open at once              sock_agent_snoops
sock_agent_unexpected_logged               unexpected messages logged and dropped           sock_agent_unexpected
sock_agent_same_line_open                  two trackers of one line open                    sock_agent_random_1
sock_agent_latency_measured                zero-load pipelines measured                     sock_agent_latency
sock_agent_rsp_back_to_back                waiting answers sent with no gap on RSP          sock_agent_latency
sock_agent_lowest_free_checked             tracker choice matched the model's lowest free   sock_agent_lowest_free
sock_agent_second_snoop_reported           second F message of an open home reported        sock_agent_second_snoop
sock_agent_snoop_home_reused               F message right after its home's answer left     sock_agent_second_snoop
sock_agent_error_repeated                  report sent with the held record of its run      sock_agent_error_burst
link_up                                    an end of the link went UP                       sock_link_random
link_idle_sent                             a LinkIdle sent                                  sock_link_random
link_classes_interleaved                   a head sent inside a packet of another class     sock_link_random
link_line_credits_used                     4 REQ packets with data open at once             sock_link_random
link_snp_trackers_full                     4 snoop trackers busy at the far end             sock_link_random
link_req_trackers_full                     48 request trackers busy at the far end          sock_link_random_slow
link_req_data_0,                           REQ packet delivered, by data flits              sock_link_random
link_req_data_1,
link_req_data_4,
link_req_data_5
link_rsp_home_delivered,                   RSP packet delivered to the proxy home and       sock_link_random
link_rsp_agent_delivered                   to the proxy agent
link_idle_credits_full                     48, 4 and 2·LINK_DELAY + 5 credits at both       every link test
                                           ends of an idle link
link_up_example_exact                      the link-up example's figures met                sock_link_up_timing
link_rsp_full_rate                         RSP alone carried a flit every cycle             sock_link_rsp_rate
link_others_flow_req,                      the other classes delivered while REQ, SNP,      sock_link_class_block
link_others_flow_snp,                      RSP or the line credits ran out
link_others_flow_rsp,
link_others_flow_line
link_down_timeout                          down after 64 silent cycles                      sock_link_timeout
link_down_restart,                         down on a LinkInit with ``ack`` clear, resets    sock_link_restart
link_reset_in_traffic                      of one end in traffic done
link_first_cycle_flit                      a flit in the first cycle after a reset          sock_link_restart
link_late_init_ignored                     a LinkInit of an earlier session ignored in      sock_link_restart_enabled
                                           TRAINING
link_down_linkdown,                        down on a LinkDown, CLOSING held over 20         sock_link_enable_off
link_closing_waited                        cycles by the closed inputs
link_down_rule_credit,                     down on each rule violation                      sock_link_rule_*
link_down_rule_credit_rsp,
link_down_rule_data,
link_down_rule_kind,
link_down_rule_kind_rsp,
link_down_rule_kind_ctrl,
link_down_rule_count
link_mismatch_sock_bit,                    MISMATCH for another SOCK_BIT and for the        sock_link_mismatch
link_mismatch_socket                       same socket number
link_drop_not_up                           flits dropped in DOWN, TRAINING and CLOSING      sock_link_drop
link_phy_hold                              the PHY held a direction                         sock_link_random
link_down_repeated                         a LinkDown repeated in DOWN                      sock_link_cut
link_cut_recovered                         UP again after a cut lost every LinkDown         sock_link_cut
link_credit_only_run                       over 64 cycles without a flit at an UP end       sock_link_credit_hold
sock_gets_meets_giveup                     the home socket's GetS served from the other     sock_remote_txn_k2
                                           socket's give-up buffer (FILL_S)
sock_giveup_7_met_snoop_0,                 a FwdGetS, FwdGetM or owner Recall for data      sock_giveup_snoop_k2
sock_giveup_7_met_snoop_1,                 that only a PutE (7), PutM (8) or Downgrade
sock_giveup_7_met_snoop_4,                 (9) in flight held
sock_giveup_8_met_snoop_0,
sock_giveup_8_met_snoop_1,
sock_giveup_8_met_snoop_4,
sock_giveup_9_met_snoop_0,
sock_giveup_9_met_snoop_1
sock_request_held_behind_giveup_7,         a request of the giving socket sent over the     sock_giveup_snoop_k2
sock_request_held_behind_giveup_8,         link only after the RemoteAck of its PutE,
sock_request_held_behind_giveup_9          PutM or Downgrade
sock_snoop_during_local_getm               a snoop arrived while a GetM was served inside   sock_snoop_behind_local_k2
                                           the snooped socket
sock_coarse_remote_upgrade,                a remote Upgrade granted without data, a home    sock_coarse_remote_k3
sock_coarse_home_getm,                     GetM and a remote GetM on a coarse entry with
sock_coarse_remote_getm                    the remote-socket bit
settled_up_held                            the link came up before the proxy home settled   sock_home_settled_open
settled_up_at_once                         the link came up idle, settled in that cycle     sock_home_settled_sleeper
settled_rose_link_up                       the proxy home settled with the link up          sock_home_settled_open
settled_rose_after_several                 it settled after two or more error-fill copies   sock_home_settled_open
                                           were open at once with the link up
settled_pipe_err,                          a request taken 1 to 8 cycles before the link    sock_home_settled_pipe
settled_pipe_served                        came up got an error fill, or was served over
                                           the link
settled_pipe_last_cycle                    a request taken in the last cycle before the     sock_home_settled_pipe
                                           link came up
settled_sleeper_down                       a sleeper got its error fill after the close,    sock_home_settled_sleeper
                                           with the link down
settled_sleeper_up                         the link came up with such a copy open           sock_home_settled_sleeper
settled_fill_held                          an error fill taken 500 or more cycles after     sock_home_settled_hold
                                           it was offered, with the link up
sock_stored_byte_read                      a tile's own byte of a line read back by a       sock_err_copy_lock_k8
                                           later tile
sock_no_credits_in_training                LINK_STATUS read in TRAINING with zero credits   sock_status_settle_k2
sock_training_while_copy_out               STATE read TRAINING after the far end read UP,   sock_status_settle_k2
                                           while an error-completion copy was out
sock_training_request_served               a remote request issued while STATE read         sock_status_settle_k2
                                           TRAINING served over the link without err
reset_on_held_l2_fill,                     reset asserted while the fabric held a fill,     top_reset_pins_k2
reset_on_held_l2_probe,                    probe, AW, W, AR, B or R that was not accepted
reset_on_held_mem_aw,
reset_on_held_mem_w,
reset_on_held_mem_ar,
reset_on_held_dma_b,
reset_on_held_dma_r
reset_on_l2_req_beat,                      reset asserted at an edge where a request,       top_reset_pins_k2
reset_on_l2_presp_beat,                    probe response, B, R, DMA AW, W or AR beat
reset_on_mem_b_beat,                       moved
reset_on_mem_r_beat,
reset_on_dma_aw_beat,
reset_on_dma_w_beat,
reset_on_dma_ar_beat
reset_in_apb_access,                       reset asserted in an APB access phase, in the    top_reset_pins_k2
reset_on_apb_pready_due                    cycle in which PREADY was due
reset_on_link_flit_due                     reset asserted as a LinkInit was due             top_reset_pins_k2
reset_one_cycle_in_traffic,                reset held one cycle, or several, in traffic     top_reset_pins_k2
reset_several_cycles_in_traffic
reset_first_cycle_request_done             request from the first cycle after reset done    top_reset_pins_k2
                                           after the commit
reset_registers_restored                   registers read back after a reset in traffic     top_reset_pins_k2
dma_first_cycle_accepted                   AR or AW offered in the first cycle after reset  top_reset_pins_k2
                                           accepted at once
=========================================  ===============================================  ========================

Entries marked "check" are also asserted directly by the test, which
expects that fill or probe at that step.

In the last CI run all 260 points of the plan were hit in at least one
simulator. In the earlier runs behind the coverage figures below, 139 of
the 140 points of the plan then were hit: 70 in both simulators, 39 in the simulator only and 30 in Verilator
only. The simulator ran only the tests that some point needs from it (the
7 by 7 and 8 by 8 tests with points, the tests at K = 3 and the
minimal build's DMA and AMO error tests), and Verilator did not run the
tests at K = 3, so most points seen in one simulator only come from a test
that the other did not run. ``race_probe_before_put_accepted`` was hit by
no test in those runs. The agent takes an eviction as soon as it has a
free writeback buffer, so the offsets of ``top_races_k2`` never brought a
forward to tile 0 while it still held the evicted line. The test now holds
the Put at the L2 port behind four busy writeback buffers (see "Tests")
and names the point in ``+cover=``. With ``make test TESTS=top_races_k2
SEEDS=2`` in each build, the simulator hit it in 24 of the 30 held rounds
with seeds 3, 1003 and 2003, where the forward came within the 393 cycles
that the Put waited. The same count was seen with seed 3 and ``+bp_all``
in the simulator (full build), and with seeds 3, 1003 and 2003 in Verilator
(full build, ``tb_top`` built with ``--binary --timing`` from
``dv/top/tb.f``). The coverage runs above have not been repeated since.
``paths_counted`` and ``model_checked`` were never printed before, because
their tests end without the environment's closing checks; both tests now
print their counts.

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

The script writes a makefile with one target per model and one per test,
and runs it with ``JOBS`` jobs, so a test starts as soon as its model is
built. The top-level models come first, because they take longest. A model
is named by a hash of its top module, the Verilator options and the
preprocessed source (``verilator -E``), so a testbench whose source is the
same in both builds (the memory bridge and NI tests) is built once, and a
model is built again only when its source or options change. The C++ is
compiled without optimization, except the per-cycle code of a model of
whole fabrics (``tb_top*``, and ``tb_sock_k2`` and the other two-socket
testbenches) that runs at least eight tests, which is compiled with -O1. On the
agent's model -O1 doubled the compile time and ran a test 3.5 times faster,
and a top-level test takes about a minute. Verilator's own library is
compiled once for each compiler and copied into every model, because it
took longer to compile than most unit models. The top-level models are
split into eight C++ files, whose compilers take their jobs from the same
makefile. At the end the script prints the wall and processor time of the
models and tests and of the merge.

Compiling the models is most of the processor time of ``make coverage``,
so two settings were measured on the 2 by 2 top-level model of the full
build before they were adopted:

* The unoptimized top-level models are compiled by clang where it is
  installed, and by g++ otherwise. clang took 238 s of processor time
  where g++ took 412 s, and the model ran a test 15% slower. The other
  models stay with g++, because clang is slow on the C++ coroutines that
  Verilator makes of the testbenches' tasks. It needed 371 s at -O1 for
  the top-level testbench's classes alone, and 276 s for the whole agent
  model at -O0, where g++ took 47 s.
* An optimized model splits Verilator's functions at 500 statements
  (``--output-split-cfuncs``). Its g++ compile fell from 764 s to 460 s,
  and the test ran as fast with the same counts.

The two compilers' models do not give exactly the same counts. On that
test 42 of 2,143 points had other counts, all in the AMO unit's datapath,
and no point changed between hit and missed.

A test passes as in the simulator flow, by exit status 0 and ``TEST
PASSED``. Only the points of passed tests are merged. The failure of a test
in the known-issues list is shown but not counted as a failure, and any
other failure fails the target. As in the simulator flow, ``KNOWN_TIMEOUT``
sets the wall-clock limit of such a test in seconds, which CI sets to one
minute.

Verilator keys each point by the parameter set of its module and by one
instance, so a router line run at K=2 and at K=4 would be two points. The
script takes both out of the keys before merging, and a point counts as
covered when any test of the build reaches it in any configuration. The
report (``build/coverage/full/summary.txt`` and the same for ``min``) gives
every RTL file, every unit and the whole RTL of the build, and the
annotated sources are in ``build/coverage/full/annotated``. A unit is the
set of files of one block: ``cz_agent*`` (agent), ``cz_amo`` (amo),
``cz_home*`` and ``cz_dir*`` (home), ``cz_mem`` (mem), ``cz_ni*`` (ni),
``cz_reach`` (reach), ``cz_rtr*`` and ``cz_route`` (rtr), ``rtl/io`` (iop),
``rtl/top`` (top), ``rtl/common`` and ``rtl/ram``.

``make coverage`` fails when the whole RTL of either build is below 90% of
lines or below 90% of branches.

Exclusions
~~~~~~~~~~

No RTL file or line is filtered. The coverage pragmas in the RTL
(``/* verilator coverage_off */`` to ``coverage_on``) surround code that
is not hardware or never runs in simulation, and each carries its reason
beside it. The following are left out of the figures, each with its
reason in the place where it is made.

==============================  ==================================================================
left out                        reason
==============================  ==================================================================
points outside ``rtl/``         testbench code is not measured (``dv/coverage.sh``)
every file under ``dv/``        the same reason. Verilator places no point in the testbench
                                (``coverage_off -file "dv/*"`` in a configuration file that
                                ``dv/coverage.sh`` writes), which makes the top-level models'
                                C++ about 5% smaller. No RTL file lies under ``dv/``
points of a failed test         a failed run says nothing about what the design did right
                                (``dv/coverage.sh``)
the 7 by 7 and 8 by 8 tests     Verilator needs more than 3 GB and many minutes to build a mesh of
                                49 or 64 nodes. Every RTL file they run is also run by the 2 by 2
                                and 3 by 3 tests and the unit tests (``dv/coverage_skip.list``,
                                one line per test)
the RAM's bit-flip backdoor     testbench code inside ``ifndef SYNTHESIS`` that the home tests and
                                top_dir_dbe_k2 use to plant RAM errors
                                (``rtl/common/cz_ram_sp.sv``, four blocks)
constant functions              ``bridge_at`` (``cz_fabric``), ``mesh_nodes`` (``cz_reach``) and
                                ``check_masks`` (``cz_dir_ecc_enc``) only compute parameters, so
                                they run while the design is elaborated and never in simulation
==============================  ==================================================================

Figures
~~~~~~~

The CI run of the landing that added the proxy home's take-back of
error-completion copies (``bash .ci/run`` on 8 cores, 824 passed, 0
failed) ran 520 tests in Verilator, the ones that CI gives Verilator, and
519 passed with the known issue ``sock_home_reset_stale_copy`` left out.
Its figures, with the exclusions above, are below, per unit from
``build/coverage/full/summary.txt`` and the same for ``min``.

=========  =======================  =======================  =======================  =======================
unit       full build, lines        full build, branches     minimal build, lines     minimal build, branches
=========  =======================  =======================  =======================  =======================
agent      99.1% (105/106)          100.0% (168/168)         99.0% (101/102)          100.0% (164/164)
amo        100.0% (20/20)           100.0% (30/30)           --                       --
common     100.0% (16/16)           100.0% (40/40)           100.0% (16/16)           97.5% (39/40)
home       98.1% (357/364)          97.1% (561/578)          91.9% (331/360)          91.1% (519/570)
iop        100.0% (92/92)           100.0% (164/164)         --                       --
mem        95.9% (47/49)            100.0% (66/66)           95.9% (47/49)            98.5% (65/66)
ni         100.0% (35/35)           100.0% (54/54)           100.0% (35/35)           100.0% (54/54)
ram        100.0% (8/8)             100.0% (16/16)           100.0% (8/8)             100.0% (16/16)
reach      100.0% (8/8)             100.0% (10/10)           --                       --
rtr        100.0% (52/52)           100.0% (94/94)           98.1% (51/52)            96.6% (85/88)
sock       99.5% (182/183)          99.7% (309/310)          98.3% (176/179)          99.0% (301/304)
top        98.1% (106/108)          100.0% (88/88)           98.2% (111/113)          96.7% (87/90)
all RTL    98.8% (1028/1041)        98.9% (1600/1618)        95.8% (876/914)          95.5% (1330/1392)
=========  =======================  =======================  =======================  =======================

Both builds are above 90% of lines and branches for all of the RTL and
for every unit. The lowest unit is the home in the minimal build, where
most of the branches not taken serve AMOs and DMA, which cannot reach
home in that build. The minimal build leaves ``cz_amo``, ``cz_iop`` and
``cz_reach`` out, so they have no figures there. The annotated
sources of a run are in ``build/coverage/full/annotated`` and
``build/coverage/min/annotated``.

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

Recall after a PutE crossing in top_put_cross_recall_k3
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With seed 13022 in the full build, ``top_put_cross_recall_k3`` missed the
cover point ``pute_crossing_fwdgetm_with_recall`` and every other check
passed. The test saw six crossings of each of its three kinds, and a
recall followed two of the PutM against GetM rounds and two of the PutE
against GetS rounds but none of the PutE against GetM rounds. The cause
has not been traced yet, so it is not known whether the recall came too
early or late for the testbench to count it, or did not come. Note that
the home's victim choice ties on a rotating pointer among the ways with
one recall target ("Directory and home microarchitecture", Victims), and
the test does not steer the pointer to the crossed line, so the miss can
recall another line of the set in every round of one kind. That points
to a gap in the stimulus, but it comes from reading the design document
and no run has confirmed it. The seed
stays in the suite as ``top_put_cross_recall_k3_seed13022``. It failed
in the same way when run on its own on that testbench. The top-level
testbench then gained the planting of directory errors, which changed
its random stream, and with it the seed passes (six, four and five
crossings, three, two and two of them with a recall, in the last whole
CI run). So it is no longer in the known issues list of the test
runner, and the README lists the weakness of the stimulus instead.

Runs
~~~~

Each batch below but the last four ran at nice 10 beside other jobs, with
a load average between 25 and 70 on eight cores, so the wall times are far
above what an idle machine needs. The last four, the reset tests, ran at
normal priority beside unit tests of the simulator. Every seed of a batch is the listed one plus 1000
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
   * - every top-level line at K = 2 and K = 3 without the lines that pin
       a seed, 45 lines
     - full
     - the simulator
     - 6
     - 45
     - all passed
     - 22 min
   * - the same
     - full
     - the simulator
     - 7 to 10
     - 180
     - all passed
     - 68 min
   * - the same
     - full
     - the simulator
     - 11 to 16
     - 270
     - 269 passed, ``top_put_cross_recall_k3`` with seed 13022 failed
     - 46 min
   * - the same, stopped part way
     - full
     - the simulator
     - 17 and 18
     - 48
     - all passed
     - 10 min
   * - top_reset_mid_k2, top_reset_pins_k2, top_reset_pins_long_k2
     - full
     - the simulator
     - 4
     - 15
     - all passed
     - 3 min
   * - the same
     - min
     - the simulator
     - 4
     - 15
     - all passed
     - 1 min
   * - top_reset_pins_k2
     - full
     - the simulator
     - 5 to 16
     - 12
     - all passed
     - 3 min
   * - the same
     - min
     - the simulator
     - 5 to 16
     - 12
     - all passed
     - 2 min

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

The reset batches used the test runner in the same way, once for each
build, with ``BUILD`` and ``SIM_DEFINES`` set as ``make test`` sets them.

.. code-block:: sh

   TESTS='^top_reset' SEEDS=4 JOBS=5 dv/run_tests.sh
   TESTS='^top_reset_pins_k2 ' SEEDS=16 SEEDS_FROM=5 JOBS=3 dv/run_tests.sh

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

The later top-level batches of the full build ran one seed at a time, as
below with S from 6 to 18, so that every seed covers all 45 lines. Seed 6
ran with ``JOBS=2``. From seed 7 on two such batches ran side by side with
``JOBS=1``, one on the odd and one on the even seeds, so that neither job
waits for the longest test of a seed. The load average was between 16
and 30 during these batches. The pattern leaves out the pinned
lines, whose further seeds would repeat those of the line they pin, and
these batches ran on the testbench with every change above.

.. code-block:: sh

   T='^top_[^ ]*_k[23] +[^ ]+ +tb_top(_k3|_k2_d64|_k3_d64)? '
   make test BUILD=full OUT=build/sweep/top_full_sS TESTS="$T" SEEDS=S SEEDS_FROM=S JOBS=1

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

* in the simulator, seeds 19 and 20 and most lines of seeds 17 and 18 of
  the top-level tests at K = 2 and K = 3 in the full build and seeds 6 to 20 of them in the build without
  options, seeds 6 to 20 of the unit tests of the build
  without options (they have seeds 1 to 5, and ``agent_err_same_cycle``
  has none), and every 7 by 7 and 8 by 8 test (``ft_*``, ``mesh8_*``,
  ``top_*_k7``, ``top_*_k8``), none of which ran with the last changes to
  the top-level testbench;
* in Verilator, every unit other than home, the top-level tests other than
  the three above, the home tests of the build without options, and
  home_victim_b2b, home_random_full, home_random_coarse and
  home_random_amo_bp. The 7 by 7 and 8 by 8 tests do not run in Verilator
  at all (``dv/coverage_skip.list``).

Note that ``dv/coverage.sh`` takes ``SEEDS`` but not ``SEEDS_FROM``, so a
Verilator batch always runs the listed seed and seeds 1 to N again.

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

All eleven properties are proved for all time by induction of depth 1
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
                           pointers of the five-way arbiters and the port phase
                           counter are below 5
markers                    A and B are at the positions counted and in no
                           other slot, and A's stored head, tail and
                           destination match the flit
tracking                   the flags of A and B are consistent, and while B is
                           still to come after a non-tail A, A's input VC keeps
                           A's output VC and only B can be sent on it
next turn                  a VC that has waited ``w`` cycles holds a flit, and
                           its next turn is less than ``5 * NUM_VC - w`` cycles
                           away. For a packet or single flit on the local input,
                           ``w`` counts only the cycles after its entry wait has
                           run out.
entry wait                 the entry wait counter of a local VC equals its wait,
                           up to 15, while it bids for the switch, and is zero
                           otherwise
=========================  =====================================================

The invariants read the environment's own counters and the router's
internal registers, so they exist only in the proof. The properties are
immediate assertions, which makes each step of the induction check its
own state, and they are checked in reset cycles as well, so that a reset
inside the induction window does not remove a step's hypothesis. A planted
fault in a copy of the router (a Y hop allowed on either VC) made the
induction of ``req_ind`` end undecided on the invariant, which ``make
formal`` counts as a failure.

The grant bound did not hold before the allocators gave each input VC its
turn (see "Router microarchitecture", section Allocation). A bounded check
of the earlier router (abc bmc3 on the grant bound alone) failed at step 12
on the request router, also with the heads on mesh inputs kept from turning
back. A single-flit packet on the south input asked for north and west in
turn, as its preferred port lost and regained its free VC, and each time it
came back, that output's pointer had passed the south input. Limited to VCs
that hold an output VC, the check failed at step 13. A packet on the west
input that held the local output lost the input arbiter to the other VC of
its port whenever that VC could move, and the local output's pointer passed
the west input in those cycles. In both traces the VC waited 10 cycles. No
simulation had shown it, although ``cz_rtr_sva`` checks the same bound in
every router, mesh and top-level test.

With the turns, the two invariants above close the induction. They follow
the argument of the router document: a ready VC is granted in its turn, so
its wait and the distance to its next turn add up to less than one turn of
``5 * NUM_VC`` cycles. A planted fault in a copy of the router, with the
port phase counter held at zero, makes the proof fail (see Results).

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
tiles live. Nodes 2 and 3 belong to coarse group 0 with the tiles but lie
outside the 2 by 2 mesh, and each of them may be live or dead. The stream
ready inputs are free.

A run from reset spends its first cycles on the init sweep and on filling
the directory. In the 12 cycles that an earlier version of this proof
reached, the home sent no forward and no Inv. The proof therefore starts
from any directory that the entries' own rules allow, with the tiles in
states that agree with it and no transaction in flight. The home has a
parameter ``INIT_SWEEP``, which is 1 in the shipped design and 0 in the
proof, so the array keeps what the proof puts in it. The environment
chooses set 0 (row 0 of bank 0) in the cycle after reset, because in the
reset cycle the row write register of pipeline cycle 6 has no value yet and
may write the array. Each line is either absent or held in a way of its
own, the other ways are invalid, and the tiles' states must fit the entry:

=========  ========================  ==========================
entry      first tile                other tile
=========  ========================  ==========================
absent     I                         I
O          E or M                    I
S1         S or I                    I
S2         S or I                    S or I
C          S or I                    S or I
=========  ========================  ==========================

The first tile is the one that pointer 0 names, and either tile for an
absent or coarse entry. A tile in I that the entry still names has dropped
its copy silently. Pointers past the ones in use are zero, as the home
writes them, the check bits are those of the entry, and a coarse entry
names group 0 alone. With two tiles and four pointers the home never makes
a coarse entry itself. In the product a fifth sharer does, and the sharers
may drop their copies later, which leaves an entry like this one. The
start has no transaction in flight, no other line in set 0 and no retired
way.

Every task runs the home with its four sharer pointers. An earlier cover
task gave the home a single pointer, so that it made coarse entries
itself. The free start supplies coarse entries now, and the home has no
such parameter any more. One pointer would add no case
that the properties can see within depth 10. A request that turns an
entry coarse sends the same messages as one that adds a pointer, and only
the next transaction on its line reads the coarse entry, which lies past
that depth.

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
                           GetM or Upgrade in progress. The count is at most
                           the live nodes of group 0 other than the requester.
live targets               forwards, Invs and Recalls go to live nodes and never
                           to the requester, forwards go to a tile, and Invs and
                           Recalls stay inside group 0
no error                   the home logs no unexpected message
=========================  =====================================================

The bound on the count and the limits on the targets hold only for this
small system, so ``cz_home_sva`` has no counterpart of them.

The properties are checked by bounded model checking from this start
(smtbmc with Bitwuzla in ``bmc``, abc bmc3 in ``bmc_long``). The home
takes the requests of a line one at a time, so a grant and its Invs belong
to one transaction, which runs from the request
to the requester's Unblock, and from the free start that transaction can
begin in the first cycle after reset whatever entry it finds. The cover
traces give its length, counting cycle 0 as the reset cycle:

* The earliest request is offered, and taken, in cycle 1.
* A FwdGetM names a new writer in cycle 6 (``c_owner_moves``).
* A GetM to a line that the other tile shares sends MemRead with one
  acknowledgement and then the Inv, which leaves in cycle 8 at the
  earliest, and the requester's Unblock is in cycle 9, where the count is
  compared (``c_acks_settled``).
* An Upgrade to a coarse line whose group is all live, which the home
  treats like a GetM, sends MemRead in cycle 6 and its three Invs in
  cycles 8 to 10, and the Unblock is in cycle 11 (``c_three_acks``).

The environment offers a request in the cycle in which it chooses it, and
an Unblock can follow the last Inv in the next cycle, so these are the
shortest sequences that the home allows. A run of depth N checks every
behaviour up to cycle N-1, so a slower sequence is checked only as far as
it gets by then. The default task ``bmc`` runs to depth 10 (cycles 0 to
9), which holds every grant of a first transaction on a line and the whole
of a GetM or Upgrade with one Inv when nothing stalls it, including one
from a coarse entry with a dead node. Task ``bmc_long`` runs to depth 12,
which also holds the three-Inv sequence. It takes far longer than CI
allows and is outside the default set, like ``cover_long``, which adds
``c_three_acks`` to the covers (see Results). Neither depth holds two
transactions on one line one after the other, such as a request that
waits behind another and replays, or a Put that crosses a forward. Those
races are checked in simulation only, by ``cz_home_sva`` in home_races and
the random tests.

The cover task runs to depth 10, is in the default set, and passes only
when every cover is reached:

========================  =====  ================================================
cover                     cycle  event
========================  =====  ================================================
``c_coarse_dead``         5      a GetM or Upgrade invalidates a coarse entry
                                 whose group has a dead node
``c_owner_moves``         6      a FwdGetM hands a write permission to the other
                                 tile
``c_inv_sent``            8      an Inv leaves the home
``c_acks_settled``        9      a requester that was promised one
                                 acknowledgement sends its Unblock
``c_coarse_settled``      9      the requester of ``c_coarse_dead`` sends its
                                 Unblock
``c_three_acks``          11     a requester that was promised three
                                 acknowledgements sends its Unblock (only in
                                 ``cover_long``)
========================  =====  ================================================

The cycle is the earliest one in which the cover can be reached, as the
cover run found it.

The home unit's tests home_random_dead and home_random_coarse reach the
coarse and dead-node cases in simulation as well, where ``cz_home_sva``
checks the counts.

Reachability wave
~~~~~~~~~~~~~~~~~

``formal/reach/reach.sby`` is described in "Reachability wave", section
Proof. Both of its tasks are in the default set.

FIFO head register
~~~~~~~~~~~~~~~~~~

``formal/fifo/fifo_head.sby`` drives a ``cz_fifo`` with ``HEAD_REG`` set
and one without it (4 bits wide, 3 deep) from the same inputs after a
reset cycle. Ready, valid and the count must match in every cycle, and the
flit must match while it is offered, since the slots of the two copies
start with values of their own. The ``bmc`` task checks this to depth 16
(36 s of wall time beside a synthesis run). Induction does not close,
because the top cannot see the pointers to exclude the states that reset
never reaches, so the check is bounded. A planted fault that took the
next slot instead of the incoming flit when the buffer held one flit
failed at step 3. The ``cover`` task reaches a full buffer that takes and
gives a flit in the same cycle. In simulation the assertion
``a_head_copy`` checks that the copy equals the slot it stands for.

Round-robin arbiter
~~~~~~~~~~~~~~~~~~~

``formal/arb/arb.sby`` drives ``cz_rr_arb`` and a reference model
(``cz_rr_arb_ref``) from the same inputs at sizes 1, 2, 3, 5, 8 and 56, the
last being the tracker count of the proxy home and the widest use of it. The
reference scans for the first request at or after its pointer and wraps
around to index 0. After a reset cycle, the grant, its index and the valid
bit must match at every size in every cycle. The ``prove`` task proves this
for all time with abc pdr in about 2 s. K-induction does not close, because
the top cannot see the arbiter's pointer, and a wrong pointer stays hidden
for as long as no request is set. A planted fault that held the pointer at
0, so that the lowest request always won, failed at step 2 at every size
above 1. The ``cover`` task reaches a grant below the pointer at every size
above 1, which takes two cycles after reset.

Link layer
~~~~~~~~~~

``formal/sock_link/sock_link.sby`` joins two ``cz_sock_link`` ends
(sockets 0 and 1) at ``LINK_DELAY`` = 1, where the RSP buffer has 7 slots,
through a model of the PHY. Each direction of the model is a FIFO of two
beats, a beat being one cycle's flit and credits, and a free stall input
holds a whole direction back for as long as the FIFO has room, so the
model never drops, duplicates or reorders a beat. The credit counts are
the package's (48, 4 and 7, and 4 line credits).

Every stream source, RSP consumer and credit return is a free input. A
source sends packets of its own kinds with the right flit count, starts a
packet only while its end is UP, and may change the flit it offers before
the link takes it. REQ and SNP credits come back only for trackers that
the far part holds, and line credits only for REQ packets with data in
flight. A part reports closed only between packets. Only the payload bits
that the link reads cross the harness, and two marker bits in
payload[127:126]. Each stream task watches one stream of end 0. Its source
may mark one flit A while both ends are UP, and one later flit B while
both have stayed UP since A. The properties are:

======================  ==========================================================================
property                holds
======================  ==========================================================================
``a_credit``            every send count stays within its figure and is never spent at zero
``a_arrive``            no credit arrives at a full send count
``a_owed``              owed and given-out credits stay within the figure, and the RSP buffer is
                        never written when full
``a_line``              line credits stay within 4 and are never spent at zero
``a_phy``               the PHY model never overflows
``a_rules``             no flit breaks a rule of the link at either end
``a_once``              A and B each leave end 1 at most once, and only after they entered
``a_order``             B never leaves before A while both ends stay UP
``a_kept``              while both ends stay UP, A and B are each held exactly once on the way
                        (end 0's transmit register, the PHY, end 1's receive register or RSP
                        buffer) until they leave
======================  ==========================================================================

The default tasks prove these for all time by k-induction of depth 2 over
one session of the link. Both ends leave reset together, ENABLE and the
training condition stay set, and the PHY never holds a direction back long
enough to time the link out, so the link trains once and stays up. The
``credits`` task holds the first six properties, and ``req``, ``snp``,
``rsph`` and ``rspa`` the last three for their stream. The induction needs
these invariants, which the tasks assert as well:

* Both ends are in training round 1, and every LinkInit on a path carries
  round 1, and ``echo`` 1 when its ``ack`` is set. An end in TRAINING that
  has not yet sent its LinkInit has none on its path, and the other end
  is neither UP nor holding a good LinkInit from it.
* An end in DOWN is there only after reset, with the flag that the far
  end has left set, so it never waits for the far end and sends no
  LinkDown.
* Each direction is a path from the far end's receive register through the
  PHY to the sending end's transmit register. Nothing credited is on a path
  from an end that is not UP, and nothing credited goes to an end that is
  not UP.
* While an end is UP, or has sent its ``ack``, and the other end is not UP,
  a LinkInit with ``ack`` set from it is on the path ahead of every credit,
  and a LinkInit with ``ack`` clear never follows one with ``ack`` set.
* For each class and direction, the credits the receiver has given out
  equal those on the way back, plus the sender's count, plus the flits on
  the way that spend one. Owed, given-out and held (trackers or buffer
  slots) add up to the class figure, and line credits and REQ packets with
  data in flight add up to 4.
* The flits of each class on a path follow the packet rules from the
  receiver's open packet on, and end in the sender's and the source's
  packet state.
* A and B are each on the path or in the RSP buffer until they leave, A
  ahead of B, and an RSP flit's part agrees with its packet's head.

The ``cover`` task must reach A and B through end 1 on the same
environment. Outside the default set, the ``_pdr`` and ``_bmc`` tasks drop
the invariants and let ENABLE, the training condition and the closed
signals change freely, so the link goes down and trains again, and
``cover_long`` reaches A after a link-down. ``credits_bmc`` found the two
faults of training that the rounds in LinkInit and the wait for the far
end now prevent (see Results).

The ``retry`` task proves the recovery rule on one end's state machine
(``cz_sock_link_ctrl``) alone, with every input free, by k-induction of
depth 3. A model beside it keeps whether the far end has shown that it
left, from the CTRL flits received, and counts the cycles of waiting since
the last LinkDown. The properties are:

========================  ========================================================================
property                  holds
========================  ========================================================================
``a_down_when``           a LinkDown leaves only as the end leaves UP or while it waits in DOWN
``a_down_repeated``       a waiting end sends a LinkDown in its 64th cycle of waiting at the latest
``a_run_max``             no end waits 64 cycles without a LinkDown
``a_down_ends_training``  a LinkDown received in TRAINING sends the end to DOWN
``a_waiting_quiet``       a waiting end stays in DOWN
``a_far_left``,           the state machine's flag and silence counter agree with the model
``a_run_counted``         (the invariants of the induction)
========================  ========================================================================

``cz_sock_link_sva`` holds the same properties at one end (credit counts
kept from the ports, every flit taken while UP on the link in the next
cycle, every credited flit that arrives passed on unless the link goes
down on it, the RSP buffer's order, the time-out counted from the last
beat with a flit or credits, and the LinkDown repeated in DOWN) and runs
in every simulation that contains the link.

Snoop queue of the proxy agent
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``formal/sock_snoop/sock_snoop.sby`` proves that the proxy agent's snoop
queue (``cz_sock_snoop``, 64 entries, one per home node) always sinks. The
queue runs alone with every input free, except that answers from the link
arrive as whole packets while the link is UP. Each property counts the
cycles in which one job has waited while the path it needs was ready all
along (SNP and class R for the queue head, class R for the others), with
the link state unchanged, and the count must stay below its bound:

==============  ======  =====================================================================
property        bound   job
==============  ======  =====================================================================
``a_engine``    12      the answer engine is back to idle: its entry read and at most two
                        messages of five flits (Data and CopyBack of a FwdGetS)
``a_answer``    14      a captured answer is relayed
``a_head``      14      the head of the arrival queue leaves it, to SNP while the link is
                        UP and to the engine while it is not
``a_down``      12      while the link is not UP and entries are open, the engine answers
                        one of them
==============  ======  =====================================================================

An entry therefore leaves the queue within 14 cycles per entry ahead of it
while SNP and class R drain, so within 64 x 14 cycles at most. The four
default tasks prove one bound each for all time by abc pdr. Each bound is
the smallest that holds: with one cycle less, abc pdr finds a trace, for
the engine a CopyBack answer that keeps it busy for 11 cycles (step 17).
The ``cover`` task is
outside the default set, because each step of it takes the solver about a
minute with the 64-entry queue. It reached a head wait of 3 cycles in step
7 and a link-down wait of 3 in step 8 after 2.5 minutes, and was stopped
there.

Results
~~~~~~~

The router and reachability figures below are from one ``make formal`` run
(3 tasks at a time) on a shared machine while other jobs kept it at a
load average of 40 to 60 on eight cores, so the wall times are several
times what a quiet machine needs. That run took 996 s of wall time and
631 s of processor time. The two home rows of the default set are from a
later run of the home tasks alone (``FORMAL_JOBS=home FORMAL_PROCS=2 make
formal``, 683 s of wall time) at a load average of 16 to 20, after ``bmc``
moved to Bitwuzla. The long home tasks ran with ``sby -f home.sby TASK``
at a load average of 40 to 70. The processor time of each task, summed over its
processes, is the closer guide to a quiet machine. With the machine nearly
idle, the earlier home task (from reset, to depth 12) took 319 s of wall
time, about 190 s of it in elaboration, which every home task repeats. The two router rows are from a later run of the router job alone
(``FORMAL_JOBS=rtr_prop FORMAL_PROCS=2 make formal``, 267 s of wall time)
at a load average near 50, after the grant bound joined the proof.

.. list-table::
   :header-rows: 1
   :widths: 24 30 22 24

   * - job and task
     - properties
     - engine and result
     - wall time (processor time)
   * - ``rtr_prop.sby`` req_ind
     - the eleven properties with the grant bound, and the invariants,
       request router
     - smtbmc with Bitwuzla, induction of depth 1, proved
     - 131 s (68 s)
   * - ``rtr_prop.sby`` rsp_ind
     - the same, response router
     - smtbmc with Bitwuzla, induction of depth 1, proved
     - 267 s (194 s)
   * - ``home.sby`` bmc
     - single writer, acknowledgement count, live targets, no error, from the
       free start
     - smtbmc with Bitwuzla, depth 10 reached
     - 683 s (639 s)
   * - ``home.sby`` cover
     - the five covers of the default run
     - smtbmc with Bitwuzla, all reached by cycle 9
     - 402 s (352 s)
   * - ``reach.sby`` prove
     - the reachability wave against path existence
     - smtbmc with Yices, induction of depth 8, proved
     - 238 s (39 s)
   * - ``reach.sby`` cover
     - a finished wave
     - smtbmc with Yices, reached
     - 159 s (20 s)

The link rows below are from one run of the link job alone
(``FORMAL_JOBS=sock_link FORMAL_PROCS=1 make formal``, one task at a time,
156 s of wall time and 115 s of processor time) at a load average of 30 to
50. The default tasks read the word-level model, and only the abc tasks
outside the default set map it to gates (techmap), which their AIGER model
needs. Most of a task's time was spent in Yosys, so the mapping had taken
four fifths of it. Without it the req task took 16 s of processor time
instead of 84 s. The model has no cell that can make an x bit, so both
models hold the same behaviour, and a planted fault that kept a credit
after it was spent still failed the credits task, in the induction step.

On the gate-level model, in runs side by side on the same day, the
engines compared as follows (processor time). The proofs took the same
time on Bitwuzla and Yices, about 4 s of each in the solver, and Boolector
took longer. The cover task took 255 s on Bitwuzla, 62 s on Yices and 75 s
on Boolector, so it runs on Yices.

.. list-table::
   :header-rows: 1
   :widths: 24 30 22 24

   * - job and task
     - properties
     - engine and result
     - wall time (processor time)
   * - ``sock_link.sby`` credits
     - the six credit, buffer and rule properties and the invariants, one
       session
     - smtbmc with Bitwuzla, induction of depth 2, proved
     - 36 s (17 s)
   * - ``sock_link.sby`` req, snp, rsph, rspa
     - A and B on one stream each, with the invariants, one session
     - smtbmc with Bitwuzla, induction of depth 2, all proved
     - 26, 25, 24 and 26 s (21, 19, 19 and 20 s)
   * - ``sock_link.sby`` cover
     - A and B through end 1
     - smtbmc with Yices, reached in step 16
     - 18 s (14 s)
   * - ``sock_link.sby`` retry
     - the recovery rule of one end's state machine, with its invariants
     - smtbmc with Bitwuzla, induction of depth 3, proved
     - 4 s (1 s)

After the recovery rule was added, the link job ran again two tasks at a
time, in 790 s of wall time at a load average of 30 to 65. All seven
default tasks passed, with processor times of 45 s (credits), 78, 82, 82
and 80 s (req, snp, rsph, rspa), 254 s (cover, reached in step 16) and
1 s (retry), 622 s in all against 560 s for the six tasks before.

The snoop queue rows are from one run of its job alone
(``FORMAL_JOBS=sock_snoop FORMAL_PROCS=1 make formal``, 44 s of wall
time).

.. list-table::
   :header-rows: 1
   :widths: 24 30 22 24

   * - job and task
     - properties
     - engine and result
     - wall time
   * - ``sock_snoop.sby`` head
     - ``a_head``
     - abc pdr, proved
     - 12 s
   * - ``sock_snoop.sby`` answer
     - ``a_answer``
     - abc pdr, proved
     - 10 s
   * - ``sock_snoop.sby`` engine
     - ``a_engine``
     - abc pdr, proved
     - 10 s
   * - ``sock_snoop.sby`` down
     - ``a_down``
     - abc pdr, proved
     - 12 s

These tasks are outside the default set:

.. list-table::
   :header-rows: 1
   :widths: 24 30 22 24

   * - job and task
     - properties
     - engine and result
     - wall time (processor time)
   * - ``sock_link.sby`` credits_bmc
     - the credit, buffer and rule properties with the link going down and
       training again
     - abc bmc3, no failure up to step 23 on the RTL with the recovery
       rule, stopped at a 30-minute limit in step 24. The repeated LinkDown
       needs 64 cycles of waiting and lies beyond that depth, but a
       LinkDown that ends a training is within it.
     - 1,800 s (engine 907 s to step 23)
   * - ``sock_link.sby`` req_bmc
     - A and B on the REQ stream with the link going down and training
       again
     - abc bmc3, no failure up to step 27, stopped at the time limit, not
       rerun since an end ignores late LinkInits
     - 1,320 s (over 800 s)
   * - ``sock_snoop.sby`` cover
     - a long wait of each of the four kinds
     - smtbmc with Bitwuzla, head and link-down waits reached in steps 7
       and 8, stopped there
     - 2.5 min
   * - ``sock_link.sby`` _pdr tasks
     - as the default tasks, with the link going down and training again
     - abc pdr, no answer, not rerun on the final harness
     - stopped after 3 to 12 minutes
   * - ``rtr_mesh8_long.sby``
     - credits never overflow, no buffer overflow, node 27 of 8 by 8
     - abc pdr, proved in an earlier run, not rerun since the turns were
       added
     - 41 min (6 min)
   * - ``home.sby`` bmc_long
     - as bmc, to depth 12
     - abc bmc3, no failure to depth 11, stopped in depth 12
     - 42 min (about 38 min)
   * - ``home.sby`` cover_long
     - the six covers
     - smtbmc with Bitwuzla, all reached, ``c_three_acks`` in cycle 11
     - 824 s (534 s)

Before the rounds, ``credits_bmc`` failed twice in step 15, each time on a
rule violation between two ends that had come UP in different sessions.
In the first trace an end left TRAINING after its ``ack`` had gone out and
sent a LinkDown, the other end came UP on that ``ack``, left again, and
later took the old LinkDown as the sign that the first end had left its
later session. In the second an end came UP on an ``ack`` to a training
that the other end had already left. LinkDown is now sent only on leaving
UP, an end that left TRAINING also waits for the far end, and an ``ack``
must echo the receiver's own round. The ``_pdr`` tasks ran on an earlier
harness in which the count of A and B was left undriven, because a
reference into a generate block that ``LINK_DELAY`` = 1 leaves out made the
front end drop the whole block without a warning, so their runs count for
nothing. They were stopped without an answer and not rerun.

Other runs belong to the grant bound. Before the turns were added,
bounded checks of the grant bound alone (abc bmc3) failed on the request
router at step 12, and at step 13 when limited to VCs that hold an output
VC, as the Router section describes. On the response router the same
check found no failure up to step 21 and was stopped in step 22 after 10
minutes, about where a wait of 20 cycles could first fail. After the
turns were added, the same check on a copy of the router whose port phase
counter stays at zero, so that only the local input has turns, failed at
step 12 (509 s of wall time, 116 s of processor time), where a single-flit
packet on the south input had waited 10 cycles.

The home tasks are the only bounded tasks of the default set. Depth 10
holds a whole GetM or Upgrade with one Inv from the free start, up to the
Unblock where the acknowledgement count is compared, and every grant of a
first transaction on a line (see Home). The three-Inv sequence needs depth
12, the depth of ``bmc_long``, which was stopped after it had cleared
depth 11, so the Invs of that sequence were checked against their count
but the Unblock that closes it was not. Two transactions in a row on one
line lie beyond both depths, and the start has no transaction in flight,
so the races between requests on a line rest on simulation. Each further cycle
costs several times the one before. In the default task the solver had
cleared cycles 0 to 8 after 353 s and cycle 9 after about 580 s, after
99 s of elaboration, so ``bmc`` is still the longest task of the default
set.

The engine of ``bmc`` was chosen by running the task with each candidate
on one core (``sby -f home.sby bmc`` on a copy of the job with its engine
line changed), with the harness as it stands, at a load average of 16 to
20. The smtbmc rows ran without the techmap pass, and the solver-only rows
ran the solver on the model of an earlier run.

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - engine
     - result
     - wall time (processor time)
   * - abc bmc3 (the earlier engine)
     - depth 10 reached
     - 1069 s (791 s), and 859 s (783 s) in a second run
   * - abc bmc3 with CaDiCaL (``-c``)
     - depth 10 reached
     - 798 s (779 s)
   * - abc bmc3 with Glucose (``-g``), solver only
     - stopped in cycle 9
     - cycle 8 cleared after 268 s against 128 to 160 s for abc's own
       solver, stopped after 657 s
   * - smtbmc with Yices
     - stopped in cycle 9
     - cycle 8 cleared after 484 s of solver time, stopped after 1078 s
   * - smtbmc with Bitwuzla
     - depth 10 reached
     - 700 s (646 s), and 683 s (639 s) in the run of the table above
   * - smtbmc with Bitwuzla, solver only
     - depth 10 reached
     - 592 s

Bitwuzla's solver takes about as long as abc's. The time is saved before
it, because smtbmc reads the word-level model, and the task needs neither
the techmap pass nor the AIGER export. Its elaboration takes about 100 s
where abc's took 320 to 440 s. ``bmc_long`` stays on abc bmc3 and keeps
the techmap pass, without which the AIGER export stops on undefined bits.
It was not compared with Bitwuzla at depth 12.

A planted fault in a copy of the home, which left the requester in the
acknowledgement count, made ``bmc`` fail ``a_ack_count`` in cycle 6, after
239 s of wall time with Bitwuzla and 406 s with abc bmc3. Its trace
starts from a coarse entry whose group has nodes 2 and 3 dead, and tile
0's GetM promises two acknowledgements where only tile 1 can answer.

The checkers ran in the simulator with ``make test TESTS='rtr|home'
JOBS=2`` (49 tests, all passed, 174 s of wall time), after the home gained
its pointer parameter, and again with ``make test TESTS=home JOBS=1`` (32
tests, all passed) after it gained ``INIT_SWEEP``. After the router's turns
were added, ``make test TESTS='rtr|mesh' JOBS=2`` ran 35 tests, all passed,
in about 14 minutes of wall time at a load average near 50, with
``cz_rtr_sva`` bound into every router.

Netlist simulation
------------------

The netlist test runs the synthesized 2 by 2 mesh under the top-level
testbench. It takes the netlists that the layout of the mesh is built
from, written by the synthesis step of ``make pnr-mesh2``: ``cz_fabric``
with K = 2 and 64 directory sets per slice and its four tiles as black
boxes, and one netlist of each kind of tile with its units kept as modules
of their own, all at ASAP7's slow corner. Each box is named by the tile's
parameters (``cz_tile__<hash>``), so the three kinds stay apart:

=====================  =================  =================================
kind                   tiles              parameters
=====================  =================  =================================
bridge and I/O         node 0             ``IS_BRIDGE=1 IS_IO=1 IS_SOCK=0``
bridge and socket      node 1             ``IS_BRIDGE=1 IS_IO=0 IS_SOCK=1``
bridge                 nodes 2 and 3      ``IS_BRIDGE=1 IS_IO=0 IS_SOCK=0``
=====================  =================  =================================

When the test is built, each kind's ``cz_tile`` is renamed to its box, and
its other modules take the box name as a prefix, because every tile
netlist has its own ``cz_rtr``, ``cz_ni`` and ``cz_home``. The fabric's
own top is renamed ``cz_fabric_netlist``. The files that are simulated are
thus the files that go to layout, under new module names only. They are
simulated with the PDK's Verilog models of the standard cells (the RVT
files in ``$FLOW_HOME/platforms/asap7/verilog/stdcell``) with their
specify blocks turned off, so the run has no delays, and with the
project's own models of the RAM macros in ``rtl/ram``.

``tb_top_gl`` instantiates ``tb_top`` as it stands, so the L2, memory, DMA
and APB models, the reference model and the test sequence are those of the
RTL tests. Synthesis keeps the top's port names but flattens every
unpacked array and struct into one vector, with element 0 in the high bits.
For example ``i_l2_req`` becomes ``[739:0]``, with tile 0's request in bits
739 down to 555. We map the vectors back by hand in ``dv/top/cz_fabric_gl.sv``,
a module named ``cz_fabric`` with the RTL's ports that instantiates the
netlist. The wrapper stops the elaboration for any size other than K = 2
and 64 sets. ``tb_top`` leaves out the die monitor, the ReadOnce
count and the directory backdoor in this build (``CZ_NETLIST``), because
they name RTL signals that the netlist does not have.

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
links               valid of every router output and NI transmitter, credit valid and    156
                    VC of every router input and credit valid of every NI receiver
==================  ===================================================================  =====

The netlists name few nets, but their flip-flops keep the names of the
RTL registers, so the links are read at the output pins of their
flip-flops. A probe is found in its unit's module and reached through the
tile and unit instances, so that
``g_row[0].g_col[0].u_tile.u_req_rtr.g_output[2].u_output.link_valid_r``
is read on a net of the request router's module under
``\g_row[0].g_col[0].u_tile .u_req_rtr``. The run script takes the list
from the netlists each time the test is built, so it follows a new
netlist, and it stops when either router of a tile gives no link valid or
no credit, as it would after a change of names in synthesis. A tile is
synthesized without its place in the mesh (the node number is an input
strap), so the outputs toward the edge of the mesh are kept and each tile
gives 39 probes. The pin is the flip-flop's inverted output, which has no
bearing on an X.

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

``make gls SYN_THREADS=2`` was run on the RTL of commit 3ed2382, with the
home's and the multi-socket bridge's parts kept for equivalence checking,
on a machine shared with CI. It ran the synthesis step first.

=====================  ==================================================================
figure                 result
=====================  ==================================================================
fabric                 2,746 cells, 601 flip-flops, +344 ps by the synthesis estimate
bridge and I/O tile    303,849 cells, 59,535 flip-flops, +94 ps
bridge and socket      576,613 cells, 88,216 flip-flops, +25 ps
tile
bridge tile            257,480 cells, 47,931 flip-flops, +67 ps
mesh                   1,398,168 cells and 244,214 flip-flops in the fabric and its four
                       tiles
probes                 all 156 link valid and credit flip-flops found
test                   passed with no error in 14,162 cycles, every cover point hit,
                       memory equal to the golden memory
X check                all 200 signals X before the first edge, none X or Z in the
                       14,151 cycles after reset
time                   9.6 minutes of wall time, synthesis included, at most 3.6 GB
=====================  ==================================================================

The RTL run of the same sequence and seed (``tb_top_k2_d64``, run once in
the simulator with the plusargs of ``make gls``) ended in the same cycle,
with the same count on each of its 80 cover points.

We checked once that the X check catches a register without a reset. In a
copy of the bridge tile's netlist, the flip-flop of one link valid
(request router, output 2) was made to load its own output, so that reset
could not clear it. The check reported that link valid as X in the first
cycle after reset in both bridge tiles (nodes 2 and 3), 136 signals went X
in all as the X spread, the test stopped on its own errors, and ``make
gls`` failed. In another copy, one tile's synthesis log was changed to
report a missed clock, and ``make gls`` failed at the figure check before
the test. Both copies were made by hand under ``build/``, and the faults
are in no file of the project.

Running it
~~~~~~~~~~

``make gls`` runs the synthesis step of ``make pnr-mesh2`` first when one
of its netlists is missing or older than an RTL file, a file list, the
constraints or the synthesis scripts, and then runs the test. Before the
test it checks the synthesis figures of the fabric and of each kind of
tile again and fails when one misses the clock, because a synthesis that
misses still leaves a netlist behind, and the layout's synthesis step goes
on past such a tile. It also fails on a missing netlist, a box of the
fabric with no tile netlist, a compile error, an X on a control signal, a
failed check or cover point, and a log without both ``TEST PASSED`` and
``X CHECK PASSED``. It is a release step beside the layout and not part of
``make ci``. Within ``make pnr`` it follows ``make pnr-mesh2``, so it
reuses that layout's netlists. The flat synthesis of the mesh (``make
syn-mesh2``) is a target of its own and is not used here. The tools that
run it are listed in the tool notes in ``tools/``.

The testbench code of this build elaborates in Verilator (lint only, with
the netlist replaced by its ports and the probed nets). The netlists
themselves have not been run in Verilator, which has no X and would make
the X check empty. The routed netlists have not been simulated.

Continuous integration
----------------------

CI (``make ci``, which ``.ci/run`` calls) runs these checks and ends with
one line, ``N passed, N failed``, in which every check counts:

=======================  ==============================================================
check                    counted as
=======================  ==============================================================
``make test``            one per test that CI runs in the simulator, for each build
``make mutants``         one per mutant row
``make lint``            one per build
``make elab``            one per build
``make formal``          one, failed by any task that fails, ends undecided or runs
                         past its limit, or by proofs still running at the limit
``make coverage``        one per test run in Verilator, and one more for the figures,
                         failed when either build is under 90% of lines or branches, a
                         model is not built or a test fails
``dv/cover_points.sh``   one, failed when a point of the Cover points table was hit by
                         no passed test in either simulator
``dv/plan_tests.sh``     one, failed when a test of a list is not named in Tests, or a
                         counterexample of "Coherence protocol" has no test
=======================  ==============================================================

CI runs each test once where one run is enough. A test runs in Verilator,
where the same run passes or fails it and gives its coverage, and it runs
in the simulator instead when Verilator cannot build its testbench (the
skip list under Coverage). The unit testbenches that bind a checker of a
proved property (``dv/sva``) or run a proof harness (``formal/``) run in
both, so that those checkers keep running in the simulator. These are the
router, mesh, home, reachability and link layer testbenches. The tests of
``dv/simulator_also.list`` run in both as well. This is top_reset_pins_k2,
because only the simulator has reported design assertions that fire after
a reset of one cycle.

A testbench of whole fabrics, one-socket (``dv/top``) or two-socket
(``dv/sock``), with fewer than eight tests of one file list in a build
runs them in the simulator only, because Verilator would build it
unoptimized (see Coverage) for one to four tests, which takes longer than
running them in the simulator. These are ``tb_top_k2_d64`` and
``tb_top_k3_d64`` in both builds, ``tb_top_k3``, ``tb_sock_k2`` and
``tb_sock_k3`` in the minimal build, and ``sock_small_dir_k2``, the only
test of its file list. A two-socket model holds two fabrics, so a
two-socket testbench needs twelve tests, which leaves the nine of
``tb_sock_k3`` in the simulator. Its model took 1,279 s of processor time
to build at -O1 and its tests 400 s, where we estimate 800 to 1,100 s for
them in the simulator, when six of them were known issues. ``tb_sock_k2``'s model took 805 s, and its 27 tests
of CI took 749 s in Verilator. Of these, 12 that we also ran in the
simulator took 802 s there and 248 s in Verilator. A passed test ran two
to three times faster in Verilator, and a known issue stopped at its first
error, where the simulator runs out its minute. These tests also give
coverage of the bridge in whole fabrics.

``dv/ci_checks.sh`` sorts the tests of
each build by these rules from the test lists at the start of every run
and writes them to ``build/ci/simulator.list`` and
``build/ci/verilator.list``, so a new test is placed without any change to
CI. Every test's seeds are those of its list, in whichever simulator it
runs. The cover-point check reads the logs of both, and coverage is
measured over every test that CI runs in Verilator.

The jobs are sized from ``nproc``. ``make coverage`` starts at once, so
that the top-level Verilator models are built while the proofs, the lints
and the simulator's tests run. It gets a job for every core but one (two
on fewer than five cores) at a lower priority (nice 10), so it takes the
processor time that the other checks leave and most of the machine once
they are done. The simulator's tests get three jobs for the full build
and two for the minimal build on 8 cores (two and one on 2 cores), with
the 8 by 8 and 7 by 7 tests first, each on one thread of the simulator
(see Measured time). The proofs run beside them (up to
three solvers), each task in a folder of its own. The lints and
structural checks of both builds run one after the other. The mutants
run once the simulator's tests are done, with as many jobs as those
tests had. The cover-point check runs last, because it reads the logs of
both the simulator's tests and the coverage runs.

The wall-clock limits catch a hang by name. On fewer than 8 cores every
check shares fewer cores with the others, so CI doubles the limits there.
Coverage gets 110 minutes there, which still ends it by name before the
120 minutes that a whole CI run may take.

=====================  ===============  ==================
limit                  8 or more cores  fewer than 8 cores
=====================  ===============  ==================
a simulator test       30 minutes       60 minutes
a proof task           2,300 s          4,600 s
all proofs             40 minutes       80 minutes
each lint and elab     20 minutes       40 minutes
coverage               90 minutes       110 minutes
=====================  ===============  ==================

A hang in a test still fails sooner, by the testbench's cycle watchdog.
Memory stays under 20 GB at any core count: an 8 by 8 simulation takes up
to 2 GB, a compiler of a top-level Verilator model up to 1.6 GB and a
proof about 1 GB.

Left to runs outside CI
~~~~~~~~~~~~~~~~~~~~~~~

These runs are part of the suite but not of CI. Each row gives the make
target that runs them.

=========================================  =======================================  =============================
runs                                       reason                                   make target
=========================================  =======================================  =============================
the simulator runs of the tests of         the same test with the same seed passes  ``make test BUILD=full`` and
``tb_agent``, ``tb_amo``, ``tb_csr_k2``,   in Verilator in CI, with coverage        ``make test BUILD=min``
``tb_csr_k7``, ``tb_csr_k8``, ``tb_iop``,
``tb_mem``, ``tb_ni``, ``tb_ni_sock``,
``tb_sock_agent``, the three testbenches
of ``dv/sock_home`` and ``tb_top``, and
in the full build of ``tb_top_k3``, and
of ``tb_sock_k2`` but
``sock_small_dir_k2``
the Verilator runs of                      their models take longer to build than   ``make coverage``
``top_victims_bp_k2``,                     the tests take in the simulator, where
``top_victim_upgrade_k3``,                 they run in CI
``top_put_cross_recall_k3``,
``top_put_cross_recall_k3_seed13022``,
``top_victims_bp_k3``,
``sock_small_dir_k2`` and the tests of
``tb_sock_k3``, and in the
minimal build of ``top_coarse_k3``,
``top_dr1_k3``, ``top_random_bp_k3``,
``top_dma_wrap_decerr_k3``,
``sock_one_k2`` and ``sock_one_k3``
the 7 by 7 and 8 by 8 tests in Verilator   Verilator needs over 3 GB and minutes    none (see Coverage)
                                           to read one such testbench
the rest of a run of a test listed as a    the test fails on the design as it       ``make test BUILD=full`` and
known issue beyond 1 minute (2 on fewer    stands, and a hanging two-socket test    ``make coverage``
than 8 cores), in either simulator         runs until every request's time-out
``bmc_long`` and ``cover_long`` of the     over 40 minutes each                     ``FORMAL_LONG=1 make formal``
home, and ``rtr_mesh8_long``                                                        does the router's,
                                                                                    ``sby -f home.sby TASK`` the
                                                                                    home's
=========================================  =======================================  =============================

CI measures coverage over fewer Verilator runs than ``make coverage``
does. In the 2-core run under "Measured time" the totals of both builds
were the same as those of ``make coverage`` over every test on the same
RTL, and the 8-core run's differ from them only by the line that the home
lost since (see Figures under Coverage).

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

CI is to finish within 90 minutes on 2 cores and aims at 30 minutes on 8.
We measure it with ``bash .ci/run`` on a clean clone, with ``CI=true`` and
an empty ``HOME``. On 21 December 2026 the run on 2 cores (``taskset -c
0,1``, so ``nproc`` gave 2) took 81 minutes and 13 seconds, of which
``make ci`` took 4,870 s. It ended with 513 passed and 0 failed: 99 tests
of the full build and 67 of the minimal build in the simulator, 303
coverage tests in Verilator, 36 mutant rows, the lints and structural
checks of both builds, the proofs, the coverage figures, the cover points
and the plan's test list. The run used 9,395 s of processor time, and
the resident memory of its processes came to at most 9.9 GB in all
(summed every 5 s). The machine was shared, but other work was kept off
those two cores. Each check's own times, as ``dv/ci_checks.sh`` prints
them:

================  ===========  ================
check             wall (s)     processor (s)
================  ===========  ================
coverage          4,865        5,162
test (full)       2,231        2,121
test (minimal)    2,033        827
formal            2,014        1,042
mutants           84           151
lint (full)       82           33
lint (minimal)    84           31
elab (full)       53           11
elab (minimal)    36           8
cover points      3            3
plan's test list  0            0
================  ===========  ================

The checks overlap, so their wall times add up to more than the run.
The simulator's tests were done after 2,235 s, with ``top_hot_k8`` the
longest at 650 s, and the mutants after 2,319 s, having used 151 s of
processor time, under 2% of the run. The home's bmc task took
2,010 s of the proofs' wall time. Coverage, which runs at a lower
priority, got most of the two cores only after that and was done after
4,867 s. Its 28 models took 3,494 s of processor time (the top-level
models 733 s for ``tb_top_k3``, 424 s and 332 s for ``tb_top`` of the two
builds) and its 303 tests 1,611 s.

On 21 December 2026 the same run on 8 cores of an idle machine took 27
minutes and 42 seconds (``make ci`` 1,658 s) and ended with 515 passed and
0 failed. It is two tests ahead of the 2-core run, because the two DMA
tests in a set with a retired way (``top_dir_dbe_dma_k2`` and
``top_dir_dbe_dma_bp_k2``) were added after it. They run in Verilator in
CI and took about 330 s of processor time there in a run of their own, so
the 2-core figure above is about 3 minutes short of what the suite now
needs on 2 cores, by estimate and not by a run.

================  ===========  ================
check (8 cores)   wall (s)     processor (s)
================  ===========  ================
coverage          1,655        5,400
test (full)       901          3,897
test (minimal)    605          1,479
formal            1,121        1,250
mutants           48           248
lint (full)       36           34
lint (minimal)    31           32
elab (full)       37           11
elab (minimal)    32           10
cover points      2            2
plan's test list  0            1
================  ===========  ================

On 8 cores the simulator uses more processor time for the same tests
than on 2, because it runs threads of its own when cores are free. The
simulator's tests were done after 903 s, the mutants after 951 s and
coverage after 1,656 s (28 models in 3,900 s of processor time, 305 tests
in 1,442 s). The run before CI ran each test once took 48 minutes and 18
seconds on 8 idle cores, with 347 tests in the simulator and 9,037 s of
processor time in coverage alone.

With the multi-socket bridge, on 21 December 2026, the same run on 8
cores of an idle machine took 44 minutes and 49 seconds (``make ci``
2,682 s) and about 18,700 s of processor time. It ended with 728 passed
and 2 failed: 177 tests of the full build and 81 of the minimal build in
the simulator (19 known issues among them), 437 Verilator runs, 48
mutant rows and 12 proof tasks. The two failures were the coverage
figures and one Verilator run, ``top_random_init_k2``, whose random start
state drove the write address of a bridge RAM out of range in the first
reset cycle. The fix that holds the bridge's RAM enables off in reset came
after the run, and only that test (in Verilator) and seven others (in the
simulator) were run on it. Both limits are missed: 30 minutes on 8 cores,
and, by estimate from the processor time and not by a run, 90 minutes on
2, which would take about two and a half hours. The 39 coverage models
took 5,071 s of processor time to build, the two-socket tests about
3,200 s in the simulator, and the link layer's proof about 1,000 s.

================  ===========  ================
check (8 cores)   wall (s)     processor (s)
================  ===========  ================
coverage          2,678        7,316
test (full)       1,583        7,116
test (minimal)    690          1,518
formal            1,757        2,277
mutants           70           341
lint (full)       54           47
lint (minimal)    51           45
elab (full)       51           16
elab (minimal)    48           12
cover points      2            2
plan's test list  1            1
================  ===========  ================

After that run we measured the parts of CI that the bridge had grown, one
at a time, on a machine that other jobs kept at a load average of 30 to
80 on eight cores. Only processor time is compared, and every pair below
ran on the same day. Two changes came of it:

* The 27 tests of ``tb_sock_k2`` in the full build run in Verilator (see
  CI above). The model took 805 s to build and the tests 749 s. In the
  simulator, 12 of them took 802 s where Verilator took 248 s, and the
  other 15 would take about 1,400 s at the ratio of the passed tests, so
  this saves about 650 s and adds coverage of two whole fabrics.
  ``tb_sock_k3`` stays in the simulator, because its model alone took
  1,279 s.
* The link proof's default tasks read the word-level model, and its
  cover runs on Yices (see Formal proofs). Its six tasks took 115 s
  where they had taken 618 s on the same day.

CI also runs the simulator on one thread (``SIM_THREADS=1``). In six
comparisons on the same test, one thread took 4% more processor time than
the default once (``sock_link_up_k2``, run after run), the same once
(``top_smoke_k8``) and less in the others, often under half: ``sock_one_k2`` took 37.7 s on one
thread between two runs on the default of 93.9 s and 68.2 s, and 56.2 s
against 61.9 s when both ran side by side, ``sock_link_up_k2`` 5.8 s
against 16.0 s side by side, and ``top_smoke_k8`` 166 s on both. The wall
times on one thread were shorter or within 3% of the default. How much this saves in a
whole run was not measured, so the estimate below leaves it out. Note
that the run before the bridge used 1.84 times the processor time on 8
idle cores that it used on 2 for the same simulator tests, which is where
we expect the saving.

Other engines were tried and not taken. On the router's ``rsp_ind``,
Yices had not finished the induction after 170 s, where Bitwuzla's took
127 s (156 s for the task). On the home's ``cover``, Yices reached
``c_owner_moves`` after 303 s of solver time and Bitwuzla after 355 s,
which is within the noise of a loaded machine, so it stays on Bitwuzla.

The whole CI has not been run with these changes, so the figures after
them are estimates. They take the 8-core run with the bridge and change
only the measured parts. The 8-core run's 3,200 s for the two-socket
tests is close to what we measured for them under load.

=================  ===============  ==========================================
check              processor (s)    after the changes
                   8 cores, before  (estimate, processor seconds)
=================  ===============  ==========================================
coverage           7,316            8,870: adds the 2 by 2 two-socket model
                                    and its 27 tests (1,554)
test (full)        7,116            4,920: the two-socket tests but those of
                                    ``tb_sock_k2`` (850), and the others
                                    (4,070)
test (minimal)     1,518            1,518
formal             2,277            1,460: the link job at 115/618 of its
                                    1,000
mutants            341              341
lints, elab, rest  123              123
all                18,691           17,230
=================  ===============  ==========================================

On 2 cores the run before the bridge kept 96.5% of both cores busy, and
``.ci/run`` spent 203 s before ``make ci``. At that rate the processor
time gives the wall time. On 2 cores we take the same figures, but at the
shares of their 8-core time that the runs before the bridge showed:
coverage 0.96, the simulator's tests 0.54 (minimal build 0.56, two-socket
tests 1), proofs 0.83 and mutants 0.6. That gives about 15,400 s of
processor time and 136 minutes before the changes, and about 14,100 s and
125 minutes after them. CI therefore still misses both 90 minutes on 2
cores and 30 minutes on 8.

Coverage is now the largest check. Its 39 models, eleven of them the
bridge's unit testbenches (``tb_sock_link``, ``_d1`` and ``_d3``,
``tb_sock_agent``, ``tb_ni_sock``, and ``tb_sock_home``, ``_small`` and
``_many`` in each build), took 5,071 s to build in the 8-core run.

The whole CI then ran with these changes and the bridge work that came
with them (the proxy home's remote ReadOnce, AMO, WriteLine and
WritePartial, its flush at one set a cycle, the link's recovery rule, the
snoop queue proof, and nine more two-socket and nine more proxy home
tests), on 8 cores of an otherwise idle machine on 21 December 2026.
``tb_sock_k3`` had reached twelve tests by then, so it ran in Verilator
too. The run took 58 minutes and 58 seconds (``make ci`` 3,538 s) and
about 23,300 s of processor time, and ended with 765 passed and 4
failed: 145 tests of the full build and 81 of the minimal build in the
simulator, 497 Verilator runs, 48 mutant rows and 17 proof tasks. The
failures were ``sock_home_link_down_dir4`` in both builds, a fault of the
proxy home testbench's far home that was then fixed, and
``sock_reset_k2``, which failed in Verilator and was a known issue until
the reference model took the lines a reset may lose as lost candidates,
plus the coverage check that counts them. The four optimized top-level
models (``tb_top``, ``tb_top_k3``, ``tb_sock_k2`` and ``tb_sock_k3``)
built side by side in 1,561 to 1,860 s of wall time each, and no
coverage test finished in the first 30 minutes. At 96.5% of two cores
this processor time would take over three hours on 2 cores, so both
limits are still missed.

================  ===========  ================
check (8 cores)   wall (s)     processor (s)
================  ===========  ================
coverage          3,529        13,476
test (full)       1,294        5,493
test (minimal)    835          1,869
formal            1,600        2,010
mutants           67           334
lint (full)       81           66
lint (minimal)    62           49
elab (full)       75           21
elab (minimal)    48           13
cover points      3            3
plan's test list  4            3
================  ===========  ================

The mutant table has since grown from 48 to 60 rows (see "Planted faults
(mutants)", section Seventh draw). ``make mutants`` ran all 60 rows with
two jobs in 1,061 s of wall time and 567 s of processor time, on a machine
shared with other work, and in the last CI run below in 51 s and 245 s.

We then measured three more changes on a machine that other jobs kept at
a load average of 30 to 50, comparing processor time only:

* The simulator links each test's code again on every run, even from a
  warm cache, on five build threads beside the one that simulates. CI now
  caps those threads too (``SIM_THREADS``), except for the whole 7 by 7
  and 8 by 8 fabrics. Ten smaller tests took 110 s over two runs where
  they had taken 205 s, and ``mesh8_reset`` 18 s instead of 25 s. The
  large fabrics keep the default, because ``top_smoke_k8`` took 57 and
  87 s with one build thread and 24 and 28 s without the cap.
* Verilator's own library is compiled at -O2 for the coverage models.
  Two tests of ``tb_top_k3`` (at -O1) took 23% less processor time and
  three of ``tb_sock_link`` (at -O0) 32% less, with the same counts, and
  the library takes 30 s to build once.
* ``tb_top_k3`` at -O0 by clang was tried and not taken. Its model took
  459 s to build instead of 893 s at -O1 by g++, but its tests ran four to
  five times slower, so its eleven tests would take about 1,500 s instead
  of 330 s.

The unit testbenches with several tops cannot share a model, because what
tells their tops apart (the mesh size, the link delay, the directory sets
and the agent count) is a parameter of the RTL. When these changes were
measured, by estimate from the figures above they would save
about 2,000 s of the 19,000 s that a 2-core run would take, so such a run
would still take about two and a half hours.

The CI run with all of these changes and the bridge's third round (8
cores, a clean clone) passed 797 checks and failed none in 2,456 s of wall
time and about 17,900 processor-seconds: coverage 2,451 s and 11,247 s
(43 models in 6,704 processor-seconds, 503 test runs in 4,469), the
proofs 994 s and 1,606 s (19 tasks), the simulator's tests 830 s and
3,715 s (full build) and 582 s and 903 s (minimal build), the mutants
51 s and 245 s. On 2 cores that comes to about 9,300 s (17,900 / (2 x
0.965) s), so CI there still misses its limit.

CI on 2 cores was then measured on 23 December 2026, on the landing
before the proxy home's six newest mutant rows: ``bash .ci/run`` on a
clean clone under ``taskset -c 0,1``, with ``CI=true`` and an empty
``HOME``, while layouts, equivalence checks and synthesis ran on the
other six cores. It passed 818 checks and failed none in 90 minutes and
27 seconds, 27 s past the limit, and kept both cores busy. Coverage set
the time, with 5,421 s of wall time and 7,336 s of processor time (43
models in 3,944 s, 520 runs in 3,342 s). The simulator's tests took
1,722 s and 1,761 s (full build) and 1,162 s and 428 s (minimal build),
the proofs 1,458 s and 1,066 s, and the mutants 78 s and 141 s.

The 8-core run of that landing, with the six new mutant rows, passed
824 checks and failed none in 28 minutes and 32 seconds, beside one
equivalence check on the same machine. Its build folder took 25 GB, 11 GB
of it the coverage models' build folders, which are now deleted once a
model is linked. The run after that change, on 8 cores of an otherwise
idle machine, passed the same 824 checks in 32 minutes and 37 seconds
(coverage 1,948 s of wall time and 8,443 s of processor time) and left a
build folder of 15 GB.

================  ===========  ================
check (8 cores)   wall (s)     processor (s)
================  ===========  ================
coverage          1,705        7,397
test (full)       589          2,324
test (minimal)    336          448
formal            714          1,049
mutants           45           178
lint (full)       35           31
lint (minimal)    29           28
elab (full)       26           9
elab (minimal)    25           7
cover points      3            3
plan's test list  1            1
================  ===========  ================

On 24 December 2026 the landing that made LINK_STATUS wait for the proxy
home's settled register was measured on both core counts, each time with
``bash .ci/run`` on a clean clone of the same commit, ``CI=true`` and an
empty ``HOME``. On 8 cores, with a layout's equivalence check beside it
for its first 20 minutes, it passed 848 checks and failed none in 31
minutes and 15 seconds. Under ``taskset -c 0,1``, with the rest of the
machine idle, it passed the same 848 checks in 96 minutes and 7 seconds,
6 minutes past the limit. Coverage set the time on both (43 models in
about 4,100 s of processor time, 538 runs in about 3,000 s).

================  =====================  =====================
check             8 cores, wall / proc   2 cores, wall / proc
================  =====================  =====================
coverage          1,868 / 7,156          5,761 / 6,995
test (full)       757 / 2,781            2,086 / 2,288
test (minimal)    396 / 522              1,296 / 483
formal            833 / 1,115            1,654 / 1,144
mutants           133 / 1,662            264 / 478
lint (full)       52 / 41                94 / 44
lint (minimal)    48 / 36                54 / 30
elab (full)       44 / 10                48 / 10
elab (minimal)    23 / 7                 35 / 6
cover points      2 / 2                  2 / 2
plan's test list  1 / 2                  0 / 1
================  =====================  =====================

On 5 January 2027 commit 8f9380a was measured the same way on an
otherwise idle machine. On 8 cores it passed 857 checks and failed none in
26 minutes and 29 seconds. Under ``taskset -c 0,1`` it passed the same 857
checks in 92 minutes and 39 seconds, 2 minutes and 39 seconds past the
limit. Coverage set the time on both (542 runs).

================  =====================  =====================
check             8 cores, wall / proc   2 cores, wall / proc
================  =====================  =====================
coverage          1,581 / 7,853          5,553 / 7,849
test (full)       453 / 2,000            1,498 / 1,795
test (minimal)    234 / 390              1,024 / 416
formal            409 / 560              917 / 588
mutants           85 / 445               196 / 356
lint (full)       21 / 28                54 / 31
lint (minimal)    23 / 28                47 / 27
elab (full)       18 / 7                 29 / 7
elab (minimal)    12 / 5                 30 / 5
cover points      2 / 2                  2 / 2
plan's test list  1 / 1                  1 / 2
================  =====================  =====================

Not run yet
-----------

The 7 by 7 and 8 by 8 tests have not been run in Verilator (see the skip
list under Coverage), and the seed sweep left out the tests listed under
Seed sweep. The home proof is bounded (see Formal proofs). Only the
synthesized netlist of the 2 by 2 mesh has been simulated, with no delays
(see Netlist simulation). The layout and equivalence results
are in "Synthesis and timing".
