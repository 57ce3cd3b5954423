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
                    ``cz_amo``, ``cz_iop``, ``cz_sock_agent`` and
                    ``cz_sock_home``, K = 8
``cz_tile``         a memory bridge tile                           ``make syn-unit UNIT=cz_tile``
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

==========================  ==================  ============  ===============  ===========  ========
macro                       words x bits        area (um2)    plain, I/O tile  bridge tile  tile K-1
==========================  ==================  ============  ===============  ===========  ========
fakeram7_256x256            256 x 256           2,751.9       8                8            16
fakeram_256x64              256 x 64            688.0         2                2            4
fakeregfile_64x64           64 x 64             229.3         2                2            4
fakeregfile_128x64          128 x 64            275.2         0                2            8
==========================  ==================  ============  ===============  ===========  ========

The directory banks take four fakeram7_256x256 and one fakeram_256x64
each (1,088 bits), the agent's miss data two fakeregfile_64x64, and the
bridge's read lines two fakeregfile_128x64. The bridge's read metadata
(32 x 69) and every other array stay in flip-flops. The macros are
23,850 um2 of a plain tile and 24,400 um2 of a bridge tile.

Tile K-1 holds the multi-socket bridge beside a plain tile's units, and
its 20 extra macros are the proxy home's directory (the same ten as the
home's), the proxy agent's data RAM (four fakeregfile_128x64) and snoop
queue (two fakeregfile_64x64), and the proxy home's fill lines (four
fakeregfile_128x64). They bring its macros to 49,901 um2.

Constraints
-----------

One file, ``syn/cz.sdc``, serves every top and the layout.

===================================  ==================================================
constraint                           value
===================================  ==================================================
clock ``i_clk``                      2,500 ps
clock uncertainty                    50 ps for setup, 10 ps for hold
input delay, mesh ports              550 ps maximum, 30 ps minimum
output delay, mesh ports             2,000 ps maximum, -20 ps minimum
input delay, other data inputs       500 ps maximum (950 ps at a tile), 50 ps minimum
output delay, other outputs          500 ps maximum (950 ps at a tile), -20 ps minimum
driving cell, every data input       ``BUFx2_ASAP7_75t_R``
load, every output                   12.5 fF
===================================  ==================================================

Port delays count from a virtual clock of the same period. The neighbouring
block's registers sit behind a clock tree as deep as our own, so layout
aligns that virtual clock with the end of the tree. The synchronous reset
``i_rst_n`` is timed like any other input.

Every data input is driven by ``BUFx2_ASAP7_75t_R``, and every output
drives 12.5 fF, which stands for the channel's 69.3 um of wire (0.173 fF/um)
and the port buffer of the next tile. The constraints do not name the
buffer's library, so that each corner of the layout and of sign-off takes
the cell from its own libraries.

Mesh ports
~~~~~~~~~~

A mesh port of a tile is wired across the channel to the facing port of
the next tile, and that tile is signed off with the same constraints. So
the budgets of the two ends must add up to one cycle. We split the cycle
like this, for a credit from tile 0's ``o_rsp_credit`` to tile 1's
``i_rsp_credit`` and for every other mesh port alike.

=================  ==========  ====================================================
part               setup       what it covers
=================  ==========  ====================================================
sending tile       450 ps      clock to output of the register, the tile's own
                               clock skew and about 250 um of buffered wire to
                               the pin
channel            100 ps      the 69.3 um of wire between facing tiles and one
                               repeater
receiving tile     1,900 ps    from the pin to the register, with its setup time
uncertainty        50 ps       counted once
=================  ==========  ====================================================

The receiving tile gets the largest share, because a returned credit is
spent by the allocators in the cycle it arrives ("Router
microarchitecture", section Credits). Each tile's own timing takes the
uncertainty off again, so the output delay is the channel and the receiver
(2,000 ps) and the input delay is the sender and the channel (550 ps). In
the example tile 0 must have the credit at its pin 450 ps after its clock
(2,500 - 50 - 2,000), and tile 1 must bring it from its pin into the
allocators' registers within 1,900 ps (2,500 - 50 - 550).

Hold adds up the same way. The sending tile must keep its old value at the
pin until 30 ps after the edge, which is the output minimum of -20 ps with
the 10 ps hold uncertainty. The channel is counted as no delay, so the
receiving tile counts on those 30 ps as its input minimum and carries the
uncertainty once.

===================  ============================================================
top                  mesh ports
===================  ============================================================
tile, every kind     ``i_req_link``, ``o_req_link``, ``i_rsp_link``,
                     ``o_rsp_link``, ``i_req_credit``, ``o_req_credit``,
                     ``i_rsp_credit``, ``o_rsp_credit``, ``i_nbr_reach`` and
                     ``o_reach``
reach unit           ``i_nbr_reach`` and ``o_reach``
router pair          entries 1 to 4 (north to west) of ``i_req_in_link``,
                     ``o_req_in_credit``, ``o_req_out_link`` and
                     ``i_req_out_credit``, and of the same four ports of the
                     response router
===================  ============================================================

The constraints take a top with an ``i_nbr_reach`` port for one that faces
the mesh. The NI also has ports named ``o_req_link``, ``i_req_credit``,
``o_rsp_link`` and ``i_rsp_credit``, but they go to its own routers and keep
the default budget. Entry 0 of each array of the router pair is the local
port, which synthesis packs into the top fifth of the bus. It meets the NI
inside the tile and keeps the default budget as well.

Other ports
~~~~~~~~~~~

Every other port is taken to meet a register of the neighbouring block
500 ps from the edge. The minimum figures stand for the earliest
clock-to-output of that register (50 ps) and the hold time of the one that
receives (20 ps). In the fabric these ports meet the register block, which
is laid out in the mesh top against the tiles' timing models, or the
fabric's own pins. The fabric's pins keep 500 ps, and a tile's other
ports, the reset among them, take 950 ps, which leaves the mesh top 450 ps
for its wire from the tile's pin to the fabric's pin or the register
block. In the layout of the 2 by 2 mesh on the RTL of commit 337a987 the
reset took 423 ps of buffers from the fabric's pin to the farthest tile.
The constraints take a top with both ``i_nbr_reach`` and an L2 port for a
tile, so the reach unit keeps 500 ps.

The static configuration inputs are false paths. They hold still while
traffic runs. The node number is a strap that the fabric ties to
constants at each tile. The socket number is a strap of the chip, which
must not change while ``i_rst_n`` is high ("Carrizozo-DIR interface
specification", section Sockets and addresses). Boot firmware writes the rest
before any traffic and leaves it alone after it.

===================  ========================  ===============================
port                 top                       what it holds
===================  ========================  ===============================
``i_node``           tile, router pair, NI,    node number strap
                     reach, bridge, home,
                     agent
``i_socket``         tile, bridge, home,       socket number strap
                     link layer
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
the I/O tile at node 0 and tile K-1 with the multi-socket bridge), with
its node number as an input, then synthesizes the fabric (the register
block, the DMA responder and the wiring) with every tile as a black box
named by its parameters, writes a Liberty timing model of each kind of
tile from its netlist, and times the fabric netlist with the tiles as
cells of those models. Synthesis leaves the buffering of nets with many
readers to layout. The register block's broadcast and the reset reach all
64 tiles, so the fabric netlist is buffered by fanout (at most 8 readers a
net) before it is timed. The timing reports the worst path of the whole
netlist and of four groups: between tiles (the mesh links and the reach
vectors), from the register block into the tiles, from the tiles into the
register block, and from the tiles to the fabric's output ports. The
figures of the whole design add the tiles by kind to the fabric's own
cells, and its worst slack is the lowest of the tiles' own and of the
fabric's timing. Each step runs alone.

Results
-------

Each figure names the make target in its first column. The ``synth``
rows were taken by ``make synth SYN_THREADS=2`` on the RTL of commit
3ed2382, with the tiles' budgets of `Constraints`_ and the reset gating at
the fabric's pins (see `Reset into the tiles`_). The ``syn-routers`` and
``syn-unit`` rows were taken on the RTL of commit c0db7b8. Between the two
commits the agent, the memory bridge and the I/O port lost their reset
gating on the outputs that reach the fabric's pins, and the tracker file
came to build only the trackers its home uses. The routers and the other
units did not change, and the synthesis step of ``make pnr-routers`` on
commit 3ed2382 gave the ``syn-routers`` row again.
The slack is the synthesis tool's estimate of the layout, with wires, the
clock tree and port buffers. The area includes the RAM macros, whose
share is given beside it.

=====================================  ==========  ==========  ==========  ==========  ============
make target                            flip-flops  cells       area (um2)  of it,      worst setup
                                                                           macros      slack (ps)
=====================================  ==========  ==========  ==========  ==========  ============
``syn-routers``                        13,619      57,718      8,206       0           18
``syn-unit UNIT=cz_ni``                3,685       15,297      2,150       0           77
``syn-unit UNIT=cz_reach``             197         953         131         0           263
``syn-unit UNIT=cz_mem``               4,407       16,654      2,975       550         625
``syn-unit UNIT=cz_csr``               1,303       6,041       883         0           327
``syn-unit UNIT=cz_home``              17,341      118,554     39,391      23,391      6
``syn-unit UNIT=cz_agent``             6,672       29,491      4,753       459         3
``syn-unit UNIT=cz_amo``               894         3,376       500         0           356
``syn-unit UNIT=cz_iop``               11,588      45,367      6,505       0           114
``syn-unit UNIT=cz_sock_agent``        9,156       44,678      7,717       1,559       10
``syn-unit UNIT=cz_sock_home``         24,483      208,528     51,452      24,492      30
``syn-unit UNIT=cz_tile`` (bridge)     46,290      239,478     57,771      24,400      16
``synth``, plain tile (58)             41,749      223,423     54,869      23,850      11
``synth``, bridge tile (4)             46,290      241,039     58,000      24,400      50
``synth``, I/O tile (1)                53,529      269,995     61,586      23,850      111
``synth``, tile K-1 (1)                80,720      500,623     117,478     49,901      32
``synth``, fabric without tiles        1,303       6,346       904         0           207
``synth``, whole 8 by 8 design         2,742,154   14,699,654  3,594,361   1,554,633   11
=====================================  ==========  ==========  ==========  ==========  ============

The proxy home is a home and directory in proxy mode with the link's
fill lines and output registers. Its macros are the directory's ten and
the fill lines' four fakeregfile_128x64. The proxy agent's macros are the
data RAM's four register files and the snoop queue's two.

The two routers of a tile use 13,619 flip-flops against the budget of
14,000, and the estimate of the microarchitecture document was 13,635.
The reachability unit adds its 197 flip-flops beside them. The NI holds
seven one-flit input registers (917 flip-flops), of which a plain tile
keeps four, because the bridge's and the I/O port's streams are tied off
there.

Tile K-1 has the same two routers (its request router keeps VC 1 of the
local input for the proxy agent through the NI, not through a router
parameter), so ``make syn-routers`` measures them as well. In the netlists
of ``make synth`` the routers have held 13,619 or 13,623 flip-flops,
depending on the tile and the run. Each router has a free-running port phase
counter (3 bits) and VC phase counter, and synthesis merges registers
that always hold the same value, in some netlists across the two routers
and in others not. The budget holds either way, with 377 flip-flops to
spare.

``make synth`` meets the clock in every tile: the plain tile has 11 ps,
the bridge tile 50 ps, the I/O tile 111 ps and tile K-1 32 ps. It times
the fabric netlist with the tile models at 196.8 ps, on the paths from
the tiles to the fabric's output ports, with 761.1 ps between tiles,
1,243.4 ps from the register block into the tiles and 1,533.6 ps from the
tiles into the register block. These paths have no wires between tiles,
because nothing is placed. On the RTL of commit c0db7b8, where the units
still gated those outputs with the reset, the tiles' paths to the output
ports had 88.7 ps. The run took 17 minutes of wall time on
two threads, beside layouts and simulations on the same machine.

The worst path of each tile is in the table of the next section. In the
plain tile the home's cycle 4 picks a victim way and writes the new
entry into the row for cycle 5. In the bridge tile a response leaves the
NI's class R ejection buffer, the home's protocol check of it decides its
ready, and that ready ends in the NI's count of credits owed on the class
Q side. In the I/O tile a returned credit crosses the request router's
allocators into an input's entry count, and in tile K-1 the proxy home's
cycle 4 decides whether its victim takes a reserved tracker.

The fabric gives the tiles zeros on the memory, DMA and link ports that
they do not use, so that those ports reach only the tiles that read them.

Synthesis builds each top just fast enough for the clock and spends the
spare time on area, so a few tens of picoseconds of slack is the normal
outcome even where the logic has far more room. Each run also times the
netlist with ideal clocks and without buffering of the high-fanout nets
(``paths.rpt``). That figure is lower on large tops and is not used to
judge a run. In this ``make synth`` run it was -175.9 ps in the plain
tile, -105.3 ps in the bridge tile, -79.5 ps in the I/O tile and
-325.1 ps in tile K-1.

Each run leaves its reports in ``build/syn/<top>/``: ``synth.log``,
``results.rpt``, ``cells.rpt``, ``paths.rpt``, ``estimate.rpt``, the netlist
and ``figures.txt``. ``make synth`` leaves the tile kinds, the fabric, the
timing models and the timing report in ``build/syn/cz_fabric/``. A run
fails when a report is missing, when a figure does not parse, when two
reports disagree on the register count, when a latch is found, when the
flip-flops exceed the budget, or when the slack is negative.

Timing of tile K-1
~~~~~~~~~~~~~~~~~~

Tile K-1 is twice the size of a plain tile, and its proxy home has 56
trackers where a slice has 32, so the long paths of the home are longest
there. A synthesis of tile K-1 alone runs with the tile's parameters given
on the command line::

   make syn-unit UNIT=cz_tile SYN_PARAMS_cz_tile="IS_BRIDGE=0 IS_IO=0 IS_SOCK=1" SYN_THREADS=2

It gives the same netlist as the tile K-1 step of ``make synth``. The
design keeps these paths short without changing the behaviour at any
port:

* The socket number ``i_socket`` is a strap like ``i_node`` and a false
  path (see `Constraints`_).
* The class Q ejection buffers of tile K-1 hold their oldest flit in a
  register ("Network interface microarchitecture", section The bridge's
  node), so the flit that both homes decode does not come through the
  buffer's read mux.
* Every round-robin arbiter finds its grant with prefix ORs, the first
  request at or after the pointer, else the first request. A scan that
  wraps around from the pointer would chain one select per requester,
  56 of them in the proxy home's tracker file. The arbiter is proved
  equal to such a scan ("Carrizozo-DIR verification plan", section
  Round-robin arbiter).
* The tracker file finds its lowest and highest free tracker, the victim
  waiter, the snoop tracker and the close completion with prefix ORs, and
  keeps each choice one-hot. The updates of a tracker test its bit of the
  one-hot mask, and the wake request and the F, R and memory write
  headers read the trackers through the one-hot grants.
* The intake of a new request, the snoop intake and the issued replay are
  applied last in the tracker update, after every other change. Their
  choice is settled late in the cycle (a new request's intake depends on
  its flit, its line's match and the issue choice), and no other update
  touches a free or a ready tracker. The new request's entry is formed
  once, with the way of the line ahead read through the one-hot match.
* The give-up records are picked through a tree of six levels that keeps
  the rule of a loop over the trackers (the highest retiring tracker on
  the buffer wins).
* The directory pipeline compares the sets of its cycles 3 and 5 a cycle
  ahead, from cycles 2 and 4, so the patch of a cycle 3 row does not sit
  in front of the row's error check.
* The line buffers take the buffer of a response's start apart from the
  buffer of its data beats, so the data flops do not sit behind the
  response's protocol check.
* The sleepers on the open F message to the other socket wake a cycle
  after its release, when the flag that was set is seen to be gone
  ("Directory and home microarchitecture", section The open F
  message).
* An output VC of the router forms its credit count with and without a
  spent credit before the switch allocator decides.

In ``make synth`` on the RTL of commit c0db7b8 tile K-1 met the clock with
100 ps. Its worst path ran from the proxy home's cycle 4
(``u_pipe.s4_invalid_r[4]``) through the victim choice and the step of
the proxy into the count of reserved trackers (``u_trk.resv_r[6]``). With
ideal clocks and unrepaired nets it was at -326.7 ps, so the margin rests
on the repairs of synthesis.

Worst paths
-----------

In ``make synth`` on the RTL of commit 3ed2382 the plain and bridge tiles
end in the NI's class R ejection buffer
(``u_ni.u_rx_rsp.g_vc[3].g_plain.u_buf.rd_ptr_r[0]`` into the credit
arbiter's pointer and into ``u_ni.u_rx_req.owed_r[1][1]``), the I/O tile in
the home's count of reserved trackers (111 ps), and tile K-1 in the proxy
home's cycle 2 request into a directory macro's address (32 ps). The table
gives the worst path of each unit top and of each kind of tile on the RTL
of commit c0db7b8:

===========  ======================================================  ==================================================  =====
top          start                                                   end                                                 slack
===========  ======================================================  ==================================================  =====
router pair  ``i_req_out_credit[0]``                                 ``u_req_rtr.g_output[1].u_output.credits_r[0][1]``  18
NI           ``u_src_r.g_arb.u_arb.ptr_r[1]``                        ``o_mem_r_ready``                                   77
agent        ``u_mshr.valid_r[0]``                                   ``u_fill.beat_r[1]``                                3
AMO unit     ``s1_old_r[32]``                                        ``s2_sum_high_carry_r[31]``                         356
home         ``i_rxr_flit[90]``                                      ``o_rxq_ready``                                     6
I/O port     ``i_rst_n``                                             ``u_wr.mask_r[7][1]``                               114
proxy agent  ``u_trk.state_r[0][1]``                                 ``u_tx.q_flit_r[79]``                               10
proxy home   ``i_rin_flit[88]``                                      ``o_q_ready``                                       30
plain tile   ``u_home.u_pipe.victim_ptr_r[0]``                       ``u_home.u_pipe.s5_row_r[345]``                     6
bridge tile  ``u_ni.u_rx_rsp.g_vc[2].g_plain.u_buf.rd_ptr_r[0]``     ``u_ni.u_rx_req.owed_r[1][1]``                      16
I/O tile     ``i_req_credit[3]``                                     ``u_req_rtr.g_input[4].u_input.count_r[1][1]``      63
tile K-1     ``g_sock.u_sock.u_home.u_home.u_pipe.s4_invalid_r[4]``  ``g_sock.u_sock.u_home.u_home.u_trk.resv_r[6]``     100
===========  ======================================================  ==================================================  =====

The router's tightest path takes a returned credit through the allocators
into a credit counter, because an arriving credit can be spent in the
cycle it arrives. The NI's runs from the class R source arbiter into the
memory bridge's response ready, inside the NI, and leaves through the
port's 500 ps budget. The agent's runs from its MSHR state into the fill
beat count. The home's runs from an offered response flit through the
protocol check into the ready of the request stream, because a stray
request waits while a response is logged. The proxy agent's runs from a
tracker's state into its class Q flit register, and the proxy home's is
the home's path again. Every unit stream enters the NI through a one-flit
input register, and the bridge's class F input has one too, so no path
runs from one unit's valid or flit through the NI into another unit's
ready. The registers cost one cycle on every injected packet (see the NI
document) and 917 flip-flops in the NI alone.

Cross-unit paths remain on the ejection side: the home's class Q and
class R readies depend on the offered flit, so a path runs from the NI's
ejection buffers through the home back into the NI's credit state (the
bridge tile's worst path), and the offered class Q flit reaches the
tracker file in the same cycle. Registering the class Q stream would cost
a cycle of the directory hit budget, which has no margin left. The AMO
unit adds and compares in 32-bit halves in stage 2, with the upper sum
formed for both carries, and joins them in stage 3.

Layout
------

``make pnr`` lays out three designs: the memory bridge tile with its RAM
macros (``make pnr-tile``), one tile's router pair (``make pnr-routers``)
and the 2 by 2 mesh (``make pnr-mesh2``). It then runs the netlist test of
the mesh (``make gls``, see the verification plan) and fails when any of
the four fails. Each target synthesizes its top again, keeping the
intermediate stages that equivalence checking reads, and runs the stock
OpenROAD-flow-scripts through the layout tool with the synthesis netlist
in place of the flow's own synthesis. The settings of each design are in
``syn/<name>/config.mk`` (``tile``, ``mesh2``, ``routers``), the tile and
the mesh with the macro, corner and floorplan settings they share in
``syn/macros.mk``, and every design takes the constraints of synthesis,
``syn/cz.sdc``, as they are. The RAM macros come in as extra LEF and
Liberty files with a halo of 2 um (5 um in the mesh tiles), and the flow
places them. The mesh is laid out by hierarchy, one block per kind of tile
and then its top (see `Layout of the 2 by 2 mesh`_). These are release
steps and do not run in CI.

Our own hooks and scripts run inside the flow. They are in ``syn/`` and
written in OpenROAD's commands.

===============================  ==========================  ==============================
script                           runs                        designs
===============================  ==========================  ==============================
``syn/mesh2/tile_pins.tcl``      at the floorplan            mesh tiles
``syn/mesh2/tile_place.tcl``     as macro placement          mesh top
``syn/pnr_macros.tcl``           after macro placement       bridge tile, mesh tiles
``syn/mesh2/top_pdn.tcl``        as the supply grid          mesh top
``syn/mesh2/tile_pin_room.tcl``  before pin placement        mesh tiles
``syn/pnr_ports.tcl``            after the clock tree        every design
===============================  ==========================  ==============================

A run passes when every item below holds. ``syn/pnr_check.py`` reads the
figures from the flow's metrics, the net count and the timing logs and
writes them to ``build/pnr/<name>/figures.txt`` (``mesh2_bridge``,
``mesh2_bridge_io``, ``mesh2_bridge_sock`` and ``mesh2`` for the mesh).
It fails when one of them is missing or does not parse.

* Every signal net is routed. OpenROAD counts the nets without wires in
  the final DEF (``syn/pnr_nets.tcl``).
* Detailed routing leaves no DRC violation.
* Setup and hold slack are not negative at the slow corner (WC, the
  primary one) or at the fast corner (BC), at 2.5 ns, with the port delays
  of the constraints.
* Equivalence checking proves the routed netlist equal to its RTL, for
  the tiles one unit at a time (see Equivalence unit by unit). A
  difference or an undecided result fails the run.

Where the RTL leaves a value open, as a read past the end of an arbiter's
request vector or of a small FIFO does, equivalence checking takes any
value of the netlist there. The reference lists each such place in
``findings.txt`` of the check.

Sign-off timing
~~~~~~~~~~~~~~~

Sign-off timing runs in OpenSTA, one corner at a time, on the routed
netlist and the parasitics that the flow extracted (``syn/corners.tcl``).
The port delays count from the virtual clock ``clk_ports``, which stands
for the clock of the neighbouring block. That block sits behind a clock
tree like ours at the same corner, so at each corner ``clk_ports`` takes
the earliest and the latest arrival of ``i_clk`` at our registers as its
source latency. A laid-out block inside the design (a tile in the mesh
top) adds its own tree, which its timing model gives as the clock tree
path of its clock pin. The tables below call this window the port clock
latency. For the mesh top, sign-off also writes the worst path of every
group of mesh ports between the tiles (``syn/mesh2/top_paths.tcl``).

Port delays in layout
~~~~~~~~~~~~~~~~~~~~~

The layout tool times both corners in a single mode, so a virtual clock
can carry only one latency window, and aligned with the clock tree that
window spans the trees of both corners. At the fast corner every port path
would then look about 200 ps short of hold, and hold repair would buffer
every port bit. So in layout the port delays count from our own
registers. Once the tree is built, ``syn/pnr_ports.tcl`` finds the
register clock pins with the earliest and the latest arrival. It then
runs ``syn/cz.sdc`` once more in a Tcl interpreter of its own, in which
the port queries answer from the design and only the two delay commands
take effect, and so gets every group of ports with its budgets. Each group
is declared again on ``i_clk`` with those pins as reference. Inputs launch
at the earliest register for hold and at the latest for setup, and outputs
are captured the other way round. A reference pin is timed at each corner
with that corner's own tree, so every corner sees a window close to its
sign-off window.

The hook fails when a group lacks its maximum or its minimum, when a data
port falls in two groups or in none, or when the constraints hold a
command or a form of the delay commands that it does not know. The flow's
repair right after the clock tree is skipped (``SKIP_CTS_REPAIR_TIMING``),
so setup and hold are first repaired after global routing, with the new
references. Sign-off does not use the hook and still times the ports from
``clk_ports``.

A laid-out block counts as a register for the layout tool, but its clock
pin sits ahead of the block's own tree. So the mesh top leaves its tiles
out of the reference (``PORT_REF_SKIP_CELLS``), and the register block's
flip-flops, whose tree the top balances against the tiles' trees, give
the window. With a tile's pin as the earliest register, the window of the
top would start about 400 ps before any register that the pin stands for.

Hold repair also pads endpoints that meet hold by less than the layout
tool keeps for coupling and variation, which sign-off does not ask for.
The mesh tiles repair with margins of their own (60 ps for setup and 20 ps
for hold), because sign-off finds their port paths slower and their hold
paths faster than the layout's own timing. With 40 ps and 10 ps the bridge
and socket tile still missed by 0.6 ps of setup and 1.4 ps of hold. The
other designs repair to zero.

Layouts on the mesh port budgets
--------------------------------

The router pair was laid out by ``make pnr-routers SYN_THREADS=2
PNR_THREADS=2`` on the RTL of commit 3ed2382, with the mesh port budgets,
the driving cell and the load of `Constraints`_, on a machine shared with
other jobs. The memory bridge tile and the mesh have their own sections.

==============================  ==================
figure (``make pnr-routers``)   router pair
==============================  ==================
die                             19,333 um2
cell area, utilization          8,835 um2, 49%
standard cells, macros          66,373, 0
hold buffers added in layout    48
detailed route                  65,676 nets, none
                                unrouted, no DRC
                                violation
port clock latency, slow        210.1 to 239.7 ps
port clock latency, fast        123.5 to 143.6 ps
setup, slow corner              met, 234.2 ps
hold, slow corner               met, 38.8 ps
setup, fast corner              met, 343.6 ps
hold, fast corner               met, 21.5 ps
equivalence with the RTL        proved equal in
                                21 s
layout, then checks             81 s, then 84 s
peak memory of a step           1.6 GB
==============================  ==================

Layout of the memory bridge tile
--------------------------------

The tile is laid out from its own synthesis with its units kept apart as
modules with the ports of their RTL: ``cz_cfg_rx``, ``cz_reach``, both
``cz_rtr``, ``cz_ni``, ``cz_agent``, ``cz_home`` and ``cz_mem``. Inside the
home its seven parts are kept apart too (``cz_home_resp``,
``cz_home_pipe``, ``cz_home_trk``, ``cz_home_lbuf``, ``cz_home_amo``,
``cz_home_seq`` and ``cz_home_tx``), so that equivalence checking can take
the home one part at a time (see Equivalence unit by unit). ``make
pnr-tile`` synthesizes ``cz_tile`` (``IS_BRIDGE=1``, K = 8) in this way,
and the layout keeps every kept module with its ports. The core is sized
for 50% utilization before repair and is square, with all four macro
kinds.

Constants and unread outputs do not cross the border of a kept module, so
every kept module costs some logic. On the RTL of commit 3d30deb the
tile with only its units kept had 45,892 flip-flops and 244,664 cells
(58,337 um2 with the macros, +44 ps by the synthesis estimate), where the
flat tile of ``make synth`` had 45,619 and 245,830. On the RTL of commit
9e90ee0, with the home's parts kept as well, it had 47,852 flip-flops and
274,259 cells (61,613 um2, +77 ps).

``make pnr-tile SYN_THREADS=2 PNR_THREADS=3`` on the RTL of commit 3ed2382
ran on a machine shared with other layouts and CI. Its first layout, on the
kit's own fakeregfile_128x64 abstract, stopped on unrouted nets with 618
violations left at a pin column of that macro (see Macro pins). The tile
now reads the same copy of the abstract as the mesh tiles, with the supply
pins inside the blockage, and keeps cells 4 um off the pin columns. The
second layout routed with no violation: 290,022 cells and 61,807 um2 of
cells with the macros (53%), 5,064 hold buffers, setup +200.6 ps slow and
+327.3 ps fast, hold +46.2 ps slow and +8.4 ps fast. In equivalence the
agent, the memory bridge, the configuration receiver, the home's own logic
and six of its parts were proved equal, but the home's pipeline was not
equal at one output, ``o_s4_line[10]``. In synthesis that bit is an
inverter of a register's inverted output, and the pipeline's own AND gate
reads the same net. The layout's repair inserted an inverter
(``rebuffer5256``) from the register to the AND gate and moved the output's
inverter behind it, so the port now carries the register's value without
its inversion while the AND gate still sees the right value. A flow setting
that avoids this move was not tried. The tracker file's check was stopped
after about 20 minutes to free memory for CI, before a verdict, and the NI,
the routers, the reach unit and the tile's own wiring were not checked on
this layout.

Against the flat layout of the tile on the RTL of commit b4d1094, we
changed three things: the port delays follow the registers after the clock
tree (see Layout), the fakeregfile_128x64 macros are placed by a rule of
our own (see Macro pins), and the units and the home's parts stay apart.
The table below was taken by ``make pnr-tile SYN_THREADS=4 PNR_THREADS=4``
on the RTL of commit 9e90ee0, on a machine shared with other layouts. The
target ran twice on the same netlist. Both layouts gave the same figures,
but the equivalence step of the first run stopped while it split the
netlist (see Equivalence unit by unit). The second run, below, is the one
whose checks all ran.

==============================  ==================================================
figure (``make pnr-tile``)      units and the home's parts kept
==============================  ==================================================
die, core                       123,708 um2, 120,806 um2 (352 um square)
cell area, utilization          63,710 um2 with the macros, 53%
standard cells, macros          308,466, 14
hold buffers added in layout    5,219
detailed route                  301,221 nets, none unrouted, no DRC violation
port clock latency, slow        397.3 to 465.0 ps
port clock latency, fast        226.6 to 270.1 ps
setup, slow corner              met, 165.9 ps
hold, slow corner               met, 40.3 ps
setup, fast corner              met, 319.6 ps
hold, fast corner               met, 8.3 ps
equivalence with the RTL        8 of 9 checks proved, the home not (its tracker
                                file gave no answer, see Equivalence unit by unit)
synthesis                       2 minutes, 2.1 GB
layout, then checks             7 minutes at 4.7 GB at most, then 17 minutes of
                                checks at 6.7 GB at most
==============================  ==================================================

So the tile meets every sign-off item but equivalence. Against the flat
layout on the RTL of commit b4d1094, its setup slack at the slow corner
grew from 117.6 to 165.9 ps, and hold repair added 5,219 buffers where the
flat tile took 32,638. In this netlist the worst setup path of the
synthesis estimate runs from the tracker file into the home's transmit stage
(``u_home/u_trk/trk_r[9][133]`` to ``u_home/u_tx/f_flit_r[123]``).

Macro pins
~~~~~~~~~~

In the flat layout on the RTL of commit b4d1094 detailed routing left 317
violations on M4 and M5, all within 0.06 um of the pin column of one
fakeregfile_128x64 macro (the bridge's read line buffer), whose pins the
flow had turned towards those of the other one, 4.9 um away. A trial with a
4 um halo left 271, with shorts. The first layout on the RTL of commit
3d30deb moved every macro so that its pin column fell midway between two M5
strap pairs, 2.5 um from each. The flow had again turned the two
fakeregfile_128x64 pin columns towards each other, now 5.4 um apart, and
detailed routing left 660 violations (353 metal spacing, 97 end-of-line
spacing, 93 end-of-line keep-out, 68 shorts and 48 corner spacing), all but
five at those two columns. Two thirds of them were between a signal at a
pin and the macro's own VDD or VSS on M4. This macro's M4 supply pins end
0.048 um from its edge, outside its M4 blockage, so a crowded pin column
runs into them however the straps lie. Extraction refused the shorts and
the flow stopped before sign-off. It added 4,376 hold buffers, of which 393
cleared the 129 macro inputs that missed hold.

So ``syn/pnr_macros.tcl`` now runs after macro placement and does two
things. A fakeregfile_128x64 whose pin column faces another pin column
within 10 um is mirrored to face outward, where its far side is clear.
Then every macro with one column of pins is moved sideways, where its
halo stays clear of the other macros, so that the column falls midway
between two strap pairs. The strap pitch and offset are read from the
platform's grid script. On the tile both fakeregfile_128x64 macros were
mirrored and moved by 3.8 and -1.6 um, and 4 of the other 12 macros moved,
by 1.6 to 6.0 um. The other eight, all directory macros of the home, had
no room and stay where the flow put them. Those kinds routed cleanly in
the flat layout as well. The grid and its straps are unchanged. In the
second layout on commit 3d30deb detailed routing then ended with no
violation.

The rule does not remove the fault, though. In the third layout on that RTL
the flow put the two fakeregfile_128x64 macros side by side, both with
their pins to the right, so neither column faced another and neither was
mirrored. Both columns fell between straps, and detailed routing still left
457 violations (247 metal spacing, 104 end-of-line spacing, 56 end-of-line
keep-out, 49 corner spacing and one cut spacing, no short), all at the pin
column of the right one (x = 280.6 um), 317 of them against VDD or VSS. So
the fault depends on where the flow puts this macro and on how crowded its
column is, not on the straps alone. A fix at the macro's edge itself, such
as a routing blockage over the ends of its M4 supply pins or a pin access
rule for it, has not been tried.

A fourth layout, on the RTL of commit 783e96d and with the same settings,
was run by the layout step of ``make pnr-tile SYN_THREADS=2`` beside other
layout jobs (51 minutes, 4.5 GB at most). Detailed routing left 344
violations (149 metal spacing, 78 end-of-line spacing, 58 end-of-line
keep-out, 28 shorts, 28 corner spacing and three others), 301 of them at
the pin column of one fakeregfile_128x64 (x = 307.6 um), and the flow
stopped on unrouted nets before extraction. So the fault came back in two
runs of four. In the layout of the table above (commit 9e90ee0) the flow
again turned the two pin columns towards each other. The hook mirrored one
of them, found no room behind the other and left it in place, and detailed
routing ended with no violation.


Equivalence unit by unit
~~~~~~~~~~~~~~~~~~~~~~~~

The flat tile was never decided: two checks of the routed tile against its
RTL gave no answer (52 and 60 minutes), and one passed 9 GB. So we check
the routed tile one unit at a time. The reference of the top is written
with every unit as a black box, and the routed netlist is cut into the top
and one module per unit. Each unit's routed module is checked against the
RTL of that unit, with the parameters that the tile gives it, and the
top's own cells and wiring are checked with the units as boxes on both
sides. A netlist module that lies in no unit fails the run. Each check
runs on one thread with a 7 GB cap and a budget of 1,200 s, and starts
after two ticks of reset. A difference, a refusal or no answer fails the
run.

The stages of the tile's synthesis describe the top, and the checker sets
them aside for a unit. Each unit is therefore also synthesized alone for
stages of its own, which only guide the search.

The home did not fit this scheme. As one unit it gave no answer in any
layout: after 1,183 s and 2,115 s in the bridge tile, the second out of
memory at 8 GB, and after 466 s in the mesh's bridge tile. So the home is
now split once more in the same way. Its seven parts are kept apart through
synthesis and layout, the home's own logic (the two intake machines, the
error record and the wiring between the parts) is checked with the parts as
boxes on both sides, and each part is checked against its own RTL. The
stages for the home's own logic come from the home synthesized alone with
its parts kept, and each part has stages of its own. ``cz_home_resp`` has
no clock, so its check names no clock and no reset.

The tiles of the 2 by 2 mesh use the same split, and a part may have parts
of its own, to any depth. Every kind keeps the home's seven parts. The
multi-socket bridge of the bridge and socket tile ran out of memory as one
unit, so it is split into the link (``cz_sock_link``), the proxy agent
(``cz_sock_agent``) and the proxy home (``cz_sock_home``). The proxy home
is a thin wrapper around a ``cz_home`` with ``PROXY = 1``, which is split
in turn into the home's seven parts and the three modules that only a
proxy home builds (``cz_home_proxy_link``, ``cz_home_proxy_giveup`` and
``cz_home_proxy_ctl``). So the tracker file of the proxy home is checked
four levels below the tile:

.. code-block:: text

   cz_tile
     g_sock.u_sock           cz_sock, its own logic
       u_link                cz_sock_link
       u_agent               cz_sock_agent
       u_home                cz_sock_home, its own logic
         u_home              cz_home, PROXY = 1, its own logic
           u_trk             cz_home_trk, PROXY = 1
           u_link            cz_home_proxy_link
           ...

A part is named with its unit (``cz_sock:cz_sock_link``), and with the
unit's parent where the part exists only there
(``cz_sock_home/cz_home:cz_home_proxy_ctl``), so that the slice home is
not split by the proxy modules it lacks. A kind of tile keeps a part only
where it keeps the part's unit, because synthesis refuses to keep a
module that is not built. In the mesh tiles the home's pipeline gets a
budget of 2,400 s, because at this size its check came close to
1,200 s on the synthesis netlists of the tiles, in the slice home as in
the proxy home.

Layout removes the logic behind a unit output that nothing in the tile
reads and leaves the port bit with no driver (``o_links[4]`` of
``cz_cfg_rx``, for example). Such outputs are left out of the unit's check
on both sides: a wrapper around the unit and its reference passes on every
other output bit and ties the dropped ones to 0, and a whole dropped port
also leaves the reference. The home's own ``o_link``, which only a proxy
home drives, is left out of the check of the home's own logic in the same
way. A net of the routed top that nothing drives, such as the net into
bit 13 of the request router's ``i_out_credit``, is tied to 0 in the top's
check when it reaches only unit input bits that the routed unit never
reads, and those input bits are 0 on both sides. A driverless net that a
unit reads fails the split. In the run below 60 nets of the tile's top and
275 nets of the home's own logic were tied in this way.

A ``make pnr-tile`` on the RTL of commit 9e90ee0 first stopped at that
split. The home's own logic passes one bit of its request input
(``i_rxq_flit``) into a one-bit port of a part, and the split then took the
whole input as read, bit 129 too, which nothing drives. The split now
follows each bit past a one-bit port. The checks below are those of the
layout in the table of `Layout of the memory bridge tile`_ (commit
9e90ee0), in the order they ran.

=============================  ================================  ==========  ======================================
unit                           RTL module, parameters            time (s)    verdict (``make pnr-tile``)
=============================  ================================  ==========  ======================================
``g_bridge.u_mem``             ``cz_mem``                        16          equal
``u_agent``                    ``cz_agent``                      26          equal
``u_cfg_rx``                   ``cz_cfg_rx``, K = 8,             3           equal, without 6 undriven outputs
                               ERR_SOURCES = 8
``u_home.u_amo``               ``cz_home_amo``                   2           equal
``u_home.u_lbuf``              ``cz_home_lbuf``, PROXY = 0       17          equal, without 3 undriven outputs
``u_home.u_pipe``              ``cz_home_pipe``, K = 8,          125         equal, without 2 undriven outputs
                               DIR_SETS = 512, PROXY = 0
``u_home.u_resp``              ``cz_home_resp``, K = 8,          1           equal
                               PROXY = 0
``u_home.u_seq``               ``cz_home_seq``, K = 8            1           equal
``u_home.u_trk``               ``cz_home_trk``, K = 8,           141         no answer: the 7 GB cap ran out
                               DIR_SETS = 512, PROXY = 0                     (without 29 undriven outputs)
``u_home.u_tx``                ``cz_home_tx``, PROXY = 0         2           equal, without 3 undriven outputs
``u_home``, its own logic      ``cz_home`` with boxes, K = 8,    6           equal, without ``o_link``
                               DIR_SETS = 512
``u_ni``                       ``cz_ni``                         83          equal, without 22 undriven outputs
``u_reach``                    ``cz_reach``, K = 8               1           equal
``u_req_rtr``                  ``cz_rtr``, K = 8, NUM_VC = 2     15          equal
``u_rsp_rtr``                  ``cz_rtr``, K = 8, NUM_VC = 4     43          equal
the top                        ``cz_tile`` with boxes            3           equal, 60 driverless nets tied
=============================  ================================  ==========  ======================================

So every unit but the home, the tile's own wiring, the home's own logic
and six of the home's seven parts are proved equal to their RTL on the
routed netlist. The tracker file is not, so the home and the tile are not
proved.

The tracker file used to hold all 56 entries of the proxy home's array in
a slice home too, of which synthesis removed the 24 that never leave
reset. The reference then had 12,756 register bits against the netlist's
6,860, and the check ran out of 7 GB within minutes. A slice home now
builds registers for its own 32 trackers only, and the reference has
7,308 bits. On the tracker file's synthesis netlist alone (K = 8,
``DIR_SETS`` = 512) the check is then proved equal in 860 s at 5.1 GB, on
one thread from the reset. On routed netlists it is still too large: in
the 2 by 2 mesh's bridge tile (K = 2) it ran out of 7 GB after 975 s.
The proxy home's tracker file uses all 56 trackers, and its check ran out
of 7 GB after 132 s, and of 10 GB after 7 minutes, on its synthesis
netlist alone. We have not found a set-up that decides either on a routed
netlist. Splitting the tracker file into kept modules, for example the
tracker registers apart from the choosers, is the next step and was not
tried.

Layout of the router pair
-------------------------

The router pair is the netlist of ``make syn-routers``. Sign-off once
took the layout tool's port clock window, early from the fast tree
(133 ps) and late from the slow one (243 ps), so at the fast corner an
output register launched about 110 ps before the virtual clock captured.
An early layout of the pair met setup at both corners that way but missed
hold at the fast corner by up to 13 ps at the outputs. With a latency per
corner (see Layout) the port clock follows the fast tree at the fast
corner, and the same outputs meet hold.

The router pair is where we tried the port timing of the layout first
(see Layout). The first column below was taken by ``make pnr-routers
SYN_THREADS=4`` on the RTL of commit 3d30deb, under the port budgets of
that commit, with the port delays rebased after the clock tree, on a
machine shared with other jobs. The second column is the same target and
RTL with the port clock of the layout tool, on three threads. With the port
delays from registers, hold repair added 7 buffers instead of 13,385, and
the cell area fell by 1,068 um2 (10%). The worst slacks at the slow corner
and the fast setup moved by less than 3 ps. At the fast corner the worst
hold was on a port path (12.1 ps), while between registers it stayed at
23.9 ps, so the port paths no longer carried the buffers of the wide
window.

==================================  =============================  =============================
figure (``make pnr-routers``)       port delays from registers     port clock of the layout tool
==================================  =============================  =============================
die, core                           19,989 um2, 18,835 um2         19,989 um2, 18,835 um2
cell area, utilization              9,163 um2, 49%                 10,231 um2, 54%
standard cells                      69,650 (2,291 of them tap      82,824 (2,291 of them tap
                                    and end cells)                 and end cells)
hold buffers added in layout        7                              13,385
detailed route                      68,926 nets, none unrouted,    82,100 nets, none unrouted,
                                    no DRC violation               no DRC violation
port clock latency, slow            233.8 to 257.4 ps              234 to 262 ps
port clock latency, fast            135.5 to 151.2 ps              136 to 154 ps
setup, slow corner                  met, 236.3 ps worst slack      met, 236.3 ps
hold, slow corner                   met, 55.3 ps                   met, 64.7 ps
setup, fast corner                  met, 1,111.6 ps                met, 1,114.5 ps
hold, fast corner                   met, 12.1 ps                   met, 23.9 ps
equivalence with the RTL            proved equal in 251 s          proved equal in 100 s
layout time                         6 minutes, then 13 minutes     8 minutes, then 5 minutes of
                                    of checks                      checks
==================================  =============================  =============================

Layout of the 2 by 2 mesh
-------------------------

The mesh is laid out by hierarchy. At K = 2 it has three kinds of tile:
node 0 holds the memory bridge and the I/O port, node 1 (K-1) the memory
bridge and the multi-socket bridge, and nodes 2 and 3 the memory bridge
alone. Since the node number is a strap, one routed netlist serves every
tile of a kind. We lay out each kind once as a block and then lay out the
mesh top with the four routed tiles as macros. The mesh top holds the
register block and the wiring between the tiles. The DMA responder is part
of it only in builds without the I/O port, which are not laid out.

``make pnr-mesh2`` runs these steps, all from ``syn/mesh2/config.mk`` and
``syn/cz.sdc``:

#. Synthesis of each kind of tile (``cz_tile``, K = 2, ``DIR_SETS=64``)
   with its units kept apart, as in the memory bridge tile, and of the
   fabric with every tile as a black box named by its parameters, so that
   the kinds stay apart in the netlist.
#. Layout of each kind of tile as a block, under the name of its box.
   The routed block gives an abstract (LEF) and a Liberty timing model at
   each corner.
#. Layout of the mesh top, with the abstracts and timing models in place
   of the tiles.
#. Equivalence checking of each routed tile against ``cz_tile`` with its
   parameters, unit by unit, with the home and the multi-socket bridge
   split into their parts (see Equivalence unit by unit). The mesh top
   is checked against ``cz_fabric`` with the tiles as black boxes, which
   are compared at their pins.

The steps can also be run one at a time (``MESH2_STEPS``), so that the
equivalence check of one tile can run beside the layout of the next, and
a finished kind is kept when another is laid out again.

===================  ======================================  =====  ==========  =======  ==========  ======
kind                 parameters                              tiles  flip-flops  cells    area (um2)  slack
===================  ======================================  =====  ==========  =======  ==========  ======
bridge               ``IS_BRIDGE=1``, ``IS_IO=0``            2      46,634      243,166  62,233      4 ps
bridge and I/O       ``IS_BRIDGE=1``, ``IS_IO=1``            1      58,238      290,813  68,993      82 ps
bridge and socket    ``IS_BRIDGE=1``, ``IS_SOCK=1``          1      85,876      517,196  128,729     77 ps
mesh top             ``cz_fabric``, tiles as black boxes     1      601         2,718    375         344 ps
===================  ======================================  =====  ==========  =======  ==========  ======

The area includes the RAM macros: 14 in the bridge and the bridge and I/O
tiles (ten fakeram7_256x256, two fakeregfile_128x64 and two
fakeregfile_64x64, 28,528 um2), and 34 in the bridge and socket tile
(58,707 um2), whose proxy directory has 64 sets at this size. The slack is
the synthesis estimate. The table is the synthesis on the RTL of commit
c0db7b8, with the units kept but not their parts. In it the worst path of
the bridge tile runs from the cycle 5 action of the home's pipeline into
the error check of cycle 3, that of the bridge and I/O tile from the NI's
class R ejection buffer through the home's response check into the NI's
credit state, and that of the bridge and socket tile from the proxy home's
cycle 4 into its count of reserved trackers. The synthesis on the RTL of
commit 3ed2382, with the parts kept as well, is given with the netlist
test in the verification plan.

Outline and channels
~~~~~~~~~~~~~~~~~~~~

Every kind of tile gets the same outline, 518 um square, so that the top
is a regular grid. That holds the bridge and socket tile at 50% before
repair, and leaves the other two kinds under a third full. Signal routing
in the tiles stops at M6. The tile's supply straps on M6 are its supply
pins, and the mesh top runs M7 straps across the tiles that drop onto them
(``syn/mesh2/top_pdn.tcl``). The top is 1,228 um square, with the tiles at
their mesh positions and channels of 64 um between and around them
(``syn/mesh2/tile_place.tcl``). Tile corners snap to an 8.64 um grid, a
multiple of every track pitch and of the row height, because macro
placement refuses a macro whose pins leave the top's tracks. That leaves
69.5 um between neighbouring tiles, the channel of the port budgets.

In the tiles the macros keep off a ring of 25 um along the die edge,
where the ports come in, and keep a halo of 5 um. Cells keep 4 um off the
pin column of every fakeregfile_128x64 (see Macro pins). The kit's
abstract of that macro lets its M4 supply pins run to 0.048 um from the
pin edge, outside its own M4 blockage, and with it detailed routing left
about a thousand violations at these pin columns in the bridge and socket
tile. So the tiles read a copy of the abstract, written at each run, whose
supply pins start at the blockage, 0.1 um in. The macro has no drawn view,
so nothing else changes.

Mesh pins
~~~~~~~~~

``syn/mesh2/tile_pins.tcl`` places every link, credit and reach bit of the
mesh at a fixed place along the edge of its direction, the same in every
kind, with each output at exactly the place of its partner input on the
facing edge of the neighbour. For example ``o_req_link`` bit k of the east
entry sits on the east edge at the same height as ``i_req_link`` bit k of
the west entry on the west edge, so in the top the two meet with a
straight M4 wire across the channel. The north and south edges pair the
same way on M5.

Synthesis packs each four-entry port array into one bus with the north
entry in the most significant slice, so bit k of direction d (north 0 to
west 3) is bus bit (3 - d) times the width plus k. On each edge the pairs
of the request network (link out, link in, credit out, credit in) come
first and those of the response network follow, four tracks apart and
centred on the edge. The pins are on M4 on the east and west edges and on
M5 on the north and south edges, on the tracks that the top also has.

``o_reach`` is one port that feeds all four neighbours, and a port has one
pin, so it can face only one of them. It sits at the east end of the
south edge, exactly facing ``i_nbr_reach`` of the tile below at the east
end of its north edge. The east and west slices of ``i_nbr_reach`` sit at
the south ends of their edges, one channel away from the west
neighbour's ``o_reach``, and the south slice beside ``o_reach``. The
reach vectors from the east and south neighbours go round one tile in the
top. They leave a register and end in one, so the top has time for that.

The other ports of the tile are placed by the flow, and
``syn/mesh2/tile_pin_room.tcl`` keeps them off the stretches of edge that
the mesh pins hold, so that their wires in the top do not cross the links.

Results
~~~~~~~

``make pnr-mesh2`` on the RTL of commit 3ed2382 ran one step at a time on a
machine shared with ``make pnr-tile`` and CI, with the tiles' budgets of
`Constraints`_, the reset gating at the fabric's pins, the tracker file
that builds only the trackers it uses, repair margins of 60 ps for setup
and 20 ps for hold, and the split of the home and the multi-socket bridge
into parts for equivalence. The bridge tile routed with no violation
(306,026 cells at 25%, 2,369 hold buffers) and met setup (+69.2 ps slow,
+223.5 ps fast) and hold at the slow corner (+48.2 ps), but missed hold at
the fast corner by 7.1 ps on ``o_req_credit[6]``. That output leaves a
register whose clock arrives at 330.6 ps, and sign-off captures it at the
late end of the fast window, 381.2 ps. Every unit and part of the bridge
tile was proved equal but the tracker file, which ran out of its 7 GB after
975 s. The bridge and I/O tile met every timing item (+33.5 and +207.0 ps
of setup, +39.1 and +5.4 ps of hold, 357,149 cells at 28%, 3,273 hold
buffers, no violation). Its abstract and its equivalence check were stopped
to free memory before they finished. The bridge and socket tile's layout
was killed twice when the machine ran out of memory, once in global
placement and once in detailed routing, and the mesh top was not laid out.
A trial layout of the bridge and socket tile on the same budgets and
margins, but on RTL from before commit 08e950e moved the reset gating to
the fabric's pins, missed setup at the slow corner by 55.2 ps, from a
response router output register (``g_output[3].u_output.link_payload_r[7]``)
with 446 ps of buffered wire to ``o_rsp_link[140]``, and hold at the fast
corner by 9.9 ps on ``o_req_credit[6]``.

Every kind of tile and the top were also laid out on the RTL of commit
c0db7b8, with the reset gating still in the units, 500 ps on the tiles'
other ports and the layout settings of that commit. The bridge tile met
every item (setup +29.7 ps slow and +211.4 ps fast, hold +29.0 ps slow and
+7.2 ps fast, 1,414 hold buffers), and so did the bridge and I/O tile
(+70.3, +239.4, +37.1 and +8.6 ps, 2,562 hold buffers). The bridge and
socket tile missed setup at the slow corner by 0.6 ps (a returned credit,
``i_req_credit[6]``, through the request router's allocators into
``g_output[2].u_output.link_payload_r[53]``) and hold at the fast corner by
1.4 ps (``o_mem_w[16]``), with 651,372 cells at 52% and 2,960 hold buffers.
The top routed with no DRC violation and was proved equal in its check,
every path between tiles met (+341.5 ps setup, +143.6 ps hold), and it
missed setup by 6,411.4 ps slow and 4,986.0 ps fast and hold by 163.9 ps
fast, all on the reset into the bridge and socket tile, whose timing model
gives its reset pin a setup time of 6,987.2 ps. Equivalence proved every
unit of the three tiles but the home (no answer in about 1,200 s each) and
the multi-socket bridge (no answer, 60 s).

The table below and the text after it, to the end of `Credits between
tiles`_, are from the layouts on the RTL of commit 337a987 and those before
them. The figures of the table were taken by ``make pnr-mesh2`` with
``PNR_THREADS=4`` and ``SYN_THREADS=2``, one step at a time
(``MESH2_STEPS``), on a machine shared with other work, so the times are
wall times. Every kind of tile was synthesized and laid out again in this
run with the settings of that commit, the bridge and the bridge and I/O
tiles each beside the bridge and socket tile, and the top was laid out on
the abstracts and models of these three. The memory is the peak of the
largest step of the layout and of the largest process of the equivalence
checks, beside which the check of its certificate took another 2.1 GB.

==============================  ==================  ==================  ==================  ====================
figure (``make pnr-mesh2``)     bridge              bridge and I/O      bridge and socket   mesh top
==============================  ==================  ==================  ==================  ====================
die                             518 um square       518 um square       518 um square       1,228 um square
cell area, utilization          69,248 um2, 26%     76,279 um2, 29%     144,130 um2, 55%    1,077,470 um2 with
                                                                                            the tiles, 72%
standard cells, macros          329,526, 14         378,890, 14         689,079, 34         85,614, 4 tiles
hold buffers added in layout    1,089               707                 4,267               4,499
detailed route                  307,405 nets, none  357,409 nets, none  665,930 nets, none  40,357 nets, none
                                unrouted, no DRC    unrouted, no DRC    unrouted, no DRC    unrouted, no DRC
                                violation           violation           violation           violation
port clock latency, slow        532.2 to 632.4 ps   478.3 to 556.3 ps   621.1 to 724.9 ps   1,243.2 to
                                                                                            1,426.1 ps
port clock latency, fast        321.3 to 389.3 ps   284.4 to 336.6 ps   366.3 to 447.6 ps   766.7 to 903.6 ps
setup, slow corner              met, 36.7 ps        met, 51.5 ps        missed, -137.6 ps   missed, -1,690.6 ps
hold, slow corner               met, 38.1 ps        met, 30.2 ps        met, 30.0 ps        met, 47.8 ps
setup, fast corner              met, 193.5 ps       met, 223.8 ps       met, 130.1 ps       missed, -994.3 ps
hold, fast corner               met, 0.9 ps         met, 11.6 ps        met, 2.3 ps         missed, -28.8 ps
equivalence with the RTL        8 of 9 checks       8 of 10 checks      8 of 10 checks      proved equal in 5 s
                                equal, the home no  equal, the NI and   equal, the bridge
                                answer              the home no answer  and the home no
                                                                        answer
layout, then checks             30, then 9          16, then 10         45, then 20         9, then 2 minutes
                                minutes, then 28    minutes, then 35    minutes, then 28
                                of equivalence      of equivalence      of equivalence
peak memory                     4.7 GB, 5.7 GB in   5.1 GB, 6.5 GB in   9.4 GB, 6.3 GB in   6.2 GB in the GDS
                                equivalence         equivalence         equivalence         merge, 3.0 GB in
                                                                                            layout
==============================  ==================  ==================  ==================  ====================

The bridge and the bridge and I/O tiles meet every layout item, and the
bridge and socket tile misses setup at the slow corner. No tile passes
equivalence. The home gives no answer in every tile, and the
multi-socket bridge and the NI of the bridge and I/O tile give none
either. The top
routes cleanly and is proved equal to ``cz_fabric`` with its four tiles
compared at their pins, but misses setup at both corners and hold at the
fast one. So ``make pnr-mesh2`` fails.

By this run the bridge and socket tile had been laid out three times with
these settings. The second layout gave its repairs a price of area for
speed of 20 against the layout tool's default of 1.2. That setting was
taken back, because the first layout, at the default, came out better, and
this run is at the default again. The top had been laid out four times, the
bridge and I/O tile three times (the first before the repair margins) and
the bridge tile twice (the first before the macro ring, the 5 um halo, the
pin keep-out, the repair margins and the copy of the fakeregfile_128x64
abstract were set). The bridge and I/O tile missed hold at the fast corner
by 0.4 ps at best before and meets it in this run. Where an item still
missed, this is the best figure of each design over those layouts:

=====================  ====================  ====================  ===============================
item                   design                best figure           layout (``make pnr-mesh2``)
=====================  ====================  ====================  ===============================
setup, slow corner     bridge and socket     missed, -78.0 ps      first, default price
equivalence            every tile            home not decided      every check so far
setup, slow corner     mesh top              missed, -1,690.6 ps   fourth, this run
setup, fast corner     mesh top              missed, -994.3 ps     fourth, this run
hold, fast corner      mesh top              met, 14.2 ps          second
=====================  ====================  ====================  ===============================

The first layout of the bridge and socket tile had 144,584 um2 of cells
(55%), 703,960 cells, 5,553 hold buffers, no DRC violation, 25.1 and
3.2 ps of hold and 165.7 ps of setup at the fast corner, in 30 minutes of
layout and 9.2 GB.

The equivalence checks of the tiles run unit by unit (see Equivalence
unit by unit). The bridge and I/O tile adds the I/O port (``cz_iop``) and
the bridge and socket tile the multi-socket bridge (``cz_sock``). In this
run the home and the multi-socket bridge were still checked as one unit
each, before they were split into their parts. These are the checks of
this run, in the order they ran, time in seconds:

====================  ========================  ==================  ==================  ====================
unit                  RTL module                bridge              bridge and I/O      bridge and socket
====================  ========================  ==================  ==================  ====================
``g_bridge.u_mem``    ``cz_mem``                equal, 9            equal, 9            equal, 17
``g_iop.u_iop``       ``cz_iop``                not built           equal, 34           not built
``g_sock.u_sock``     ``cz_sock``               not built           not built           no answer, 63
``u_agent``           ``cz_agent``              equal, 27           equal, 23           equal, 29
``u_cfg_rx``          ``cz_cfg_rx``             equal, 2            equal, 2            equal, 3
``u_home``            ``cz_home``               no answer, 1,201    no answer, 1,172    no answer, 1,106
``u_ni``              ``cz_ni``                 equal, 302          no answer, 753      equal, 25
``u_reach``           ``cz_reach``              equal, 1            equal, 1            equal, 1
``u_req_rtr``         ``cz_rtr``, NUM_VC = 2    equal, 17           equal, 15           equal, 15
``u_rsp_rtr``         ``cz_rtr``, NUM_VC = 4    equal, 55           equal, 54           equal, 43
the top               ``cz_tile`` with boxes    equal, 3            equal, 1            equal, 1
====================  ========================  ==================  ==================  ====================

The multi-socket bridge ran out of its 8 GB after 63 s, as it did in the
layouts before. The home ran out of its 8 GB in the bridge and I/O and
the bridge and socket tiles, and out of its 1,200 s in the bridge tile.
The NI of the bridge and I/O tile is the same unit, with the same
parameters, as the NI of the bridge tile, which was proved equal in
302 s. In the bridge and I/O tile the search found no relation between
the registers of the RTL and the routed NI within its share of the time
(750 s) and left outputs toward the agent undecided. In the layout
before, the bridge tile's NI took 582 s.

The check script looked for the unit's clock input only in a wrapper
that is written when layout leaves some of the unit's outputs undriven.
A unit without one was checked with no clock and no reset named, so the
search had to relate the two designs from any power-up state. In the
bridge tile layout leaves the NI's outputs to the I/O port undriven,
while in the bridge and I/O tile the I/O port reads them. So the
bridge and I/O tile's NI was most likely checked without its reset, and
its verdict is the one the checker gives when a reset is missing. On the
synthesis netlist of a tile, which has no undriven outputs, the NI check
without a reset also found no relation between the registers, and with
the reset named it was proved. Every check of a unit with a clock input
now names the clock and starts after the reset.

Worst paths
~~~~~~~~~~~

The misses, with their worst paths at the slow corner unless noted:

* Bridge and socket tile, -78.0 ps at best and -137.6 ps in this run.
  Two groups of paths of the response router miss. The returned credit
  ``i_rsp_credit[5]`` (south entry) launches at the late end of the port
  clock window and reaches the router's allocators through about 230 ps
  of inverters, because the router sits about 330 um north of the south
  edge. The allocators and the wire on to the west edge then take about
  1,650 ps to the link payload registers of the west output
  (``g_output[4].u_output.link_payload_r[115]``, -75.4 ps in the first
  layout, -134.6 ps into ``link_payload_r[63]`` in the second). Those
  registers sit at the west edge, so the path already runs the shortest
  way from the south pin through the router to the west edge, about
  610 um. On the other side the link payload registers of the east output
  (``g_output[2]``) sit about 160 to 220 um from their pins, and
  ``o_rsp_link[289]`` takes 390 ps of buffered wire after the register,
  where the sender's share is 450 ps (-78.0 ps in the first layout). In
  the request router the same registers sit at their edges. The 20
  fakeram7_256x256 macros of the proxy and local directories fill the
  north and west of the tile, and the proxy bridge most of the east, so
  the response router is pushed north and its output registers toward
  its middle. The credit path needs the register of `Credits between
  tiles`_. The output paths would need each output's link registers
  placed at its own edge, which no setting of the flow does. In this run
  the east output is the worst, -137.6 ps from ``link_payload_r[41]`` to
  ``o_rsp_link[307]``, with 401 ps of buffered wire after the register. A
  returned credit of the east entry (``i_rsp_credit[7]``) misses by 71.6 ps
  into that input's entry count (``g_input[2].u_input.count_r``). A path
  inside the proxy home misses as well, by 79.6 ps, from a tracker
  (``u_trk.trk_r[31][133]``) into the invalidation sequencer's node mask
  (``u_seq.mask_r[33]``). Synthesis gave the same kind of path the least
  slack of the tile (25 ps), and the layouts before did not report it
  among their misses.
* Bridge and I/O tile, fast corner hold, -3.0 ps in the layout before,
  met with 11.6 ps in this run. In that layout ``o_reach[11]`` leaves
  ``u_reach.reach_r[11]``, whose clock arrives 71 ps before the late end
  of the port clock window, and reaches the pin 98 ps later, where the
  receiving tile's register is taken to sit at the late end. The layout
  picks one latest register for both corners, and its own timing saw
  this path as met.
* Mesh top, -1,690.6 ps at the slow corner and -994.3 ps at the fast
  one, from ``i_rst_n`` through tile 3 to ``o_mem_aw_valid[0]``, and hold
  at the fast corner, -28.8 ps at tile 2's ``i_rst_n``. Both come from
  the reset and the timing model of the bridge tile (see `Reset into the
  tiles`_). A second hold miss at the fast corner, -23.0 ps, runs from
  tile 0 to the fabric's output ``o_mem_w_valid[3]``. The output leaves
  the tile 391 ps after its clock pin, whose clock arrives at 480 ps, and
  reaches the fabric's pin at 911 ps. The hold check asks for 934 ps, the
  late end of the port clock window (904 ps) plus 10 ps of uncertainty
  and the port's 20 ps. The L2 inputs into the tiles miss as well (see
  `L2 inputs into the tiles`_).

Credits between tiles
~~~~~~~~~~~~~~~~~~~~~

In the mesh top every path between tiles meets at both corners. In the
top's layout on the RTL of commit 337a987 the worst, a response credit from
tile 0 (``o_rsp_credit[8]``, east entry) into tile 1 (``i_rsp_credit[2]``,
west entry), has 218.5 ps of setup slack at the slow corner, and no path
between tiles has less than 125.4 ps of hold slack, a response link bit
from tile 0 into tile 1 at the fast corner. So only the receiving
tile's own budget misses, in the bridge and socket tile (see Worst paths).
The report of the paths between tiles gives the worst of each group of
mesh ports at both corners:

==========  ===========  ===========  ===========  ===========
group       setup, slow  hold, slow   setup, fast  hold, fast
==========  ===========  ===========  ===========  ===========
req_link    668.9 ps     310.1 ps     1,554.1 ps   156.3 ps
rsp_link    610.5 ps     290.4 ps     1,514.6 ps   125.4 ps
req_credit  319.7 ps     329.6 ps     1,299.1 ps   133.4 ps
rsp_credit  218.5 ps     293.9 ps     1,300.6 ps   140.8 ps
reach       680.5 ps     517.5 ps     1,577.8 ps   231.1 ps
==========  ===========  ===========  ===========  ===========

We did not restructure the router for the credit path, because it cannot
be done without changing a cycle at a cost a tile can carry. An arriving
credit can be spent in the cycle it arrives (see "Router
microarchitecture", section Credits), and it changes the usable VCs of
its port, the VC selection of every head that looks at that port, both
allocators and the entry rule in the same cycle. The grants of one cycle
depend on the credits of all four mesh ports at once, and each credit
names a VC. Computing every outcome from registered state ahead of the
last select needs one copy of the allocators for each combination of
arriving credits, (NUM_VC + 1) to the fourth, which is 81 copies in the
request router and 625 in the response router.

Registering the credit at the pin is the change that would close the
path. The credit loop then takes 4 cycles, which 3-flit VC buffers no
longer cover, so a single VC stream would fall to three flits in four
cycles and the throughput and latency figures of the mesh tests would
move. A fourth slot per VC on the four mesh ports keeps one flit per
cycle, and costs 3,120 flip-flops per tile (4 ports, 6 VCs, 130 bits),
past the routers' budget of 14,000. Either is a change of the router's
cycle behaviour, so it was not made.

Reset into the tiles
~~~~~~~~~~~~~~~~~~~~

``i_rst_n`` is a synchronous reset, timed like any other input. It enters
the fabric 500 ps after the port clock, and in the top about 400 ps of
buffers carry it across the die to the tile pins (see Other ports).
Inside a tile it reaches every flip-flop. A tile now
takes 950 ps at its reset pin, like its other non-mesh ports (see
Constraints), so the tile's own reset tree has to fit in what the fabric's
500 ps and the top's wire leave of the cycle.

The units used to gate their valid and ready outputs with the reset, as
the interface specification asks of the fabric (section Reset and
start-up), for example ``o_w_valid`` of the memory bridge. That made paths
from ``i_rst_n`` through a tile to the fabric's outputs, which missed by
about 464 ps in the top. The agent, the memory bridge and the I/O port no
longer gate the outputs that reach the fabric's pins. ``cz_fabric`` ANDs
each of its L2, AXI and DMA ready and valid outputs with ``i_rst_n``
beside its pins instead, so the rule holds at the pins in every cycle as
before, and the reset no longer crosses a tile on its way to an output.
Inside the fabric a tile's outputs take their reset values from the first
rising edge of reset. The units' reset assertions on those outputs are
now assertions on the fabric's pins, and the top-level testbench checks
the rule at the pins in every test (verification plan, Reset at the
pins). Streams between units inside a tile keep their gating.

The top's layout on the RTL of commit c0db7b8 reported far larger reset
misses (6,411 ps) through the timing model of the bridge and socket tile,
which asked a setup time of 6,987 ps at its reset pin. Models written from
two trial layouts on RTL from before commit 08e950e, which moved the reset
gating to the fabric's pins, agree with the tiles' own timing. The bridge
tile was laid out on the old budgets and the bridge and socket tile on
those of `Constraints`_. On a routed bridge tile the model asks 1,068.9 ps
of setup and 217.5 ps of hold for ``i_rst_n`` at the slow corner, where the
tile's own paths from that pin, timed with zero input delay and its
parasitics, need 1,077.5 and 220.5 ps. On a bridge and socket tile the
figures are 560.8 against 579.1 ps and 563.0 against 557.8 ps. The
input delay does not enter the arcs, and the pin's capacitance is 1 to
3 fF behind the flow's port buffer. Where the old model's figure came
from is not known, and the mesh top was not laid out again on these
models (see Results).

L2 inputs into the tiles
~~~~~~~~~~~~~~~~~~~~~~~~

The L2 ports of the fabric carry the default budget of 500 ps at the
fabric's pins. Each tile was laid out with the same 500 ps at its own
pins, which left nothing for the wire of a 1,228 um top, and in the top's
layouts ``i_l2_presp`` bits missed by 29.4 to 526.0 ps on their way from
the fabric's pins to a tile. A tile now takes 950 ps on these ports as on
its other non-mesh ports, and ``make synth`` still meets 2.5 ns on every
kind of tile with it. The top has not been laid out on tiles with these
budgets.

Not run
-------

* A check that gives an answer for the tracker file, of a slice home on
  the routed tiles and of the proxy home anywhere (see Equivalence unit by
  unit and Results).
* A timing of the mesh top with the tiles' netlists and parasitics in
  place of their models, and a check of each model against the tile's own
  boundary timing before the top uses it.
* A register for the credits between tiles, which is proposed and not made
  (see `Credits between tiles`_).
* Placing each output port's link registers of the response router next
  to its own edge in the bridge and socket tile.
* Port clock references chosen for each corner in ``syn/pnr_ports.tcl``.
  The hook picks the latest register by its arrival at the slow corner, and
  at the fast corner another register can be later, so the layout can see
  an output's hold as met where sign-off does not (``o_req_credit[6]``).
* The reduced build (``CZ_NO_AMO``, ``CZ_NO_IOP``, ``CZ_NO_FT``), which only
  removes logic.
* Hold repair with the layout tool's padding turned off
  (``HOLD_SLACK_MARGIN`` just under zero).
* A layout of the 8 by 8 design. Its timing by ``make synth`` has no wires
  between the tiles, because nothing is placed between them.
