Directory and home microarchitecture
====================================

Each tile holds one home slice (``cz_home``). It keeps the sparse
directory for the lines that map to the tile, serializes the transactions
of each line, sends the forwards, invalidations, recalls and memory
commands of the protocol, and collects the responses that come back to
home. The messages and their states are defined in "Coherence protocol".
This document explains how the slice does it.

The slice is built from these modules:

=====================  ==================================================================
module                 job
=====================  ==================================================================
``cz_home``            stream intake, issue choice, error port, wiring
``cz_home_pipe``       the six-cycle directory pipeline and its row patches
``cz_dir``             the two RAM banks and the init sweep
``cz_dir_match``       per-way tag compare, syndrome and recall target count (cycle 3)
``cz_dir_victim``      victim choice (cycle 4)
``cz_dir_ecc_enc``,    SECDED encode, check and correction of one entry
``cz_dir_ecc_chk``,
``cz_dir_ecc_fix``
``cz_home_action``     the protocol step of a request (cycle 4)
``cz_home_resp``       the protocol step of a response
``cz_home_trk``        32 trackers, line chains, wakes, pending messages
``cz_home_lbuf``       eight line buffers
``cz_home_seq``        the Inv and Recall sequencer
``cz_home_tx``         the class F and class R output registers
``cz_home_pkg``        types private to the slice
=====================  ==================================================================

Directory
---------

The directory has 16 ways by ``DIR_SETS`` sets (512 in the product, 4 and
64 in the unit tests). The set of a line is its low ``log2(DIR_SETS)``
bits and the tag is the rest, so an entry holds:

===========  ====================  ==========================================================
field        bits (512 sets)       contents
===========  ====================  ==========================================================
sharers      [23:0]                four 6-bit node pointers, or a 16-bit coarse vector
state        [26:24]               ``cz_dir_state_e``: I, O, S1 to S4, C, X
tag          [59:27]               line bits above the set index
check        [67:60]               seven Hamming bits and an overall parity bit
===========  ====================  ==========================================================

State O names the owner in pointer 0, and S1 to S4 use the first one to
four pointers. State C sets bit ``g`` of the vector when some node in
group ``g`` (nodes ``4g`` to ``4g+3``) may hold the line. X marks a way
retired after a double-bit error. A smaller directory has a longer tag,
and the check field still fits, because 8 bits protect up to 120 data
bits.

A set is one row of 16 entries (1,088 bits at 512 sets), read and written
whole. The rows sit in two banks of single-port RAM selected by the low
set bit, each behind ``cz_ram_sp``. All zeros is a valid codeword of an
invalid entry, so the init sweep after reset writes zeros to one row of
each bank per cycle. It takes ``DIR_SETS/2`` cycles (256 at the default
size), and the slice takes no request until it ends.

Pipeline
--------

A request moves through six cycles, one stage each, and never stalls
once issued. Cycle 1 is the cycle in which the NI offers the head flit
and the slice takes it.

=====  ==============================================================================
cycle  work
=====  ==============================================================================
1      intake and issue choice, tracker match and allocation, RAM address
2      RAM read
3      tag compare on 16 ways, SECDED syndromes, recall target counts, busy ways
4      hit or victim, the protocol step (next entry, messages, tracker update)
5      SECDED encode of the new entry, ack count, message headers into the outputs
6      row write
=====  ==============================================================================

The first message of a request is in the output register in cycle 6, so
``o_txf_valid`` or ``o_txr_valid`` rises 5 cycles after the head was first
offered on ``i_rxq_valid`` when the slice takes it at once. With the NI's
cycle before (head in the ejection register) and after (flit into the
router's local input), the first flit reaches the router at cycle 7,
inside the 8-cycle budget. The unit testbench measures the 5 cycles
directly for hits and misses.

Banks and the request rate
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each request reads its bank in cycle 1 and writes it in cycle 6, five
cycles later. A request can issue in a cycle unless

* the row write of that cycle (cycle 6 of an older request) is to its
  bank, or
* the request issued in the previous cycle is in the same set.

Because the read and the write of one request are an odd number of
cycles apart, requests that alternate between the banks never meet a
write in their own bank. The sustained rates are:

===========================================  =============================
requests                                     accepted per cycle
===========================================  =============================
alternating between the banks                1
all in one bank, different sets              1/2
all in one set                               1/2
===========================================  =============================

The unit test ``home_rate`` measures all three with requests waiting back
to back at the input.

Row patches
~~~~~~~~~~~

A younger request to a set that an older request is still updating reads
a row that lacks the update. Instead of waiting, it gets the update
through patches of its row registers. An update is known in cycle 5 as
the encoded new entry, and in cycle 6 as the row being written. It
replaces the ways it changes:

* in the row loaded into cycle 3, from cycle 5 or cycle 6 of the same set;
* in the compare inputs of cycle 3, from the entry that cycle 5 holds
  (its check bits are not ready yet, so that way reports no error);
* in the row loaded into cycle 4, from cycle 5.

A request two cycles behind in the same set is patched in cycle 3, three
cycles behind while loading cycle 3 from cycle 5, and four cycles behind
from cycle 6. Five cycles behind it would meet the write in its bank and
waits one cycle, after which it reads the written row. The request one
cycle behind in the same set is not issued, which is the second issue
rule above.

Bit errors
~~~~~~~~~~

Cycle 3 computes the syndrome of every way beside the raw tag compare.
If any way of the row has a nonzero syndrome, cycle 4 takes no protocol
step. It flips the bit that each single-error syndrome names, replaces
each way with a double error by a retired entry (X with fresh check
bits), and cycle 6 writes that row. The request itself is issued again
two cycles later without a RAM read: every way of its row comes from the
corrected row through the cycle 6 patch, so a stuck RAM bit cannot make
it replay again. In the cycle between, no request to that set is issued.
``o_sbe`` pulses once for a row with single errors, and a double error
is logged as ERR_DIR_DBE with the line of the request that found it,
since the retired entry's own tag cannot be trusted.

A retired way is never a victim and never hits. Until reset, a GetS,
GetM or Upgrade that misses in a set holding a retired way gets an error
fill, because the retired way may have held its line. Home sends Data
itself with ``err`` set, four zero data flits, the grant that was asked
for (S for GetS, M for GetM and Upgrade) and an ack count of 0. The
requester is not recorded, and the tracker waits for the Unblock as
usual. A PutE or PutM that misses there is answered like any stale Put.
The init sweep clears retired ways.

Victims
~~~~~~~

A miss takes a way at once. Victim choice in cycle 4 ranks each way by
one key: whether the way is invalid, then the recall target count from
cycle 3, then its distance from a rotating pointer. A four-level minimum
tree picks the smallest key among ways that are neither busy nor retired.
A way is busy when a tracker holds it (see below) or cycle 5 is claiming
it. The pointer moves past every valid way taken, so ties rotate. The
target count is 1 for O, the pointer count for S1 to S4, and the number
of live nodes in the set groups for C, taken from per-group live counts
that are registered from ``i_live``.

If the victim way was valid, its old entry goes to a victim tracker of
its own, which sends the Recalls, counts the answers, writes dirty data
to memory and retires. The new line owns the way from cycle 5 on.

Protocol step
~~~~~~~~~~~~~

``cz_home_action`` decides the step of a request in cycle 4 from the hit
entry (or the victim on a miss) and the resources that are free. The
table below is what it does for each request. "Owner" means state O with
pointer 0 naming a node, and the requester is the ``src`` of the request.

============================  =====================  ==============================  =================================
request                       entry                  home sends                      next entry, tracker waits for
============================  =====================  ==============================  =================================
GetS                          miss                   MemRead, grant E                O (requester), Unblock
GetS                          S1 to S4 or C          MemRead, grant S                requester added, Unblock
GetS                          owned by another node  FwdGetS to the owner            S2 (requester, owner), Unblock
                                                                                     and CopyBack
GetM, or Upgrade not named    miss, S1 to S4 or C    MemRead, grant M, acks, Invs    O (requester), Unblock
GetM or Upgrade               owned by another node  FwdGetM to the owner            O (requester), Unblock
Upgrade named by a pointer    S1 to S4               Grant with acks, Invs           O (requester), Unblock
PutE or PutM from the owner   owned by requester     PutAck (PutM also MemWrite)     I, nothing (PutM MemWriteAck)
PutE or PutM from others      anything or miss       PutAck, data dropped            unchanged, nothing
GetS, GetM or Upgrade         owned by requester     Data with ``err``, logged       unchanged, Unblock
============================  =====================  ==============================  =================================

A GetS to an entry with a requester already named leaves the pointers
alone, since the node dropped its copy silently. A stale Put that hits
an entry keeps the way busy like any other hit, because a request may
sleep behind it and must find its line still in place when it replays. A fifth sharer turns
the pointers into a coarse vector with the groups of all five nodes. The
ack count is every live node that the entry names, less the requester,
and a coarse group counts only its live nodes (``i_live``). A CopyBack
with ``dirty`` set is written to memory before the tracker retires, and a
clean one is dropped once its flits are in.

The last row cannot happen under the L2 rules (an owner never asks for
its own line), so it is logged as ERR_UNEXPECTED. The requester still
gets an error fill, so that it does not hang.

Responses
~~~~~~~~~

``cz_home_resp`` checks each class R message against the tracker that
its ``trk`` names. The tracker must be busy with the same line and wait
for that message, and the message must come from the node that was
asked:

================  ================================================================
message           accepted from
================  ================================================================
Unblock           the requester
CopyBack          the owner the FwdGetS went to
RecallAck         a node that the victim's entry names (the owner included)
RecallData        the owner named by the victim's entry, once
MemWriteAck       the bridge of the line
================  ================================================================

Anything else is logged as unexpected and dropped with all its flits. An
owner that answers a Recall with RecallAck had no data anywhere, and
home then leaves memory as it is.

Trackers
--------

The 32 trackers in ``cz_home_trk`` each hold one request or one victim.
A tracker is free, in the pipeline, asleep, ready to replay, or busy with
its transaction. It holds the request fields (line, type, requester,
transaction number, line buffer), the way it holds in the directory, the
responses it still waits for, and the messages it still has to send.

One transaction per line
~~~~~~~~~~~~~~~~~~~~~~~~

The trackers of a line form a chain. Each new request is compared with
every active tracker in cycle 1. If it matches the tail of a chain, it
takes a tracker, sleeps behind that tail and becomes the new tail,
without entering the pipeline. When a tracker retires, the one behind it
becomes ready and replays through the pipeline, and it inherits the way
that its predecessor held, so that the line cannot become a victim in
between.

A victim tracker is allocated in cycle 5 of the request that chose the
victim. Requests for the victim's line that passed their cycle 1 match
before that are still in cycles 1 to 3. They are compared with the victim
line in cycle 5's cycle, go to sleep behind the victim tracker in their
own cycle 4, and the victim tracker is not made a tail. Such a request
is a new one, since a request that replays always holds its line's way
or its line is not in the directory.

Resources
~~~~~~~~~

A request in cycle 4 can also find that it needs a victim tracker, a line
buffer, or a way in a set whose ways are all busy. It then goes to sleep
and replays when one is released. Buffer and way sleepers all wake on
any release. A tracker that sleeps after a hit keeps its way.

Trackers are allocated by intake in cycle 1 (the lowest free one) and by
victims in cycle 5 (the highest free one), against reservations taken in
cycle 4. The slice takes a new request only while at least two trackers
are free and unreserved, so one is always left for a victim. A request
asleep for a victim tracker has first claim on every tracker released:
one such sleeper is woken with a reservation whenever a free unreserved
tracker exists, before intake may use it.

Issue choice
~~~~~~~~~~~~

In cycle 1 a fix replay goes first, then a ready tracker (round robin
among those that pass the two issue rules), then the head at the input.
The input head is taken only when it can issue this cycle or sleeps at
once, so a request waits in the NI's ejection buffer and not inside the
slice.

Line buffers
------------

``cz_home_lbuf`` holds eight lines in flops, each with a 64-bit side field
for a byte mask or an AMO operand. A buffer is bound on demand:

* by intake for a PutM, before its head is taken, so that the data flits
  go straight into it (the lowest free buffer);
* in cycle 5 for a forward that will return a CopyBack, and for a victim
  in state O whose owner will send RecallData (the highest free buffer).

Intake binds a buffer only while two are free, so the last buffer is
always left for CopyBacks and recalls, which need nothing but class F and
R progress to finish. A buffer is released when its tracker retires, and
a tracker whose buffer is filling retires only after the last data flit.
The side field and a MemRead answered to home (``dunit`` UNIT_HOME) are
the hooks for AMOs, ReadOnce, WriteLine and WritePartial, which this
release does not build. Those requests are logged as unexpected and
dropped for now.

Outputs
-------

Each class has one output register in ``cz_home_tx``. A header that cycle
5 builds is loaded directly when the register is free and no packet is
half sent. Otherwise the tracker keeps the message pending, and it leaves
later through a round-robin choice among trackers. Invalidations and
recalls come from ``cz_home_seq``, which takes one tracker at a time,
expands its sharer record into a mask of live nodes (less the requester
for an invalidation) and offers one header per cycle. The ack count sent
to a requester is the population count of that same mask, computed in
cycle 5. MemWrite data flits follow their header straight from the line
buffer.

Errors
------

``o_err_valid`` pulses for one cycle per error, with ``o_err``:

==================  ==========================  ==================================
code                msg                         line
==================  ==========================  ==================================
ERR_DIR_DBE         type of the request         line of the request
ERR_UNEXPECTED      type of the stray message   line of the stray message
ERR_UNEXPECTED      type of the request         line of a request from the owner
==================  ==========================  ==================================

A stray request or response is dropped with all its flits. AMO, ReadOnce,
WriteLine and WritePartial count as strays in this release. An error
found in cycle 5 cannot wait, so a stray message waits one cycle at its
input when it meets one, and a stray response goes before a stray
request.

Ports
-----

Parameters: ``K`` (mesh size, for the bridge node of a line) and
``DIR_SETS`` (a power of two, at least 4).

===============  ====  ===================  ==============================================
port             dir   type                 meaning
===============  ====  ===================  ==============================================
i_clk            in    logic                clock
i_rst_n          in    logic                synchronous reset, active low
i_node           in    ``cz_node_t``        own node (unused, the NI fills ``src``)
i_live           in    logic [64]           tile-live mask by node
i_rxq_valid      in    logic                class Q flit from the NI
o_rxq_ready      out   logic                flit taken
i_rxq_flit       in    ``cz_flit_t``        request packet flit
i_rxr_valid      in    logic                class R flit for home
o_rxr_ready      out   logic                flit taken
i_rxr_flit       in    ``cz_flit_t``        response packet flit
o_txf_valid      out   logic                class F flit to the NI
i_txf_ready      in    logic                flit taken
o_txf_flit       out   ``cz_flit_t``        forward, Inv, Recall, MemRead or MemWrite
o_txr_valid      out   logic                class R flit to the NI
i_txr_ready      in    logic                flit taken
o_txr_flit       out   ``cz_flit_t``        Grant, PutAck or Data
o_err_valid      out   logic                error report, one cycle
o_err            out   ``cz_err_rec_t``     code, message type and line
o_sbe            out   logic                corrected directory error, one cycle
===============  ====  ===================  ==============================================

While ``i_rst_n`` is low every ready and valid output is low.

Testbench
---------

The unit testbench in ``dv/home`` drives both input streams from agent
and bridge models written from the protocol specification, with random
network delays, random gaps between input flits and random ready on both
outputs. A checker follows every line: one owner or any number of
sharers, the data version of every fill against the last store, the exact
ack count (an extra InvAck or a missing one is an error), and the end of
every request with no tracker or line buffer left bound. ``tb_home`` runs
at 64 sets, ``tb_home_small`` at 4 sets so that sets fill and ways run
out, and ``tb_home_full`` at 512.

=====================  =====================================================================
test                   case
=====================  =====================================================================
``home_txn``           every row of the transaction table, pointer overflow to coarse
``home_races``         PutM crossing FwdGetM, PutE crossing FwdGetS, Upgrade meeting an Inv,
                       two Upgrades, a burst of every request on one line
``home_victims``       a full set recalled (owned, shared, coarse victims), and a victim
                       whose sharer has an Upgrade in flight
``home_victim_b2b``    a GetM right behind the miss that takes its line as a victim
``home_trackers``      48 requests on one line, then 40 lines of one set (intake rule, all
                       ways busy)
``home_buffers``       PutMs and CopyBacks together with slow memory (all line buffers busy)
``home_latency``       hit and miss latency at zero load
``home_rate``          accepted rate over both banks, one bank and one set
``home_ecc``           single errors once, and a stuck read bit on a bank
``home_dbe``           a double error, then misses and a hit in that set
``home_reset``         reset in mid-traffic, and a request waiting through the init sweep
``home_stray``         stray requests and responses, an Unblock from the wrong node, requests
                       from the owner
``home_random*``       random traffic on fixed seeds: 64 sets, 4 sets, dead nodes in coarse
                       groups, heavy backpressure, 512 sets
=====================  =====================================================================

Measured on the current design:

==========================================  ================================================
figure                                      result
==========================================  ================================================
head offered to first message, hit or miss  5 cycles (7 with the two NI cycles, budget 8)
requests alternating between the banks      1.00 per cycle (128 in 128 cycles)
requests in one bank                        0.51 per cycle (128 in 253 cycles)
requests in one set                         0.52 per cycle (16 in 31 cycles)
==========================================  ================================================

The directed tests of the protocol specification's model results are not
in the list yet, because that section has not been written.
