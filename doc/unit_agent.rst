Coherence agent microarchitecture
=================================

``cz_agent`` sits between a tile's L2 controller and its network interface.
The L2 owns lookups and its own array, and the agent owns everything that
leaves the tile: misses, evictions and the answers to forwarded requests.
It has 16 miss trackers, 4 writeback buffers, a probe engine with four L2
probes in flight, and a 64 x 128 RAM that holds miss data until the fill can
go to the L2. The agent emits class Q (requests) and class R (responses)
and sinks class F (forwards, Inv, Recall) and class R (Data, Grant, InvAck,
AmoResult, PutAck). It never holds the class R input, and nothing it does
on class F waits for class Q.

::

   L2 req --> req FIFO --+--> cz_agent_mshr (16) ---------+--> Q mux --> NI Q
                         |     ^      |   |                |
                         |     |      |   +--> R mux --> NI R (Unblock)
                         +--> cz_agent_wb (4) ------------+
                               ^      |                    ^
   NI R --> cz_agent_rx -------+      v                    |
              |           miss data RAM --> cz_agent_fill --> L2 fill
              +--> RAM write  (64 x 128)
   NI F --> cz_agent_probe (4 slots) --> L2 probe
                  ^    +-- L2 probe response, writeback data --> R mux
                  |        (streamed, one FwdGetS copy kept)

The unit is split by function:

=====================  ==========================================================
module                 contents
=====================  ==========================================================
``cz_agent``           request FIFO, home lookup, error report, RAM, assertions
``cz_agent_mshr``      miss trackers, request, AMO and Unblock packets
``cz_agent_wb``        writeback buffers and Put packets
``cz_agent_probe``     class F slots, L2 probes, streamed answers to class F
``cz_agent_rx``        class R intake and miss data writes
``cz_agent_fill``      fill sequencer from the miss data RAM
``cz_agent_tx``        packet multiplexer with a two-flit output FIFO, per class
``cz_agent_pkg``       widths, ids and helper functions of the unit
=====================  ==========================================================

Ports
-----

==================  ===  ===========================  ========================================
port                dir  type                         meaning
==================  ===  ===========================  ========================================
i_clk               in   logic                        clock
i_rst_n             in   logic                        synchronous reset, active low
i_node              in   cz_node_t                    own node (the NI writes ``src``)
i_remap             in   logic [64][6]                home of line L is ``i_remap[cz_fold6(L)]``
i_l2_req_valid      in   logic                        L2 request beat
o_l2_req_ready      out  logic
i_l2_req            in   cz_l2_req_t
o_l2_fill_valid     out  logic                        fill beat to the L2
i_l2_fill_ready     in   logic
o_l2_fill           out  cz_l2_fill_t
o_l2_probe_valid    out  logic                        probe to the L2
i_l2_probe_ready    in   logic
o_l2_probe          out  cz_l2_probe_t
i_l2_presp_valid    in   logic                        probe response beat from the L2
o_l2_presp_ready    out  logic
i_l2_presp          in   cz_l2_presp_t
o_txq_valid         out  logic                        class Q flits to the NI
i_txq_ready         in   logic
o_txq_flit          out  cz_flit_t
o_txr_valid         out  logic                        class R flits to the NI
i_txr_ready         in   logic
o_txr_flit          out  cz_flit_t
i_rxf_valid         in   logic                        class F flits from the NI
o_rxf_ready         out  logic
i_rxf_flit          in   cz_flit_t
i_rxr_valid         in   logic                        class R flits from the NI
o_rxr_ready         out  logic                        high whenever out of reset
i_rxr_flit          in   cz_flit_t
o_err_valid         out  logic [4]                    one-cycle pulse per report, by source
o_err               out  cz_err_rec_t [4]             ERR_UNEXPECTED, message type and line
==================  ===  ===========================  ========================================

Every stream follows the valid/ready rules of the interface specification.
In reset every ready and valid toward the NI is low, also in the first
reset cycle. The four handshake outputs of the L2 port are not gated with
reset in the agent, because ``cz_fabric`` gates them with ``i_rst_n`` at its
pins. They take their reset values at the first rising edge in reset, where
``o_l2_req_ready`` is high and the other three are low, and the request FIFO
takes nothing while ``i_rst_n`` is low.

Miss trackers
-------------

An L2 request waits in a two-entry FIFO, so the L2's ready is a flop. The
head of the FIFO takes the lowest free tracker when three checks pass: a
tracker is free, no writeback buffer holds the line, and no live tracker
holds the line. The last check matters after a fill. The L2 may ask for the
line again (an Upgrade after FILL_S, or an eviction after FILL_E) before the
old tracker's Unblock has left, and the new request then waits for it. A
PutE or PutM waits for the same tracker check, but not for the writeback
check.

A tracker sends its request once. Trackers with a request to send are
picked round robin into a two-entry FIFO of tracker numbers in front of the
class Q multiplexer, and the header is built from the tracker at the FIFO's
head. The FIFO's ready is a flop, so the NI's ready does not reach the
arbiter, and one request still leaves per cycle. The transaction number is
the tracker index (0 to 15). Home answers with Data or, for an Upgrade, Grant,
and the sharers answer with InvAck. The tracker keeps a signed balance:
Data and Grant add their ``acks`` field, and every InvAck subtracts one, so
the acknowledgements may arrive before or after the message that carries
their count. The data flits of an accepted Data go straight from the class
R intake into the tracker's four rows of the miss data RAM.

The fill is requested when the tracker has Data or Grant, the last data
flit is written and the balance is zero. The fill sequencer picks ready
trackers round robin, reads the four rows and passes the beats to the L2
through a four-entry FIFO. The fill kind follows from the request and the
answer:

============  ======================  ============
request       answer                  fill
============  ======================  ============
GetS          Data, grant E           FILL_E
GetS          Data, grant S           FILL_S
GetM          Data, grant M           FILL_M
Upgrade       Grant                   FILL_UPGRADE
Upgrade       Data, grant M           FILL_M
AMO           AmoResult               FILL_AMO
============  ======================  ============

When the L2 accepts the last beat of a line fill or of FILL_UPGRADE, the
tracker queues Unblock to the line's home with the ``trk`` of the Data or
Grant. Home learns nothing from the fill itself, so a probe that home sends
after the Unblock always finds the filled line (see the specification,
"Coherence protocol"). Trackers whose fill is done are picked round robin
into a two-entry FIFO of tracker numbers in front of the class R
multiplexer. The FIFO's ready is a flop, so the NI's ready does not reach
the arbiter, and the FIFO still passes one Unblock per cycle. The tracker
is freed when its Unblock leaves the FIFO.

The home of a line is looked up in the remap table when the tracker is
allocated, and Unblock goes there too, whoever sent the Data (home, a
memory bridge or an owner). The table only changes while the fabric is idle.

An Inv or Recall for a line with a pending Upgrade marks the Upgrade as
lost. If the Upgrade has not yet been picked for sending, it leaves as GetM,
and that choice is queued with the tracker number so that a presented
header never changes.
If it has, home sees an Upgrade from a tile that it no longer names and
treats it as GetM, so either way exactly one request reaches home and the
answer is Data with grant M.

AMOs
----

An AMO is executed at the line's home. It takes a tracker like a miss and
waits for the same checks, so it never leaves while a writeback of its line
is pending or while an older tracker of the line has not sent its Unblock.
The tracker sends the AMO message, a header with ``amo_op``, ``amo_dw`` and
``offset`` and one flit with the L2's ``data[63:0]`` in ``payload[63:0]``
and zeros above. The 16 trackers hold no operands. The operand, the
operation, the size and the offset wait in one staging register from
allocation until the operand flit has left, and an AMO behind it in the
request FIFO waits for that register. Home answers with AmoResult, whose
data flit is written into the tracker's first row of the miss data RAM
like a line beat. The fill sequencer reads it back into a one-beat FILL_AMO
with the old value in ``data[63:0]`` and the ``err`` of the AmoResult, or
sends zero data when ``err`` is set. The tracker is freed when the L2 takes
that beat, and no Unblock is sent.

The agent keeps no copy of the line while the AMO is pending, and home
recalls the L2's copy first. That Recall reaches the probe engine like any
other and probes the L2 with PROBE_INV while the AMO's tracker waits. An S
copy answers RecallAck, and an E or M copy answers RecallData from the L2's
probe response, clean or dirty. The tracker does not react to it, because
its answer comes only after home has had the recall answer.

In a build with ``CZ_NO_AMO`` an AMO takes a tracker that is complete from
the start, sends nothing, and is answered with a one-beat FILL_AMO with
``err`` set, and the staging register is left out. Such an answer has no
order against home's probes, which is why a probe waits while a fill of its
line is under way, and a fill does not start while a probe of its line is
presented.

Writeback buffers
-----------------

An eviction (PutE or PutM, four beats each) takes a free buffer with its
first beat and is accepted with its last, so the L2 keeps the line and
answers probes for it until then. The buffer sends PutM with the line, or
PutE without it, to the line's home with ``txn`` 16 to 19 (16 plus the
buffer number). PutAck echoes that number and the line, and frees the
buffer. Until then the buffer serves any forward or owner Recall for its
line, and no request for the line leaves the tile.

The Put is sent even when a probe has already taken the line from the L2
while the Put waited at the L2 port, because the L2 cannot withdraw it. Home
then no longer names the tile as owner and drops the Put as stale.

Probe engine
------------

Class F messages are single flits. Each takes the lowest free of four slots,
which keeps the fields its answer needs, and its slot number joins a
four-entry queue from which the probes leave in arrival order, with the slot
number as the probe id. The intake stops only when all four slots are busy.
The answers go out in the order in which the L2 returns its probe
responses. The F messages in flight are for different lines, because home
keeps a line busy until the answer has arrived, so the answers need no
order among themselves.

=============  ===========  =============================================  ============
message        probe        answer                                         destination
=============  ===========  =============================================  ============
FwdGetS        PROBE_SHARE  Data (grant S), then CopyBack with ``dirty``   req, home
FwdGetM        PROBE_INV    Data (grant M)                                 req
FwdReadOnce    PROBE_READ   Data (grant S), ``dunit`` UNIT_IOP             req
Inv            PROBE_INV    InvAck                                         req
Recall, owner  PROBE_INV    RecallData with ``dirty``, or RecallAck        home
Recall         PROBE_INV    RecallAck                                      home
=============  ===========  =============================================  ============

Data to a requester copies ``txn`` and ``trk`` from the forward and has
``acks`` zero. Every answer to home copies ``trk``. An InvAck copies ``txn``
and ``trk`` from the Inv. The ``req`` of a FwdReadOnce is the I/O port's
node, and the owner keeps its state: PROBE_READ leaves the L2's copy alone,
and a writeback buffer that serves it keeps its line for later forwards.

No slot stores a line. An answer is built while its probe response arrives.
The first beat of a response starts it and stays on the channel for one
cycle while the data source is chosen: the L2, when it reports E or M and
the message carries data, the writeback buffer that holds the line, when
the L2 reports S or I to a forward or an owner Recall, or none. The header
then leaves, and the data flits follow one a cycle through a one-flit output
register. The L2's beats move only as their flits leave, so the L2 holds
them while class R is busy, and a buffer's line is read a beat at a time.
Home sends PutAck only after the answer served from a buffer has arrived,
so the buffer keeps its line until the last beat has been read. The Data
flits of a FwdGetS are copied into a 512-bit register as they leave, and
the CopyBack is sent from it. A one-beat response, and the four beats of an
E or M line that an Inv or a plain Recall does not carry, are taken at once.

The L2 hands an eviction over with its last beat, which can still sit in
the request FIFO when the probe response arrives with state I. The FIFO
holds two beats, so by then the buffer holds the first beat and is full
within two cycles, and the answer waits until it is. The engine waits for
nothing else, so class F still waits only on class R.

Four slots keep four probes in flight, as the L2 port allows. An earlier
version also held a whole line in each slot, so that responses could be
taken while class R was busy. The rate of answers is set by the class R
output, one flit a cycle, either way, and no credit loop needs the L2's
responses to be taken early, so streaming keeps the probe throughput and
saves three lines of flops. The cost is that the L2's probe response
channel sees ready low while class R is busy, which the handshake rules
allow.

When the L2 answers a forward or an owner Recall with state S or I, the
answer comes from a writeback buffer that holds the line. This is the PutM
crossing a FwdGetM: the L2 gave the line to the buffer before the probe
arrived. An Inv and a Recall without the owner bit never take data from a
buffer. The buffer may hold a line that home has already given away (a
FwdGetS that the buffer served leaves the tile a sharer), and a later
Recall must not return that copy as if it were owned. An owner Recall that
finds the line nowhere is answered with RecallAck. A forward that finds it
nowhere cannot happen under the protocol, and it is answered with ``err``
set and zero data so that the requester does not hang.

Errors
------

A class R message that no tracker or buffer expects is dropped with its
data flits, and so is a class F message type that the agent does not
serve. Each is reported in the cycle after it arrives, with ERR_UNEXPECTED,
the message type and the line. The probe engine also reports, when its
answer ends, a forward that found no owned copy and an Inv or plain Recall
to which the L2 reported E or M, and it still answers both. A tracker
expects Data only before it has Data or Grant, with grant M for GetM and
Upgrade and grant S or E for GetS. It expects Grant only for an Upgrade,
InvAck only for GetM and Upgrade before the fill starts, and AmoResult
only for an AMO that has been sent and not yet answered. A PutAck must
name a buffer whose Put has left, with the same line.

The agent has four error sources, and each drives its own entry of
``o_err_valid`` and ``o_err``. Every source reports at most once a cycle,
but different sources often report together. An unserved class F message
taken in the same cycle as the head of a stray InvAck, for example, gives
two reports in one cycle. We pass each source to the tile as its own entry
of the error log rather than merge them here, because the log already
counts every entry of a cycle and flags the reports it cannot record.

======  ====================  ================================================
entry   source                reports
======  ====================  ================================================
0       probe engine intake   class F message type the agent does not serve
1       probe engine reply    forward without an owned copy, Inv or plain
                              Recall that found E or M
2       miss trackers         Data, Grant, InvAck or AmoResult no tracker
                              expects
3       PutAck check          PutAck for no buffer, an idle one or another
                              line
======  ====================  ================================================

The tile connects them as error log sources 1 to 4 in this order.

Verification
------------

The testbench in ``dv/agent`` drives the agent alone. An L2 model stalls
every channel at random, answers probes in any order from the state at
the probe, keeps evicting lines until their last beat is taken and checks
every fill against the latest value of the line. A home model serves the
agent's requests as a blocking home and plays the other tiles: it sends
forwards, Inv and Recall at random times, InvAcks in any order against
their Data, stale PutAcks, and Data with ``err`` set. It executes each AMO
on its own copy of memory, after recalling every copy of the line, the
agent's included, and answers a misaligned AMO, an unknown operation and a
share of the rest with ``err``. It checks every header field of every
message the agent sends, the data of every Data, CopyBack, RecallData and
PutM, the operand flit of every AMO, that no request or AMO leaves while
the line's writeback is pending, that no fill starts before its Data, every
InvAck or its AmoResult have been delivered, that Unblock follows every
line fill and no AMO, and that every FILL_AMO carries the old value and
``err`` that home sent and finds the L2 without a copy of the line. Every
test runs a cycle watchdog. In a build with ``CZ_NO_AMO`` the model expects
the agent's own error answer instead.

=====================  ========================================================
test                   case
=====================  ========================================================
agent_random_1, _2     random traffic on 12 lines, 2,000 and 3,000 requests
agent_hot_lines        random traffic on 4 lines
agent_many_lines       40 lines, 40 requests open, slow fills (full trackers)
agent_stalls           long stalls on every channel, Data errors, AMOs
agent_reset            four resets in mid-traffic, a request in the first
                       cycle after each
agent_fwd_wb           FwdGetS, FwdGetM, FwdReadOnce and owner Recall served
                       from a writeback buffer (PutE and PutM), then the
                       stale or accepted Put, then a miss that waits for
                       the PutAck
agent_upgrade_inv      Inv and Recall reaching an Upgrade at home and one
                       still in the agent (it must leave as GetM), and an
                       Upgrade that gets its Grant
agent_recall_stale_wb  Recall without the owner bit and Inv meeting a buffer
                       that already served FwdGetS
agent_acks_first       InvAcks long before Data or Grant, and long after Data
agent_full             16 trackers busy with fills stalled, 4 buffers busy
                       with PutAcks held
agent_put_loses        a Put held at the L2 port while FwdGetM, FwdGetS and an
                       owner Recall take its line
agent_unexpected       stray Data, InvAck, PutAck, Grant and a class F type
                       the agent does not serve, a forward for a line the
                       tile does not hold, and an Inv that finds M
agent_amo              AMOs with the L2 in M, E, S and I (the Recall of the
                       requester's own copy answered with RecallData, clean or
                       dirty, or RecallAck), behind a pending writeback, on
                       extreme values at both sizes, and the error outcomes
agent_readonce         FwdReadOnce from the L2 in E and M and from a
                       writeback buffer (PutE and PutM): Data to the I/O
                       port, the state kept, then a forward served again
agent_amo_random       random traffic with a quarter of the requests AMOs,
                       Data and AmoResult errors
agent_err_same_cycle   an unserved class F message taken in every cycle
                       while stray InvAck, Data and PutAck and a forward
                       with no copy are reported. Every report must arrive,
                       and each of the other three sources must report at
                       least once in the cycle of an intake report.
=====================  ========================================================

Three more tests (agent_inv_to_acked_wb, agent_upgrade_after_silent_evict
and agent_inv_keeps_upgrade_copy) replay counterexamples of the protocol
models and are listed with their sequences in the Counterexamples table of
"Coherence protocol". These 20 tests pass in the default and the minimum
build (``make test TESTS=agent_`` with ``BUILD=full`` and ``BUILD=min``).
The three two-socket tests (agent_sock_remote_0, agent_sock_remote_1 and
agent_sock_units) are described in "Carrizozo-DIR verification plan",
section Unit tests, and passed in the last CI run. The testbench also runs
in Verilator through ``dv/coverage.sh '^agent_'``, which builds it with
``--coverage-line`` in both builds. The 17 tests of the table passed there
in both, and merged over both builds they reach every line and branch
point of ``cz_agent_mshr``, ``cz_agent_probe``, ``cz_agent_wb``,
``cz_agent_fill``, ``cz_agent_rx`` and ``cz_agent_tx``. In ``cz_agent``
the only point missed is the body of
the handshake property declaration. This figure is not checked in CI.

Synthesis
---------

``make syn-unit UNIT=cz_agent`` gives 6,672 flip-flops, 30,257 cells and
4,810 um2, of which the miss data RAM's two register file macros take
459 um2, and a worst setup slack of 12 ps by the layout estimate
("Synthesis and timing", Results). With a line stored in every probe slot
it had 7,893 flip-flops and 5,033 um2. The slowest paths are the
allocation of a tracker from the head of the request FIFO, where the line is compared with every tracker and
writeback buffer, and the 16-way round-robin searches of the tracker
arbiters (``cz_rr_arb``), from the pointer through the search into the
register loaded with the picked tracker. None of them crosses a unit
boundary. Two FIFOs of tracker numbers keep the class R and class Q
multiplexers' ready out of the Unblock and request arbiters' pointers.
