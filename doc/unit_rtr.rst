Router microarchitecture
========================

``cz_rtr`` is a five-port wormhole router with credit flow control. Every
tile has two of them: the request router with two VCs (class Q on VCs 0 and
1) and the response router with four (class F on VCs 0 and 1, class R on VCs
2 and 3). Each input VC holds three flits, which is exactly what the 3-cycle
credit loop needs for one flit per cycle on one VC. The local port connects
to the NI, which behaves like a neighbouring router on both sides.

::

              +-------------------------------------------------------+
   in link -->| cz_route -> VC buffers (3 flits) --+                  |
   (x5)       |             + VC state            |                  |
   credit <---| credit reg <-----------+          v                  |
              |                        |   VC allocator (stage 1)    |
              |                        |   switch allocator (stage 2)|
              |                        |          |                  |
              |                        +---- crossbar -> link reg ---|--> out link
              |              credit counters, held bits <------------|--- credit
              +-------------------------------------------------------+

The unit is split into ``cz_route`` (route computation), ``cz_rtr_input``
(one per input port), ``cz_rtr_valloc``, ``cz_rtr_salloc`` and
``cz_rtr_output`` (one per output port), with shared types in
``cz_rtr_pkg``.

Ports
-----

Port arrays are indexed by ``cz_port_e``: 0 local, 1 north, 2 east, 3 south,
4 west. Four-bit masks are indexed by direction (``DIR_NORTH`` to
``DIR_WEST``), so bit ``d`` belongs to port ``d + 1``.

================  ===  ===========================  ====================================================
port              dir  type                         meaning
================  ===  ===========================  ====================================================
``i_node``        in   ``cz_node_t``                own coordinates, static
``i_link_good``   in   ``logic [3:0]``              per direction, masks input valid and credits
``i_in_link``     in   ``cz_link_t [5]``            flits from the upstream output link registers
``o_in_credit``   out  ``cz_credit_t [5]``          registered credit per freed input slot
``o_out_link``    out  ``cz_link_t [5]``            output link registers
``i_out_credit``  in   ``cz_credit_t [5]``          credits from the downstream inputs
``i_usable``      in   ``logic [64][1:0]``          per destination, bit 0 X port usable, bit 1 Y port
``i_nbr_pf``      in   ``logic [3:0]``              potentially-faulty bit of each neighbour
================  ===  ===========================  ====================================================

``NUM_VC`` must be 2 or 4. ``K`` gives the mesh size. A port that points off
the mesh is masked like a failed link, so the tile may drive anything there.

Pipeline
--------

A flit is written into its input VC at the end of the cycle in which it is
on the link. A multi-flit head then takes one cycle for VC allocation and
one for switch allocation, which loads the output link register. A
single-flit packet needs no VC allocation and goes to the switch in the
cycle after it is written. Counting from the cycle in which a head is on
the incoming link to the cycle in which it is on the outgoing link, a hop
takes 3 cycles for a multi-flit packet and 2 for a single-flit packet.

======  ==========================================  ======================
cycle   multi-flit head                             single-flit packet
======  ==========================================  ======================
0       on the input link, routed, written          same
1       VC allocation                               switch allocation
2       switch allocation, crossbar, link register  on the output link
3       on the output link                          (next router cycle 0)
======  ==========================================  ======================

Data flits follow the head at one per cycle as long as credits last. Two
multi-flit packets back to back on one input VC leave one idle cycle
between them, because the second head can ask for its VC only after the
first tail has left.

Route computation
-----------------

``cz_route`` runs on the flit on the input link, so its result is ready as
the head is written. It writes two ports into the header's 6-bit ``route``
field in the buffer: a preferred port (bits 2:0) and a fallback port (bits
5:3). Both are the same port when only one is productive, and both are the
local port when the packet has arrived. No other per-slot state is kept.
When the head wins the switch, the route field is cleared again, so the
next router and the NI see the header as the NI sent it.

A port is productive when it brings the packet closer to its destination,
so there is at most one X port and one Y port. In the plain build
(``CZ_NO_FT``), every packet with two productive ports is a tie. With fault
tolerance, each productive port is first dropped if its usable bit for the
destination is clear. If both remain, they are ranked by the MinFT rules
(M. Ahmed, V. Laxmi, M. S. Gaur, "Performance analysis of minimal path fault
tolerant routing in NoC", Journal of Electronics (China) 28(4/5/6), 2011,
section III.2). We compare each port's pair (neighbour on the destination's
row or column, neighbour potentially faulty) and prefer the smaller one, with
the axis bit counting first. This reproduces the paper's three rules:

=================================  =======================================
neighbours                         preferred
=================================  =======================================
neither PF, or both PF             the one off the axis, else a tie
one PF, the other off the axis     the one that is not PF
one PF, the other on the axis      the PF one if it is off the axis
=================================  =======================================

The paper leaves open the case of one PF neighbour with both on the axis,
which happens when the destination is a diagonal neighbour. We take the one
that is not PF there. Each input port keeps one bit that flips on every tie,
so ties alternate between the X and the Y port. For example, at node 27
(row 3, column 3) with destination 45 (row 5, column 5) and no PF neighbour,
neither the east nor the south neighbour is on the destination's axis, so
consecutive heads on one input port go east, south, east and so on.

A head with productive ports but none usable cannot be routed. That is a
configuration error, which an assertion reports. The route then falls back
to the productive ports so the flit keeps moving.

VCs and the double-Y rule
-------------------------

A packet stays in its class, so on the response router a packet that
arrives on VC 0 or 1 leaves on VC 0 or 1. The NI sets the header's ``ybit``
at injection. Every N or S hop must use the class VC that matches it (class
base plus ``ybit``), and E, W and local hops may use either VC of the class.
The allocators see only the VCs that this rule allows.

Allocation
----------

Both allocators are separable with input arbitration first, and every
arbiter is a rotating ``cz_rr_arb``. An input arbiter's pointer moves only
when its winner is also granted at the output.

Over the round robin, two phase counters step every cycle, a port phase
from 0 to 4 and a VC phase from 0 to ``NUM_VC - 1``. When the VC named by
the VC phase, on the input port named by the port phase, asks an allocator,
it has its turn: its input arbiter picks it, and the output (or output VC)
it asks for grants it, whatever the pointers say. A turn leaves the
pointers where they were. Five and ``NUM_VC`` share no factor, so every
pair of input port and VC has its turn once in every ``5 * NUM_VC`` cycles,
10 on the request router and 20 on the response router.

The turns are what bound the wait (see Grant bound). Round robin alone
bounds the wait only of an input that keeps asking for one output, and a
ready VC does not always do so. A single-flit packet asks for its fallback
port whenever its preferred port has no free VC, and the input arbiter
offers another VC of the port whenever that VC can move. The input can
then come back to an output each time just after that output's pointer
has passed it. Arbiters that take their whole order from the phase
counters would bound the wait too, but they share an output unevenly,
because an input that follows an idle one in the order inherits its
turns. They lowered the accepted rate of mesh8_throughput from 0.347 to
0.312 flits per node and cycle (``make test``).

A head can use a port when one of its allowed VCs there is free (held by no
packet) and has a credit. The preferred port is taken when it can be used,
else the fallback port, so the ranking steers traffic at low load without
limiting throughput.

VC allocation (stage 1) takes multi-flit heads only. Each input port picks
one waiting head, then one of the usable VCs at that head's port with a
second two-way arbiter. Each output VC then picks one of the input ports
asking for it. The winner holds the output VC until its tail wins the
switch. The VC is free again from the next cycle, because credits already
keep the next packet from overrunning the downstream buffer.

Switch allocation (stage 2) takes the front flit of every VC that holds an
output VC and has a credit for it, and every single-flit packet that can use
a port. A single-flit packet picks its output VC here, among the free ones,
and never holds it. Each input port picks one VC, and each output port picks
one input port. A single-flit packet and a new head can take the same free
output VC in the same cycle. That is harmless, since the single flit leaves
first and forms a whole packet on that VC.

Entry into the mesh
~~~~~~~~~~~~~~~~~~~

A head from the local port must not take the last buffer slot that a packet
already in the mesh is waiting for. When the output VC it would use has only
one credit left, counting a credit that arrives in the same cycle, the head
bids for the switch only in a cycle in which no other input bids for that
output. A single-flit packet from the local port picks a VC with two or more
credits when its port has one. The local output is exempt. A local VC whose
head has bid for 15 cycles without winning the switch bids like any other
input until it wins, so injection can be slowed but never shut out. The
count is kept per VC. With one count for the port, a VC that is held off in
each of its turns could see the other local VCs win and restart the count
forever.

The count starts when a head reaches the front of the VC and is cleared
only when that head wins the switch. A cycle in which the head cannot bid,
because no usable VC at its port is free with a credit, leaves the count
as it is. Next to a hot spot the output toward it gets its credits back one
at a time, and the through inputs take each one in the cycle it arrives, so
a count of unbroken bids never ran out there. For example, in
``sock_stream_read_k8`` a local head of the request router at node 34 could
bid in only 50 of the 1,083 cycles it waited, and it was never allowed to
request. In ``rtr_req_entry`` and ``rtr_rsp_entry`` the west input and the
local input send to one east output whose credits come back after up to 32
cycles. The local input must get at least one packet in 25. It gets about
one in 16, and with the count of unbroken bids it got 2 of 1,306.

At zero load every output VC holds three credits, so the rule changes
neither latency nor the one-flit-per-cycle stream from a single source. It
matters at saturation, when every NI keeps its local input full. With plain
round robin the local input wins an output as often as a through port, and
an injected flit then often fills the slot that the next flit of a through
packet needed. That packet stalls with its input buffer full, the input
behind it stalls in turn, and the blocking spreads back across the mesh. For
example, without the rule the 8 by 8 response network under uniform random
single-flit traffic left even the busiest links through the middle of the
mesh idle more than a quarter of the time at saturation. The half of the double-Y network that
also carries same-column packets (X+ and Y0) backed up first, so westbound
packets took most of the remaining capacity. With the rule both directions
carry the same load and the accepted rate rises past the target (see the
network interface document, section Results).

Credits
-------

Each output VC has a credit counter that resets to 3 and a held bit. A flit
that wins the switch spends a credit, and the input it leaves registers a
credit back to its upstream. An incoming credit can be spent by the switch
allocator in the cycle it arrives, so the loop is 3 cycles: the switch
cycle, the link cycle, and the downstream switch cycle that frees the slot
and registers the credit.

The output port also reports which VCs have a spare credit, which means two
or more counting one that arrives in the cycle. Only the entry rule above
uses it.

Receiver isolation and reset
----------------------------

The valid bit of each input link and of each incoming credit is ANDed with
the port's link-good bit, which is also cleared for ports off the mesh
edge. A dead neighbour or failed link therefore writes nothing and returns
no credit, even when it drives X. The local port is always good.

Reset is synchronous. It clears every buffer count, pointer, allocation
state, credit counter (to 3), held bit, phase counter, arbiter pointer, tie
bit and entry wait counter, and the valid bits of the output links and
credits.
Buffer contents and link payloads are not reset. The router accepts a flit
in the first cycle after reset.

Area
----

The budget for both routers of a tile is 14,000 flops. The parts below are
counted from the RTL, and the totals are what synthesis at the 2.5 ns clock
reports.

================================  ========  ========
part                              2 VCs     4 VCs
================================  ========  ========
input buffers (130 bits a slot)   3,900     7,800
output link registers             660       665
credit registers                  10        15
output VC state                   30        60
input VC state                    90        180
phase counters and pointers       74        115
entry wait counters               8         16
total after synthesis             4,768     8,851
================================  ========  ========

The two routers take 13,619 flops (``make syn-routers``). An input VC
keeps a 2-bit read pointer, a 2-bit count, its held flag, its output port
and the VC within its class. The output VC number itself is rebuilt from
the input VC's class.

Assertions
----------

The concurrent assertions sample the reset like any other input instead of
using ``disable iff``, so the edge that ends reset does not check values
driven during reset.

==========================  =================================================
assertion                   checks
==========================  =================================================
``a_credit_no_overflow``    a credit never arrives for a full counter
``a_credit_no_underflow``   a flit is sent only with a credit
``a_no_write_when_full``    no flit is written into a full input VC
``a_hop_productive``        every head leaves on a productive port
``a_y_hop_vc``              an N or S hop uses the VC that matches ``ybit``
``a_one_holder``            a held output VC has exactly one holder
``a_lone_request_granted``  a lone request to an allocator is granted at once
``a_route_known``           every head written has a usable productive port
``a_port_good``             nothing is sent on a masked port
``a_entry_yields``          a local head takes the last credit of a mesh
                            output VC only while no other input bids for
                            that output, or once its wait has run out
==========================  =================================================

Grants are one-hot by the allocators' own assertions, and a lone request to
either allocator is granted in the cycle it is made.

Grant bound
~~~~~~~~~~~

An input VC is ready when it holds an output VC and has a flit and a credit
for it, or when its front flit is a head that can use a port (one of the
VCs that it may take at its preferred or fallback port is free and has a
credit). A ready VC is granted by the switch allocator, or by the VC
allocator for a multi-flit head, within a bound that counts the cycles in
which it stays ready:

==============  ================  ===================
input           request router    response router
==============  ================  ===================
mesh input      10 cycles         20 cycles
local input     40 cycles         80 cycles
==============  ================  ===================

On a mesh input a ready VC asks in every cycle, the VC allocator for a
multi-flit head and the switch allocator otherwise, so it is granted in its
turn, whichever output it asks for. It therefore waits at most
``5 * NUM_VC - 1`` cycles, under the bound of ``5 * NUM_VC``.

On the local input the switch allocator may hold a head off the last credit
of a mesh output (see Entry into the mesh) until it has bid for 15
cycles. From then on it bids in every cycle and wins at its next turn, so it
waits at most ``15 + 5 * NUM_VC - 1`` cycles, 24 on the request router and
34 on the response router. The bound counts ready cycles in a row. Because
the entry count keeps the bids from before a cycle in which the head was not
ready, a head that is ready only now and then also reaches its turn. A
local multi-flit head waiting for its VC is not held off and waits as on a
mesh input.

The bound is proved for all time on both routers ("Carrizozo-DIR
verification plan", section Formal proofs), and ``cz_rtr_sva`` asserts it wherever a
router is simulated.

Verification
------------

The testbench in ``dv/rtr`` drives all five inputs as upstream routers and
models all five downstream inputs with 3-flit buffers and random credit
delays. Packets of 1, 2, 5 and 6 flits are drawn with destinations and VCs
that a minimal double-Y path could deliver to that input. The scoreboard
checks each flit against the packet it belongs to, that packets on an
output VC never interleave, that packets from one input VC leave in order,
that every hop is productive, usable and in class, the Y-hop VC, and that
every packet and credit comes back. The same tests run on both router sizes
and in both builds.

==============  =============================================================
test            what it adds
==============  =============================================================
random          random traffic on every port and VC at a random node
random_stall    heavier injection and credit delays of up to 40 cycles
corner          random traffic at a corner node, with the off-mesh ports
                driven with noise
faults          random usable tables and PF bits (full build)
latency         zero-load hop of 3 and 2 cycles on every input, one flit a
                cycle inside a packet, and a 24-packet stream without a gap
reset           resets in mid-traffic with noise driven during reset, and a
                flit on every input in the first cycle after reset
deadlink        random failed links driven with random values and X
route           lone packets at random nodes and tables, checked against the
                MinFT rules and for alternating ties
tie             lone heads at zero load from every input of a random node,
                ties leaving X, Y, X counted from the last reset
entry           west and local packets for one east output with slow
                credits, at least one packet in 25 from the local input
==============  =============================================================

The twenty tests of the full build and the eighteen that apply to the
build without fault tolerance pass in the simulator, and they passed in
Verilator in the last CI run. Run them with ``TESTS=rtr_ dv/run_tests.sh``.

Formal
------

``formal/rtr/rtr_prop.sby`` proves the router's properties for all time on
one request router and one response router at the centre of a 3 by 3 mesh:
no flit lost or duplicated, packet order per VC, productive hops, the Y-hop
VC, credits and buffers, and the grant bound. "Carrizozo-DIR verification
plan" describes it in section Formal proofs.
