Network interface microarchitecture
===================================

``cz_ni`` joins the units of a tile to its two routers. On the way out it
takes packets from seven unit streams in three message classes, writes the
source node and Y-channel bit into each header, drops packets whose
destination cannot be reached, and sends class Q into the request router
and classes F and R into the response router. On the way in it buffers
every VC exactly as a router input would and hands whole packets to six
consumer streams. The NI holds no packet storage beyond a one-flit input
register per unit stream, these VC buffers and its two link registers.
At node K-1 of a build with the multi-socket bridge (parameter ``SOCK``)
it also carries the streams of the bridge's proxy agent and proxy home,
which are described in `The bridge's node`_.

::

   agent Q, iop Q --> stages -> cz_ni_src (Q) --> cz_ni_tx (2 VCs) --> request router
   home F ----------> stage --> cz_ni_src (F) --+
   agent R, home R,                             +-> cz_ni_tx (4 VCs) --> response router
   mem R, iop R ----> stages -> cz_ni_src (R) --+
                                   |
                          drop reports -> o_err

   request router --> cz_ni_rx (2 VC buffers) --> home Q
   response router -> cz_ni_rx (4 VC buffers) --> agent F, mem F,
                                                  agent R, home R, iop R

The unit is split into ``cz_ni_stage`` (the input register of one unit
stream), ``cz_ni_src`` (source selection of one class),
``cz_ni_tx`` (credits, VC choice and link register of one router),
``cz_ni_rx`` (ejection buffers and consumer streams of one router) and
``cz_ni_pkg`` (consumer numbering and the response decode). It uses the
common ``cz_rr_arb`` and ``cz_fifo``.

Ports
-----

Every unit stream is a ``valid``, ``ready`` and ``flit`` triple, and a flit
moves in a cycle in which both ``valid`` and ``ready`` are high. The table
names the valid signal of each stream. The ready of a transmit stream
depends on the NI's own registers and on the head bit of the stream's own
flit, never on another stream, so no path runs combinationally from one
unit through the NI into another. The ready of a receive stream may still
depend on the unit's own ready and valid, and a unit must not derive its
valid from the NI's ready.

=========================  ===  ==================  ==================================================
port                       dir  type                meaning
=========================  ===  ==================  ==================================================
``i_node``                 in   ``cz_node_t``       own node, static
``i_inject_en``            in   ``logic``           new packets may start while high
``i_reach``                in   ``logic [64]``      bit d set when node d can be reached
``i_agent_q_valid``        in   stream              agent requests (class Q)
``i_iop_q_valid``          in   stream              I/O port requests (class Q)
``i_home_f_valid``         in   stream              home forwards and memory commands (class F)
``i_agent_r_valid``        in   stream              agent responses (class R)
``i_home_r_valid``         in   stream              home responses (class R)
``i_mem_r_valid``          in   stream              bridge responses (class R)
``i_iop_r_valid``          in   stream              I/O port responses (class R)
``o_home_q_valid``         out  stream              every class Q packet
``o_agent_f_valid``        out  stream              FwdGetS, FwdGetM, FwdReadOnce, Inv, Recall
``o_mem_f_valid``          out  stream              MemRead, MemWrite
``o_agent_r_valid``        out  stream              class R with ``dunit`` UNIT_AGENT
``o_home_r_valid``         out  stream              class R with ``dunit`` UNIT_HOME
``o_iop_r_valid``          out  stream              class R with ``dunit`` UNIT_IOP
``o_req_link``             out  ``cz_link_t``       into the request router's local input
``i_req_credit``           in   ``cz_credit_t``     credits for that input
``i_req_eject_link``       in   ``cz_link_t``       request router's local output
``o_req_eject_credit``     out  ``cz_credit_t``     credits for the request ejection buffers
``o_rsp_link``             out  ``cz_link_t``       into the response router's local input
``i_rsp_credit``           in   ``cz_credit_t``     credits for that input
``i_rsp_eject_link``       in   ``cz_link_t``       response router's local output
``o_rsp_eject_credit``     out  ``cz_credit_t``     credits for the response ejection buffers
``o_err_valid``            out  ``logic``           one-cycle pulse per dropped packet
``o_err``                  out  ``cz_err_rec_t``    ERR_UNREACHABLE with the message type and line
``i_sock_agent_q_valid``   in   stream              proxy agent requests (class Q), VC 1 only
``i_sock_home_f_valid``    in   stream              proxy home forwards (class F)
``i_sock_agent_r_valid``   in   stream              proxy agent responses (class R)
``i_sock_home_r_valid``    in   stream              proxy home responses (class R)
``o_sock_home_q_valid``    out  stream              class Q with ``dunit`` UNIT_SOCK_HOME
``o_sock_agent_f_valid``   out  stream              class F with ``dunit`` UNIT_SOCK_AGENT
``o_sock_agent_r_valid``   out  stream              class R with ``dunit`` UNIT_SOCK_AGENT
``o_sock_home_r_valid``    out  stream              class R with ``dunit`` UNIT_SOCK_HOME
=========================  ===  ==================  ==================================================

The eight ``sock`` streams exist on every NI, so that one port list serves
every tile. Without ``SOCK`` their inputs are ignored, their readies and
valids are held low, and the decode tables below are those of a plain tile.

A unit writes ``dst``, ``msg``, ``dunit`` and the message fields of a
header and leaves ``src``, ``ybit`` and ``route`` zero. A packet is the
header flit followed by ``cz_msg_data_flits(msg, partial)`` data flits, with
the head bit on the first flit and the tail bit on the last, and its flits
are contiguous on the stream. Once valid is high it must stay high with the
same flit until the flit moves. The NI keeps the same rule on its consumer
streams.

Injection
---------

Every transmit stream enters through ``cz_ni_stage``, a register of one
flit. It takes a flit whenever it is empty or its flit moves on in the
same cycle, so a stream still passes one flit a cycle. The register keeps
the source selection, the reachability lookup and the link arbitration,
which depend on several streams at once, away from the units' own logic.
Before it was added, a bridge's read data ran through the reachability
lookup into the bridge's own RAM read enable in one cycle. The register
costs one cycle of latency on every packet. A directory hit's first
message therefore reaches the router's local input 8 cycles after the
request's head flit, which is the limit given under "Latency figures" in
the interface specification.

Each class has a ``cz_ni_src`` that grants its sources round robin at packet
boundaries. The granted source keeps the class path until its tail flit
has moved, so packets never interleave inside a class. When the head passes
through, ``src`` is set to ``i_node`` and ``ybit`` to ``cz_ybit(src.x,
dst.x)``, which is 0 toward the east and within a column and 1 toward the
west. The bit is never changed after this point.

Class R makes one exception. A head for the proxy agent (``dunit``
UNIT_SOCK_AGENT) whose destination is in its own column but another row
takes ``txn[0]``, the low bit of the proxy agent's tracker, as its
``ybit``. These are the Data packets that the memory bridges of column K-1
send up to node K-1, and this way they climb the column on both R VCs
instead of one (see `The bridge's node`_). The test is made on each source
ahead of the class R source mux, to keep it off the path from the source
arbiter through the reachability lookup to the streams' readies. With one
socket no packet carries UNIT_SOCK_AGENT, so every ``ybit`` is as before.

``cz_ni_tx`` keeps one credit counter per VC of its router's local input,
reset to ``VC_DEPTH`` (3). A credit that arrives in a cycle can be spent in
the same cycle. A head may take any VC of its class that has a credit, and
the choice rotates between the two VCs. The rest of the packet follows on
the same VC. On the response router, F and R share the link flit by flit
under a rotating grant, as they would at a router output, and a class whose
next flit has no credit does not hold up the other. The winner goes into
the link register, so a flit accepted from a unit in cycle t is on the link
in cycle t + 2 at the earliest. With 3 credits and a 3-cycle credit loop one VC alone can
carry a flit every cycle.

``i_inject_en`` gates only the start of a packet. While it is low no head
is accepted, by the input register or past it, and nothing is dropped. A
head that entered the register before the enable fell waits there. A packet whose head has already gone
is finished, because its head already holds VCs in the network. Firmware
lowers the enable only while the fabric is idle, so in practice it gates
heads only.

Unreachable destinations
~~~~~~~~~~~~~~~~~~~~~~~~

While ``i_inject_en`` is high, a head whose ``i_reach[dst]`` bit is clear is
not sent. The NI accepts it and every following flit of the packet from
the unit and discards them, and ``o_err_valid`` pulses in the cycle after
the head was taken from the input register, with ``o_err`` holding ERR_UNREACHABLE, the message
type and the line. One report leaves per cycle. When two classes find an
unreachable head in the same cycle they take turns, and the other head
waits a cycle with ready low. For example, if tile 9 has ``i_reach[12]``
clear and the agent offers a four-beat PutM to node 12, the agent sees five
flits accepted in five cycles, no flit reaches the request router, and one
report with ``msg`` MSG_PUTM appears. The report pulses in the cycle after
the head leaves the input register.

Ejection
--------

``cz_ni_rx`` has a ``VC_DEPTH`` flit buffer per VC. A flit on the router's
local output link is written in the cycle it is on the link and can be
offered to its consumer in the next cycle. The oldest flit of a VC, when
it is a head, names its consumer:

=============  ======================================  =====================
VCs            header                                  consumer stream
=============  ======================================  =====================
request 0, 1   any                                     ``o_home_q``
response 0, 1  MemRead, MemWrite                       ``o_mem_f``
response 0, 1  any other                               ``o_agent_f``
response 2, 3  ``dunit`` UNIT_HOME                     ``o_home_r``
response 2, 3  ``dunit`` UNIT_IOP                      ``o_iop_r``
response 2, 3  ``dunit`` UNIT_AGENT                    ``o_agent_r``
=============  ======================================  =====================

A class R packet with ``dunit`` UNIT_MEM is a protocol error, which an
assertion flags. It goes to the agent stream so that it cannot block its VC.

A free consumer stream picks, round robin, one of the VCs whose oldest flit
is a head for it, and it is bound to that VC from the cycle it offers the
head until its tail has moved. Binding at the offer keeps the offered flit
stable while the consumer holds ready low, which it may do for as long as
it likes. The flits of a packet then stay in the VC buffer uncredited.

A stalled consumer holds only the VCs whose oldest packets are its own.
Packets on other VCs go on to their consumers. Within one VC packets leave
in arrival order, so a packet for another consumer can wait behind a
stalled one. For example, with the agent holding ``i_agent_f_ready`` low,
both F VCs can fill with agent packets, and a MemRead that arrives behind
them waits until the agent takes them. Class Q and class R are not
affected.

Each freed slot owes one credit to the router. Several consumers can take
flits in the same cycle, but the credit wire carries one credit a cycle, so
the NI keeps a small count of owed credits per VC and returns them one per
cycle, rotating between VCs. A credit normally leaves in the cycle after its
flit was taken, as from a router input. The link brings at most one flit a
cycle, so the owed counts stay small, and a buffer slot plus its owed
credit never exceeds ``VC_DEPTH``.

The bridge's node
-----------------

The bridge sits at node K-1, and with ``SOCK`` set the NI there takes its
four transmit streams and feeds its four consumers. The proxy agent's
requests have a class path of their own, with its own ``cz_ni_src``, and
the request link carries two classes like the response link does. Class 0
is the tile's own class Q (agent and I/O port) and takes only VC 0, and
class 1 is the proxy agent's and takes only VC 1. The proxy agent's
requests therefore never wait behind the tile's, nor behind requests for
the proxy home that fill the ejection buffers. Every other node keeps one
class Q path on both VCs as before. The bridge's F source joins the home's
in the F selection, and its two R sources join the four of the tile in the
R selection, so a drop report can come from four classes at this node.

On ejection the request buffers are split by ``dunit`` between the home
slice and the proxy home, and the response buffers gain three consumers:

=============  ======================================  ==========================
VCs            header                                  consumer stream
=============  ======================================  ==========================
request 0, 1   ``dunit`` UNIT_SOCK_HOME                ``o_sock_home_q``
request 0, 1   any other                               ``o_home_q``
response 0, 1  MemRead, MemWrite                       ``o_mem_f``
response 0, 1  ``dunit`` UNIT_SOCK_AGENT               ``o_sock_agent_f``
response 0, 1  any other                               ``o_agent_f``
response 2, 3  ``dunit`` UNIT_SOCK_AGENT               ``o_sock_agent_r``
response 2, 3  ``dunit`` UNIT_SOCK_HOME                ``o_sock_home_r``
=============  ======================================  ==========================

Class R with UNIT_HOME, UNIT_IOP and UNIT_AGENT goes where the first table
sends it. With two sockets the remap table names no home at node K-1, so
every class Q packet there is for the proxy home. A plain tile that
receives a bridge unit sends it to its agent, as it does with any unit it
does not have. An assertion checks at node K-1 that exactly the heads
whose ``runit`` is UNIT_SOCK_AGENT take VC 1 of the request link.

Each class R VC at node K-1 also has a spill buffer of five flits, one whole
Data packet, behind its three credited slots. A flit moves into it as soon
as there is room, and its credit goes back to the router then, not when the
consumer takes it. Consumers read the spill buffers as they read the
credited slots elsewhere, one cycle later.

We added them for streams of remote reads. Every read that this socket
serves for the other one ends in a Data packet to the proxy agent, and its
stream is bound to one VC while the packet on the other VC waits. With only
the three slots that waiting packet kept its output VC in the router and
stopped the packets behind it in the mesh. In ``sock_stream_read_k8`` with
``+ops=8`` the RSP class out of the home socket then carried 1,477 flits in
the test's 2,000 cycles, and with the spill buffers it carries 1,609. The
two buffers hold 1,300 bits in flip-flops and exist only with ``SOCK``.
Spreading that Data over both R VCs of column K-1 (see `Injection`_) left
the test's figure where it was, because the proxy agent's trackers set
the rate then ("Multi-socket bridge microarchitecture", Sizing).

The request buffers at node K-1 keep a copy of their oldest flit in a
register of its own, loaded in the cycle before it becomes the oldest, from
the incoming flit or from the next slot. The consumers read that register
instead of a mux over the slots. Timing and contents are the same as
elsewhere, and an assertion checks that the copy equals the slot it stands
for. We did this for timing, because the head goes to both the home and the
proxy home, and the read mux started the slowest path of tile K-1.

Reset
-----

All control state is reset synchronously by ``i_rst_n``. In reset every
ready and every consumer valid is held low, so no transfer takes place, and
the credit counters return to 3. A unit can offer a head during reset and
it is accepted in the first cycle after reset if ``i_inject_en`` is high.
Packets in flight at reset are lost, which the rest of the fabric also
assumes since it shares the reset.

Verification
------------

``dv/mesh`` holds two testbenches that share traffic generators, checking
sinks and a scoreboard. Generators send random packets of every message
type, with the length that the message type and ``partial`` give, and the
packet number in the line field. Sinks apply random and long backpressure,
and the scoreboard checks that every packet is delivered exactly once, to
the consumer that the decode table names, with its header (including
``src`` and ``ybit``) and its data intact.

``tb_ni`` drives one NI against two modelled router ports that loop
injected packets back on random VCs of the same class. It checks credits,
VC classes and header fill at the link, unreachable drops and reports, a
held injection, a stalled agent F stream while the other classes keep
moving, and a reset in mid-traffic followed by traffic in the first cycle
after it. ``tb_mesh_k2`` and ``tb_mesh_k8`` build K by K meshes of both
routers and an NI per tile, and take ``+test=NAME``:

==============  =================================================================
test            what it checks
==============  =================================================================
``random``      mixed traffic in all classes with backpressure, until drained
``transpose``   node (y, x) sends to (x, y), the diagonal stays quiet
``latency``     zero-load latency along a 14-hop path, both directions
``stream``      one source streaming to one consumer, across the mesh and locally
``throughput``  uniform random single-flit class R, saturated, consumers ready
``reset``       three resets in mid-traffic, traffic from the first cycle after
``hold``        injection held from reset and in mid-traffic, nothing lost
``unreach``     a random fifth of the destinations unreachable per tile
==============  =================================================================

Both testbenches build NIs without ``SOCK``. ``tb_ni_sock`` builds the NI
of node K-1 with ``SOCK`` against the same router models. All eleven
transmit streams send random packets of their classes with every unit
the bridge uses, and the testbench checks each packet at the consumer
that the tables of `The bridge's node`_ name, with its header and data,
and every head on the request link against its VC (VC 1 exactly when
``runit`` is UNIT_SOCK_AGENT). ``ni_sock_s1`` runs with the consumers
ready 70% of the time and ``ni_sock_s2`` with 30%.

The latency test asserts that a multi-flit head takes exactly 3 cycles per
hop and a single-flit packet exactly 2, on both networks. It also reports
the latency through the NIs and one router (0 hops), which is 5 cycles for
a single-flit packet and 6 for a head of a multi-flit packet, from the
cycle the head leaves the sending unit to the cycle it reaches the
consumer. The stream test asserts that a stream of single-flit packets from one
unit reaches its consumer at one flit per cycle, which holds only if the
NI spends a credit in the cycle it arrives and returns ejection credits
without delay. It reports the rate of five-flit streams without a limit.
The throughput test measures accepted flits per node per cycle over 2,000
cycles after a 1,000-cycle warm-up and fails below 0.30.

Results
-------

The network figures are printed by ``make test`` (``mesh8_latency``,
``mesh8_stream`` and ``mesh8_throughput``), the throughput in both builds.

=========================================  ==================================
measurement                                result
=========================================  ==================================
hop latency, multi-flit head               3 cycles, both networks
hop latency, single-flit packet            2 cycles, both networks
NI to NI through one router (0 hops)       6 cycles multi-flit, 5 single-flit
single-flit stream, one source             1.00 flit per cycle
five-flit stream over 14 hops              0.76 to 0.79 flit per cycle
8 by 8 uniform random single-flit class R  0.335 flits per node per cycle
                                           in both builds (target 0.30)
synthesis, one NI, slow corner             3,685 flip-flops, 2.5 ns met by 61 ps
                                           (``make syn-unit UNIT=cz_ni``)
=========================================  ==================================

The throughput figure is set by the routers, which hold back an injected
head while a packet already in the mesh needs the last buffer slot of its
output VC ("Router microarchitecture", section Allocation). An offered load of
0.28 flits per node per cycle is accepted in full, and past saturation the
accepted rate keeps rising to the figure above instead of falling. It was
0.346 (0.349 without fault tolerance) before a held-back head kept its
entry count through cycles in which it cannot bid, which lets injected
heads in more often at saturation. The links
through the middle of the mesh then run at about two thirds of their
capacity, equally in both directions. Synthesis used 0.5 ns input and output
delays on every port. Its longest path runs from the class R source
arbiter through the arbiter of unreachable reports to the ready of a class
Q stream. It starts at an NI register, because every stream's valid and
flit now stop at the input registers. Of the 3,685 flip-flops, 917 are
the seven input registers.
