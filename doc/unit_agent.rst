Coherence agent microarchitecture
=================================

``cz_agent`` sits between a tile's L2 controller and its network interface.
The L2 owns lookups and its own array, and the agent owns everything that
leaves the tile: misses, evictions and the answers to forwarded requests.
It has 16 miss trackers, 4 writeback buffers, a probe engine with four L2
probes in flight, and a 64 x 128 RAM that holds miss data until the fill can
go to the L2. The agent emits class Q (requests) and class R (responses)
and sinks class F (forwards, Inv, Recall) and class R (Data, Grant, InvAck,
PutAck). It never holds the class R input, and nothing it does on class F
waits for class Q.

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

The unit is split by function:

=====================  ==========================================================
module                 contents
=====================  ==========================================================
``cz_agent``           request FIFO, home lookup, error report, RAM, assertions
``cz_agent_mshr``      miss trackers, request and Unblock packets
``cz_agent_wb``        writeback buffers and Put packets
``cz_agent_probe``     class F slots, L2 probes, responses to forwards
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
o_err_valid         out  logic                        one-cycle pulse per unexpected message
o_err               out  cz_err_rec_t                 ERR_UNEXPECTED, message type and line
==================  ===  ===========================  ========================================

Every stream follows the valid/ready rules of the interface specification.
In reset every ready and valid output is low.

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

A tracker sends its request once, picked round robin into a one-flit
register in front of the class Q multiplexer. The transaction number is the
tracker index (0 to 15). Home answers with Data or, for an Upgrade, Grant,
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
AMO           none                    FILL_AMO, err
============  ======================  ============

When the L2 accepts the last beat of the fill the tracker queues Unblock to
the line's home with the ``trk`` of the Data or Grant. Home learns nothing
from the fill itself, so a probe that home sends after the Unblock always
finds the filled line (see the specification, "Coherence protocol"). The
tracker is freed when its Unblock is taken by the class R multiplexer.

The home of a line is looked up in the remap table when the tracker is
allocated, and Unblock goes there too, whoever sent the Data (home, a
memory bridge or an owner). The table only changes while the fabric is idle.

An Inv or Recall for a line with a pending Upgrade marks the Upgrade as
lost. If the Upgrade has not yet been picked for sending, it leaves as GetM.
If it has, home sees an Upgrade from a tile that it no longer names and
treats it as GetM, so either way exactly one request reaches home and the
answer is Data with grant M.

AMOs are not executed in this release. An AMO takes a tracker that is
complete from the start, sends nothing, and is answered with a one-beat
FILL_AMO with ``err`` set. When the AMO unit arrives, the tracker will send
the AMO message and wait for AmoResult like any other answer.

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

Class F messages are single flits. Each takes the next of four slots in
arrival order, and each slot sends one probe with the slot number as its
id. The L2 can answer in any order, and a full response (four beats when
the line was E or M) is stored in its slot. Slots then answer in arrival
order on class R. The intake stops only when all four slots are busy, and a
slot needs nothing but class R and the L2 probe channels to finish, so
class F never waits on class Q.

=============  ==========  =============================================  ============
message        probe       answer                                         destination
=============  ==========  =============================================  ============
FwdGetS        PROBE_SHARE Data (grant S), then CopyBack with ``dirty``   req, home
FwdGetM        PROBE_INV   Data (grant M)                                 req
FwdReadOnce    PROBE_READ  Data (grant S), ``dunit`` UNIT_IOP             req
Inv            PROBE_INV   InvAck                                         req
Recall, owner  PROBE_INV   RecallData with ``dirty``, or RecallAck        home
Recall         PROBE_INV   RecallAck                                      home
=============  ==========  =============================================  ============

Data to a requester copies ``txn`` and ``trk`` from the forward and has
``acks`` zero. Every answer to home copies ``trk``. An InvAck copies ``txn``
and ``trk`` from the Inv.

When the L2 answers a forward or an owner Recall with state S or I, the
slot takes the line from a writeback buffer that holds it. This is the
PutM crossing a FwdGetM: the L2 gave the line to the buffer before the
probe arrived. An Inv and a Recall without the owner bit never take data
from a buffer. The buffer may hold a line that home has already given
away (a FwdGetS that the buffer served leaves the tile a sharer), and a
later Recall must not return that copy as if it were owned. An owner
Recall that finds the line nowhere is answered with RecallAck. A forward
that finds it nowhere cannot happen under the protocol, and it is answered
with ``err`` set and zero data so that the requester does not hang.

The fill and probe channels must never carry the same line at once. Under
the protocol this holds by itself for line fills, because home sends no
probe for a line between its Data and the Unblock. The local AMO answer
has no such order, so a probe waits while a fill of its line is under way,
and a fill does not start while a probe of its line is presented.

Errors
------

A class R message that no tracker or buffer expects is dropped with its
data flits, and so is a class F message type that the agent does not
serve. Each raises ``o_err_valid`` for one cycle with ERR_UNEXPECTED, the
message type and the line. A tracker expects Data only before it has Data
or Grant, with grant M for GetM and Upgrade and grant S or E for GetS. It
expects Grant only for an Upgrade, and InvAck only for GetM and Upgrade
before the fill starts. A PutAck must name a buffer whose Put has left, with
the same line. When two units report in one cycle the probe engine wins,
then the trackers, and the other report is lost.

Verification
------------

The testbench in ``dv/agent`` drives the agent alone. An L2 model stalls
every channel at random, answers probes in any order from the state at
the probe, keeps evicting lines until their last beat is taken and checks
every fill against the latest value of the line. A home model serves the
agent's requests as a blocking home and plays the other tiles: it sends
forwards, Inv and Recall at random times, InvAcks in any order against
their Data, stale PutAcks, and Data with ``err`` set. It checks every
header field of every message the agent sends, the data of every Data,
CopyBack, RecallData and PutM, that no request leaves while the line's
writeback is pending, that no fill starts before its Data and every InvAck
have been delivered, and that Unblock follows the fill. Every test runs a
cycle watchdog.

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
                       the agent does not serve
agent_amo              AMOs in M, E, S and I, and behind a pending writeback
=====================  ========================================================

All 14 tests pass in the default and the minimum build, and the testbench
also builds and passes under Verilator. Line and branch coverage of the unit
has not been measured yet.
