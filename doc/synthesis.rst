Synthesis and timing
====================

We synthesize the fabric for the ASAP7 standard cells at the slow corner
(SS, 0.63 V, 100 C, RVT cells) against one 2.5 ns clock, with the
Liberty timing of the RAM macros. Synthesis runs per block: one tile's
two routers, each unit on its own, each kind of tile, and the whole 8 by 8
design by hierarchy. Every run checks its own figures and ends with a
pass or a fail. The commands, the scripts that read the reports and the
layout hook are kept in ``tools/`` (its README says which tool runs each
step). The constraints, the file lists, the router wrapper and the layout
settings are in ``syn/``.

Tops
----

==================  =============================================  ================================
top                 what it holds                                  make target
==================  =============================================  ================================
``cz_syn_routers``  request router (2 VCs) and response router     ``make syn-routers``
                    (4 VCs) of one tile, K = 8
a unit              one of ``cz_ni``, ``cz_reach``, ``cz_mem``,     ``make syn-unit UNIT=cz_mem``
                    ``cz_csr``, ``cz_home``, ``cz_agent``,
                    ``cz_amo`` and ``cz_iop``, K = 8
``cz_tile``         a memory bridge tile, the largest kind         ``make syn-unit UNIT=cz_tile``
``cz_fabric``       the whole 8 by 8 design, by tile kind          ``make synth``
==================  =============================================  ================================

``make syn-units`` runs every unit top and the tile in turn and ends with a
tally. Each top has its file list in ``syn/`` (``syn/cz_mem.f`` and so on).
The full design uses ``rtl/cz_fabric.f``. A top whose file list names a
file that does not exist yet is reported as not run, and the tally never
counts it as passed. Each run uses at most four threads.

The wrapper ``syn/cz_syn_routers.sv`` instantiates both routers as a tile
does, with the node number as an input. A tile takes its node number as a
strap (``i_node``) that the fabric ties to constants, so one netlist serves
every tile of a kind and no logic is trimmed at edge or corner tiles.

RAM macros
----------

The RAM wrappers map every array over 4,096 bits onto ASAP7's fakeram
and fakeregfile macros and keep smaller arrays in flip-flops (see the
microarchitecture document, section RAM mapping). Synthesis reads the
macros' Liberty files after the standard cells, and the behavioural
models in ``rtl/ram`` give way to the library cells of the same name. The
macros have one timing table each, not one per corner: read data 218 ps
after the clock and 50 ps of setup on every input.

==========================  ==================  ============  ===============  ==========
macro                       words x bits        area (um2)    plain, I/O tile  bridge tile
==========================  ==================  ============  ===============  ==========
fakeram7_256x256            256 x 256           2,751.9       8                8
fakeram_256x64              256 x 64            688.0         2                2
fakeregfile_64x64           64 x 64             229.3         2                2
fakeregfile_128x64          128 x 64            275.2         0                2
==========================  ==================  ============  ===============  ==========

The directory banks take four fakeram7_256x256 and one fakeram_256x64
each (1,088 bits), the agent's miss data two fakeregfile_64x64, and the
bridge's read lines two fakeregfile_128x64. The bridge's read metadata
(32 x 69) and every other array stay in flip-flops. The macros are
23,850 um2 of a plain tile and 24,400 um2 of a bridge tile.

Constraints
-----------

One file, ``syn/cz.sdc``, serves every top and the layout.

==============================  ==============================================
constraint                      value
==============================  ==============================================
clock ``i_clk``                 2,500 ps
clock uncertainty               50 ps for setup, 10 ps for hold
input delay, every data input   500 ps maximum, 50 ps minimum
output delay, every output      500 ps maximum, -20 ps minimum
==============================  ==============================================

Port delays count from a virtual clock of the same period. The neighbouring
block's registers sit behind a clock tree as deep as our own, so layout
aligns that virtual clock with the end of the tree. The negative minimum
output delay stands for the hold time of the receiving register. The
synchronous reset ``i_rst_n`` is timed like any other input.

The static configuration inputs are false paths. They hold still while
traffic runs. The node number is a strap that the fabric ties to
constants at each tile, and boot firmware writes the rest before any
traffic and leaves it alone after it.

===================  ========================  ===============================
port                 top                       what it holds
===================  ========================  ===============================
``i_node``           tile, router pair, NI,    node number strap
                     reach, bridge, home,
                     agent
``i_link_good``      router pair               live links
``i_nbr_pf``         router pair               potentially faulty neighbours
``i_links``          reach                     link configuration
``i_live``           home, reach               live-tile mask
``i_remap``          agent                     home remap table
===================  ========================  ===============================

The usable-port table ``i_usable`` of the routers is timed, because the
reachability wave rewrites it while packets are in flight.

The full design
---------------

``make synth`` synthesizes each kind of tile once (plain, memory bridge,
and the I/O tile at node 0), with its node number as an input, then synthesizes the fabric (the register block, the DMA
responder and the wiring) with every tile as a black box named by its
parameters, writes a Liberty timing model of each kind of tile from its
netlist, and times the fabric netlist with the tiles as cells of those
models. Synthesis leaves the buffering of nets with many readers to
layout. The register block's broadcast and the reset reach all 64 tiles,
so the fabric netlist is buffered by fanout (at most 8 readers a net)
before it is timed. The timing reports the worst path of the whole
netlist and of three groups: between tiles (the mesh links and the reach
vectors), from the register block into the tiles, and from the tiles
into the register block. The figures of the whole design add the tiles
by kind to the fabric's own cells, and its worst slack is the lowest of
the tiles' own and of the fabric's timing. Each step runs alone, the
largest in about 1 GB.

Results
-------

Each figure names the make target in its first column. The rows of the
bridge (``cz_mem``), the I/O port (``cz_iop``) and the bridge tile were
taken after the bridge was split into three modules and the I/O port's
WRAP reads were changed. The other rows come from the landing before, and
the ``synth`` rows have not been rerun since those two changes. The slack is the synthesis tool's
estimate of the layout, with wires, the clock tree and port buffers. The
area includes the RAM macros, whose share is given beside it.

=====================================  ==========  ==========  ==========  ==========  ============
make target                            flip-flops  cells       area (um2)  of it,      worst setup
                                                                           macros      slack (ps)
=====================================  ==========  ==========  ==========  ==========  ============
``syn-routers``                        13,598      59,545      8,387       0           25
``syn-unit UNIT=cz_ni``                3,685       14,255      2,078       0           20
``syn-unit UNIT=cz_reach``             197         952         130         0           1,227
``syn-unit UNIT=cz_mem``               4,291       16,293      2,915       550         673
``syn-unit UNIT=cz_csr``               1,290       5,926       876         0           643
``syn-unit UNIT=cz_home``              16,849      119,753     39,406      23,391      30
``syn-unit UNIT=cz_agent``             6,568       29,620      4,737       459         33
``syn-unit UNIT=cz_amo``               894         3,376       500         0           356
``syn-unit UNIT=cz_iop``               11,560      45,286      6,494       0           278
``syn-unit UNIT=cz_tile`` (bridge)     45,550      245,228     58,253      24,400      67
``synth``, plain tile (59)             41,125      224,865     54,971      23,850      68
``synth``, bridge tile (4)             45,550      244,969     58,236      24,400      36
``synth``, I/O tile (1)                52,850      272,256     61,729      23,850      43
``synth``, fabric without tiles        1,290       6,185       890         0           301
``synth``, whole 8 by 8 design         2,662,715   14,525,352  3,538,844   1,528,582   36
=====================================  ==========  ==========  ==========  ==========  ============

The two routers of a tile use 13,598 flip-flops against the budget of
14,000, and the estimate of the microarchitecture document was 13,635.
The reachability unit adds its 197 flip-flops beside them. The NI holds
seven one-flit input registers (917 flip-flops), of which a plain tile
keeps four, because the bridge's and the I/O port's streams are tied off
there.

``make synth`` timed the fabric netlist with the tile models at 344.9 ps
of slack: 705.5 ps between tiles, 1,482.1 ps from the register block into
the tiles and 1,602.0 ps from the tiles into the register block. These
paths have no wires between tiles, because nothing is placed. The whole
design meets the clock, with its worst path (36 ps) inside the bridge
tile. The rows of the AMO unit, the tile kinds and the whole design were
taken after the AMO unit's add was split (below). The fabric gives the
tiles zeros on the memory and DMA ports that they do not use, so that
those ports reach only the tiles that read them.

Synthesis builds each top just fast enough for the clock and spends the
spare time on area, so a few tens of picoseconds of slack is the normal
outcome even where the logic has far more room. Each run also times the
netlist with ideal clocks and without buffering of the high-fanout nets
(``paths.rpt``). That figure is lower on large tops and is not used to
judge a run.

Each run leaves its reports in ``build/syn/<top>/``: ``synth.log``,
``results.rpt``, ``cells.rpt``, ``paths.rpt``, ``estimate.rpt``, the netlist
and ``figures.txt``. ``make synth`` leaves the tile kinds, the fabric, the
timing models and the timing report in ``build/syn/cz_fabric/``. A run
fails when a report is missing, when a figure does not parse, when two
reports disagree on the register count, when a latch is found, when the
flip-flops exceed the budget, or when the slack is negative.

Worst paths
-----------

======================  ================================================  ===============================================  =====
top                     start                                             end                                              slack
======================  ================================================  ===============================================  =====
router pair             ``i_rsp_out_credit[8]``                           ``u_rsp_rtr.g_input[1].u_input.out_port_r[2]``   25
NI                      ``u_src_r.g_arb.u_arb.ptr_r[1]``                  ``o_iop_q_ready``                                20
agent                   ``u_req_fifo.rd_ptr_r``                           ``u_mshr.bal_r[12][7]``                          33
AMO unit                ``s1_old_r[32]``                                  ``s2_sum_high_carry_r[31]``                      356
home                    ``u_trk.trk_r[1][83]``                            ``u_tx.f_flit_r[127]``                           30
I/O port                ``u_wr.done_r[1]``                                ``u_wr.q_hdr_r[31]``                             288
bridge tile             ``u_home.u_trk.trk_r[4][83]``                     ``u_home.u_tx.r_flit_r[128]``                    36
plain tile              ``u_home.u_trk.trk_r[27][82]``                    ``u_home.u_tx.r_flit_r[37]``                     68
I/O tile                ``u_home.u_trk.trk_r[19][82]``                    ``u_home.u_tx.f_flit_r[127]``                    43
======================  ================================================  ===============================================  =====

The bridge tile used to miss by 4 ps on a path from the bridge's line
buffer read data, through the NI's reachability lookup and source
selection, into the bridge's own metadata read enable, one cycle across
two units. Every unit stream now enters the NI through a one-flit input
register, and the bridge's class F input has one too. No path runs from
one unit's valid or flit through the NI into another unit's ready, and
none from the NI's flit through the bridge's same-line search back into
the NI. The registers cost one cycle on every injected packet (see the
NI document) and 917 flip-flops in the NI alone.

The router's tightest path takes a returned credit through the allocators
into the VC state of an input. The NI's runs from the class R source
arbiter through the unreachable-report arbiter into the ready of the
class Q streams, inside the NI, and leaves through the port's 500 ps
budget. The agent's runs from its request FIFO into the tracker balance.

The plain tile first missed by 165 ps in the AMO unit, where synthesis
built the 64-bit add of stage 2 as a ripple of full adders (it had met by
1 ps alone). The unit now adds and compares in 32-bit halves in stage 2,
with the upper sum formed for both carries, and joins them in stage 3.
Its own slack went to 356 ps, and every tile's worst path is now in the
home's tracker file. Two
cross-unit paths remain on the ejection side, outside the top paths
above: home's class Q and class R readies depend on the offered flit, so
a path runs from the NI's ejection buffers through home back into the
NI's credit state. Registering the class Q stream would cost a cycle of
the directory hit budget, which has no margin left.

Layout of the router pair
-------------------------

``make pnr-routers`` lays out the netlist of ``make syn-routers`` with the
stock OpenROAD-flow-scripts and the settings in ``syn/routers/config.mk``,
then times the routed netlist and its extracted parasitics at both corners
with OpenSTA (``syn/routers/corners.tcl``). It is a release step and does not
run in CI.

The first layout was run on a netlist of 13,590 flip-flops (59,451 cells),
from the router RTL of an earlier landing. It gave the
figures below, and ``make pnr-routers`` fails on it because of the hold
check at the fast corner.

==================================  ==========================================
figure                              result
==================================  ==========================================
die, core                           19,658 um2, 18,488 um2
cell area, utilization              9,964 um2, 54%
detailed route                      all nets routed, no DRC violation
setup, slow corner                  met, 232 ps worst slack
hold, slow corner                   met, 35 ps
setup, fast corner                  met, 1,039 ps
hold, fast corner                   met between registers (23 ps), missed
                                    by up to 13 ps at the outputs
hold buffers                        12,225, nearly all on port paths
==================================  ==========================================

The port hold misses, and nearly all of the hold buffers, come from the
virtual clock. Its aligned latency is one window for both corners, early
from the fast tree (133 ps) and late from the slow one (243 ps). At the
slow corner an input therefore launches about 110 ps before the registers
that take it see the clock, and at the fast corner an output register
launches about 110 ps before the virtual clock captures. Repair pads both
kinds of path, and a few outputs still miss. The router itself is not at
fault. The next layout should give the port clock a latency per corner and
then be timed again. The timer of the layout flow reports hold met (19 ps)
with the same constraints, so the two timers also differ on how they apply
that window.

Not run
-------

* Layout of one tile with its SRAM macros and of the 2 by 2 mesh with a
  1,024-entry directory, and the equivalence check of a routed netlist
  against the RTL.
* The reduced build (``CZ_NO_AMO``, ``CZ_NO_IOP``, ``CZ_NO_FT``), which only
  removes logic.
* The timing of the full design has no wires between the tiles, because
  nothing is placed. A tile is about 230 um on a side, so the links cross
  that distance.
