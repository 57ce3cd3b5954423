Synthesis and timing
====================

We synthesize the fabric for the ASAP7 standard cells at the slow corner
(SS, 0.63 V, 100 C, RVT cells) against one 2.5 ns clock. Synthesis runs per
block: one tile's two routers, each unit on its own, one tile, and the whole
8 by 8 design. Every run checks its own figures and ends with a pass or a
fail. The commands, the script that reads the reports and the layout hook
are kept in ``tools/`` (its README says which tool runs each step). The
constraints, the file lists, the router wrapper and the layout settings are
in ``syn/``.

Tops
----

==================  =============================================  ================================
top                 what it holds                                  make target
==================  =============================================  ================================
``cz_syn_routers``  request router (2 VCs) and response router     ``make syn-routers``
                    (4 VCs) of one tile, K = 8
a unit              one of ``cz_ni``, ``cz_reach``, ``cz_mem``,     ``make syn-unit UNIT=cz_mem``
                    ``cz_csr``, ``cz_home`` and ``cz_agent``,
                    K = 8
``cz_tile``         a memory bridge tile, the largest kind         ``make syn-unit UNIT=cz_tile``
``cz_fabric``       the whole 8 by 8 design                        ``make synth``
==================  =============================================  ================================

``make syn-units`` runs every unit top and the tile in turn and ends with a
tally. Each top has its file list in ``syn/`` (``syn/cz_mem.f`` and so on).
The full design uses ``rtl/cz_fabric.f``, and ``make synth`` runs only once
that list exists and the design lints. A top whose file list names a file
that does not exist yet is reported as not run, and the tally never counts
it as passed.

The wrapper ``syn/cz_syn_routers.sv`` instantiates both routers as a tile
does, with the node number as an input. A tile takes its node number as a
strap (``i_node``) that the fabric ties to constants, so one netlist serves
every tile of a kind and no logic is trimmed at edge or corner tiles.

The RAM wrappers ``cz_ram_sp`` and ``cz_ram_1r1w`` stay black boxes in every
run, because layout maps the large ones to macros. Their bits are not in the
flip-flop counts. No timing model of the macros is read yet, so synthesis
takes a box's outputs to be valid 40% into the cycle and its inputs to be
needed 60% into it. A path that starts or ends at a box is only as good as
that guess. Note that the bridge's 32-entry read metadata array is also a
``cz_ram_1r1w`` and is boxed too, although it is small enough to become
flops in layout.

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
traffic runs: the node number is a constant of the tile, and boot firmware
writes the rest before any traffic and leaves it alone after it.

===================  ========================  ===============================
port                 top                       what it holds
===================  ========================  ===============================
``i_node``           NI, reach, bridge, home,  node number
                     agent
``i_link_good``      router pair               live links
``i_nbr_pf``         router pair               potentially faulty neighbours
``i_links``          reach                     link configuration
``i_live``           home, reach               live-tile mask
``i_remap``          agent                     home remap table
===================  ========================  ===============================

The usable-port table ``i_usable`` of the routers is timed, because the
reachability wave rewrites it while packets are in flight.

Results
-------

The figures below are from the make target in the first column, on the RTL
of this landing. The router, home, agent and tile RTL was still changing
while they were taken, so run the target again for current figures.

=====================================  ==========  ========  ==========  ============
make target                            flip-flops  cells     area (um2)  worst setup
                                                                         slack (ps)
=====================================  ==========  ========  ==========  ============
``syn-routers``                        13,598      59,609    8,371       33
``syn-unit UNIT=cz_ni``                2,767       11,440    1,672       17
``syn-unit UNIT=cz_reach``             197         952       130         1,227
``syn-unit UNIT=cz_mem``               1,991       8,510     1,193       44
``syn-unit UNIT=cz_csr``               1,225       5,769     844         464
``syn-unit UNIT=cz_home``              14,439      94,035    12,757      63
``syn-unit UNIT=cz_agent``             7,893       34,156    5,033       2
``syn-unit UNIT=cz_tile``              39,034      200,618   28,039      -4
=====================================  ==========  ========  ==========  ============

The two routers of a tile use 13,598 flip-flops against the budget of
14,000, and the estimate of the microarchitecture document ("Build options
and budgets") was 13,635. The reachability unit adds its 197 flip-flops
beside them (167 in a tile, where the node number is a constant).

The slack is the synthesis tool's estimate of the layout, with wires, the
clock tree and port buffers. Synthesis builds each top just fast enough for
the clock and spends the spare time on area, so a few tens of picoseconds
of slack is the normal outcome even where the logic has far more room. Each
run also times the netlist with ideal clocks and without buffering of the
high-fanout nets (``paths.rpt``). That figure is lower on large tops (the
tile shows -509 ps there) and is not used to judge a run.

Each run leaves its reports in ``build/syn/<top>/``: ``synth.log``,
``results.rpt``, ``cells.rpt``, ``paths.rpt``, ``estimate.rpt``, the netlist
and ``figures.txt``. A run fails when a report is missing, when a figure
does not parse, when two reports disagree on the register count, when a
latch is found, when the flip-flops exceed the budget, or when the slack is
negative.

Worst paths
-----------

=============  ==========================================  ====================================================  =====
top            start                                       end                                                   slack
=============  ==========================================  ====================================================  =====
router pair    ``i_rsp_out_credit[5]``                     ``u_rsp_rtr.g_output[4].u_output.credits_r[1][1]``     33
NI             ``i_mem_r_valid``                           ``o_iop_r_ready``                                     17
bridge         ``i_f_flit[83]``                            ``u_rd_meta/i_we`` (box input)                        44
agent          ``u_mshr.r_id_r[0]``                        ``u_mshr.u_r_arb.ptr_r[1]``                           2
tile           ``g_bridge.u_mem.u_line_buf/o_rdata[125]``  ``g_bridge.u_mem.u_rd_meta/i_re``                     -4
=============  ==========================================  ====================================================  =====

The router's tightest path takes a returned credit through the allocators
into the next value of the output's credit counter, about 2 ns of logic
behind the 500 ps port budget. The NI's runs combinationally from one
source's valid through the class arbitration to another source's ready.

The tile misses by 4 ps. The path starts at the bridge's line buffer RAM
and ends at the read enable of its read metadata RAM, both boxes with the
guessed timing above, so it has 500 ps. The RAM read data is the flit that
the bridge offers the NI. Between packets the NI takes that flit for a
header and looks its destination up in its reachability bits to choose
between sending and dropping, and its ready depends on the choice in the
same cycle. Synthesis can't tell a header from a data beat, so the payload
bits of a beat are on the path too. That ready feeds the bridge's
``start_data``, which is the metadata RAM's read enable. With the macros'
own timing the path may well meet, but it crosses two units in one cycle
and is worth a register on one side.

Layout of the router pair
-------------------------

``make pnr-routers`` lays out the netlist of ``make syn-routers`` with the
stock OpenROAD-flow-scripts and the settings in ``syn/routers/config.mk``,
then times the routed netlist and its extracted parasitics at both corners
with OpenSTA (``syn/routers/corners.tcl``). It is a release step and does not
run in CI.

The first layout was run on a netlist of 13,590 flip-flops (59,451 cells),
from the router RTL one change before the figures above. It gave the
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

* ``make synth``: the full design does not lint yet (``cz_home``
  instantiates a module that ``rtl/cz_fabric.f`` does not list). When it
  does, note that the tile took 1.2 GB and under two minutes of processor
  time, so a flat run of 64 tiles needs far more memory than our 24 GB build
  machine has. Since the node number is a strap, every tile of a kind can
  share one netlist.
* Layout of one tile with its SRAM macros and of the 2 by 2 mesh with a
  1,024-entry directory, and the equivalence check of a routed netlist
  against the RTL. These need timing and layout views of the macros behind
  the RAM wrappers.
* The reduced build (``CZ_NO_AMO``, ``CZ_NO_IOP``, ``CZ_NO_FT``), which only
  removes logic.
