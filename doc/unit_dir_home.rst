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
``cz_home_amo``        AMO execution around ``cz_amo``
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
cycle before (head in the ejection register) and its two after (the input
register in front of every NI source, then the flit into the router's
local input), the first flit reaches the router at cycle 8, which uses the
whole 8-cycle budget. The unit testbench measures the 5 cycles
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
ReadOnce                      owned                  FwdReadOnce to the owner        unchanged, Unblock
ReadOnce                      S1 to S4, C or miss    MemRead to home, then Data      unchanged, Data and Unblock
WriteLine                     hit                    Recalls, MemWrite               I, recalls and MemWriteAck
WritePartial                  owned                  Recalls, MemWrite after the     I, recalls and MemWriteAck
                                                     owner's answer
WritePartial                  S1 to S4 or C          Recalls, partial MemWrite       I, recalls and MemWriteAck
WriteLine or WritePartial     miss                   MemWrite                        unchanged, MemWriteAck
AMO                           owned                  Recalls                         I, recalls, the AMO, MemWriteAck
AMO                           S1 to S4 or C          Recalls, MemRead to home        I, recalls, Data, the AMO,
                                                                                     MemWriteAck
AMO                           miss                   MemRead to home                 unchanged, Data, the AMO,
                                                                                     MemWriteAck
AMO misaligned or unknown op  anything or miss       AmoResult with ``err``, logged  unchanged, nothing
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

The owner's own GetS, GetM or Upgrade cannot happen under the L2 rules (an
owner never asks for its own line), so it is logged as ERR_UNEXPECTED. The
requester still gets an error fill, so that it does not hang. A ReadOnce
from the node that owns the line is not such a case, because the I/O port
shares node 0 with a tile.

An AMO or DMA request that misses takes no way and writes no entry: the
line has no copies, and its entry would end invalid. One that hits writes
the entry invalid at once and frees the way, like a PutM, while its
tracker keeps the line busy. In a set with a retired way, a miss is
answered with ``err`` (Data, AmoResult or WriteDone) without touching
memory.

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
RecallAck         a node that the recalled entry names (the owner included)
RecallData        the owner named by the recalled entry, once
Data              the bridge of the line, for a tracker that read memory to home
MemWriteAck       the bridge of the line
================  ================================================================

The recalled entry is a victim's, or the hit entry of an AMO or DMA write
that recalls its own line. The flits of RecallData go to the line buffer for
a victim and an AMO. A WriteLine drops them. A WritePartial drops clean
data and merges dirty data, writing only the bytes outside its byte mask,
and its MemWrite is then a full line instead of a partial one.

Anything else is logged as unexpected and dropped with all its flits. An
owner that answers a Recall with RecallAck had no data anywhere, and
home then leaves memory as it is (a victim), writes the new bytes alone (a
WritePartial), or reads memory (an AMO).

Trackers
--------

The 32 trackers in ``cz_home_trk`` each hold one request or one victim.
A tracker is free, in the pipeline, asleep, ready to replay, or busy with
its transaction. It holds the request fields (line, type, requester,
transaction number, line buffer), the way it holds in the directory, the
responses it still waits for, and the messages it still has to send.

The tracker masks and indexes are as wide as the proxy home's 56
trackers, so that both kinds of home share one port list. A slice home
builds registers for its own 32 only, and the other entries read as free
and empty. Equivalence checking then has no unused trackers to prove idle.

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
A tracker can also retire as soon as the header of its last message has
left, for example an AmoResult after MemWriteAck, so it retires only once
the output has read the last data flit from its buffer.

The request stream writes the buffer of a PutM, AMO, WriteLine or
WritePartial. The first data flit of an AMO (the operand) and of a
WritePartial (the byte mask) goes to the side field, and the rest go to the
line beats in order. A buffer is loaded once the request's tail flit is in.
A tracker sends no Recall before its buffer is loaded and never retires
before, so a request stream that stalls between flits cannot have its
buffer rebound, and a merge always finds the mask in place.

A merge refills a full buffer: the head of dirty RecallData clears the full
bit and the beat pointer, and each beat writes the bytes whose mask bit is
clear. The MemWrite waits for the full bit as usual.

The buffer of a ReadOnce from memory is bound in cycle 5 like a CopyBack's,
and the Data from the bridge fills it. Home then sends Data to the I/O port
from the buffer.

AMO execution
-------------

``cz_home_amo`` runs the arithmetic of every AMO of the slice through one
``cz_amo``, which takes one operation per cycle and returns it exactly
three cycles later. A tracker offers its AMO once its buffer is full and
loaded and no Data or owner answer is outstanding. A round-robin choice
among the trackers feeds it:

=====  ============================================================================
cycle  work
=====  ============================================================================
1      choice among the offering trackers, registered with the buffer, beat
       (``offset[5:4]``), byte offset and operation
2      beat and side field read from the buffer into the operand register
3-5    ``cz_amo``: operation at the operand's size, merge into the beat
6      merged beat written back, old value written to the side field
=====  ============================================================================

A 64-bit add or compare with the lane select and the merge does not fit one
2.5 ns cycle with the buffer read and write around it, so the read and the
write have cycles of their own. Nothing else writes a buffer whose AMO is
in flight, because its line is in and its owner has answered. The tracker
then sends the MemWrite, and the AmoResult carries the side field as its
data flit. AMOs to different lines run in parallel, as many as trackers
and buffers allow, and the last buffer stays reserved for CopyBacks and
recalls, since an AMO binds its buffer at intake.

In the ``CZ_NO_AMO`` build ``cz_home_amo`` and ``cz_amo`` are not built.
The package constants ``HAS_AMO`` and ``HAS_IOP`` are 0 when their unit is
left out, so the decoding of those requests in the pipeline folds away,
and such a request is a stray.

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
cycle 5. For a recall by an AMO or DMA write the mask keeps the requester,
and its count is the number of recall answers the tracker waits for.

MemWrite data flits follow their header straight from the line buffer, and
a partial MemWrite sends the side field (the byte mask) first. Class R data
flits come from a second read port: the line for a Data to the I/O port,
the side field for an AmoResult, and zeros for an error answer. An
AmoResult or WriteDone leaves only after every recall answer, and a
WriteDone only after MemWriteAck, whose ``err`` it carries. Messages to
the I/O port carry ``dunit`` UNIT_IOP, and a MemRead whose Data returns to
home carries ``dunit`` UNIT_HOME and the home node in ``req``.

Two sockets
-----------

With two sockets the slice is also the global home of its lines, and the
other socket reaches it through the proxy agent at node K-1. The rules are
those of "Coherence protocol", section Global home. This section shows
where they sit in the slice. With ``i_two_sockets`` low none of it acts,
and the slice behaves exactly as in one socket.

The remote-socket bit
~~~~~~~~~~~~~~~~~~~~~

Every line of this directory has ``A[SOCK_BIT]`` equal to ``i_socket``, so
the entry's tag bit at SOCK_BIT is free. The slice stores it as
``i_socket`` XOR the remote-socket bit. The three configuration inputs are
registered, and SOCK_BIT is decoded there into a one-hot tag mask, so the
tag compare of cycle 3 only masks its XOR and the compare path gains one
gate and no decoder. Cycle 3 also reports the masked tag bit of each way,
cycle 4 receives the remote-socket bit of every way as a register, and a
victim's line gets ``i_socket`` back at SOCK_BIT. The mask is empty with
one socket, and for a SOCK_BIT below the tag, which the register block
never commits.

The bit gives the entry states a second reading:

==============================  ==============================================================
entry                           meaning
==============================  ==============================================================
O, bit set                      the other socket owns the line, pointer 0 is zero and unused
S1 to S4, bit set               the pointers' agents and the other socket share the line
C, bit set                      the groups' agents and the other socket share the line
C with no group, bit set        the other socket alone shares the line
==============================  ==============================================================

The last row is what a Downgrade leaves behind. The first agent that asks
for such a line gets S1 with the bit kept, so agent sharers are not made
coarse early. A coarse entry with no group and no bit never occurs.

Requests from the other socket
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A request whose ``runit`` is ``UNIT_SOCK_AGENT`` is the other socket's, and
the tracker keeps that as one bit beside the requester's node. It matches
only the remote-socket bit, and a pointer matches only an agent's request,
in the owner check of a Put or Downgrade, the Upgrade test, the Inv
sequence and the acknowledgement count. Node K-1 is therefore never
excluded from the Invs of a remote GetM, and the other socket adds one to
the count. The remote-socket bit is exact, so a remote Upgrade is granted
without data whenever the bit is set, in a coarse entry too.

Every answer to the other socket goes to node K-1 with ``dunit``
``UNIT_SOCK_AGENT``, and so does a MemRead for it. Forwards and Invs carry
the requester's unit in ``runit`` (``UNIT_AGENT``, ``UNIT_IOP`` for a
ReadOnce, or ``UNIT_SOCK_AGENT``), and an F message to the other socket
goes to node K-1 with ``dunit`` ``UNIT_SOCK_AGENT``. The sequencer sends
the other socket's Inv or Recall after those of the agents.

A Downgrade is taken only from the proxy agent with two sockets, and is a
stray otherwise. It binds a line buffer at intake when it carries data,
like a PutM. From the remote owner it leaves the entry C with no group and
the bit set, sends PutAck, and with data writes memory before the tracker
retires. Any other Downgrade is stale and dropped like a stale Put.

A remote GetS, GetM, Upgrade or ReadOnce that finds the entry naming the
other socket as owner is logged as ERR_LINE_LOST with the request's type.
A GetS, GetM or Upgrade is served as a miss in the same way (E for a GetS,
M for the others) and the entry names the other socket as owner again. A
ReadOnce is read from memory as for an unowned line and leaves the entry.

The open F message
~~~~~~~~~~~~~~~~~~

At most one forward, Inv or Recall to the other socket is open per slice.
Each tracker has a flag for it, set in cycle 5 by the request that sends
the message or by the victim tracker it creates. Cycle 4 sees the flags and
the claim of the request in cycle 5, and a request that needs the message
while it is taken sleeps with ``WAIT_REMOTE``. The flag is cleared when
the answer reaches home, and the sleepers wake then. The answer is the
CopyBack or NoCopy of a FwdGetS, the requester's Unblock after a FwdGetM,
FwdReadOnce or Inv (whose answers go to the requester), and the last
recall answer of a Recall, since a RecallAck from the other socket cannot
be told from one of tile K-1's own agent. A tracker that retires clears
its flag in any case. The sleepers wake in the cycle after the flag is
cleared, because the answer that clears it arrives late in the cycle. A
request that goes to sleep in cycle 5 after the flag was cleared is made
ready at once, and one that goes to sleep in the very cycle of the clear is
woken with the others in the next, so no wake is lost. Every sleeper
replays on a wake, and those that find the message taken again go back to
sleep.

NoCopy
~~~~~~

NoCopy is expected from node K-1 by a tracker with a forward to the other
socket still open, and by a victim or recalling tracker whose record names
the other socket as owner. Anything else is a stray.

* For a FwdGetS, FwdGetM or FwdReadOnce the tracker sends MemRead for the
  requester (grant S, M and S, no acknowledgements) and stops waiting for a
  CopyBack. Its line buffer stays bound until it retires, empty.
* For an owner Recall it counts as RecallAck, so a victim leaves memory as
  it is, an AMO reads memory and a WritePartial writes its bytes alone.

Every accepted NoCopy is logged as ERR_LINE_LOST with type NoCopy. It
waits one cycle at the input when cycle 5 reports an error, like a stray.

Errors
------

``o_err_valid`` pulses for one cycle per error, with ``o_err``:

==================  ==========================  ==================================
code                msg                         line
==================  ==========================  ==================================
ERR_DIR_DBE         type of the request         line of the request
ERR_UNEXPECTED      type of the stray message   line of the stray message
ERR_UNEXPECTED      type of the request         line of a request from the owner
ERR_UNEXPECTED      AMO                         line of a misaligned AMO or one with
                                                an unknown operation
ERR_LINE_LOST       NoCopy                      line of the forward or Recall
ERR_LINE_LOST       type of the request         line of a remote request that found
                                                the other socket named as owner
==================  ==========================  ==================================

A stray request or response is dropped with all its flits. AMO counts as a
stray in the ``CZ_NO_AMO`` build, and ReadOnce, WriteLine and WritePartial
in the ``CZ_NO_IOP`` build. Memory errors are logged by the bridge, and
home passes them on in the ``err`` bit of Data, AmoResult or WriteDone as
the protocol specification describes. An error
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
i_node           in    ``cz_node_t``        own node, the ``req`` of a MemRead answered to home
i_live           in    logic [64]           tile-live mask by node
i_two_sockets    in    logic                committed SOCKETS is 2
i_sock_bit       in    logic [6]            committed SOCK_BIT
i_socket         in    logic                this socket's number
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
o_txr_flit       out   ``cz_flit_t``        Grant, PutAck, Data, AmoResult or WriteDone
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
every request with no tracker or line buffer left bound. Node 0 also hosts
a model of the I/O port, and the testbench computes every AMO result with
its own AMO model. An AmoResult or WriteDone that arrives while some tile
still holds a copy is an error, and so is a memory image that matches no
value the line has had, which catches a partial write with the wrong mask
or a merge that lost bytes. ``tb_home`` runs
at 64 sets, ``tb_home_small`` at 4 sets so that sets fill and ways run
out, and ``tb_home_full`` at 512.

========================  =====================================================================
test                      case
========================  =====================================================================
``home_txn``              every row of the transaction table, pointer overflow to coarse
``home_races``            PutM crossing FwdGetM, PutE crossing FwdGetS, Upgrade meeting an Inv,
                          two Upgrades, a burst of every request on one line
``home_victims``          a full set recalled (owned, shared, coarse victims), and a victim
                          whose sharer has an Upgrade in flight
``home_victim_b2b``       a GetM right behind the miss that takes its line as a victim
``home_trackers``         48 requests on one line, then 40 lines of one set (intake rule, all
                          ways busy)
``home_buffers``          PutMs and CopyBacks together with slow memory (all line buffers busy)
``home_latency``          hit and miss latency at zero load
``home_rate``             accepted rate over both banks, one bank and one set
``home_ecc``              single errors once, and a stuck read bit on a bank
``home_dbe``              a double error, then misses and a hit in that set
``home_reset``            reset in mid-traffic, and a request waiting through the init sweep
``home_stray``            stray requests and responses, an Unblock from the wrong node, requests
                          from the owner (AMO and DMA requests are strays in the minimum build)
``home_amo``              every operation at both sizes on an uncached line, AMOs to lines in M and
                          E at another tile, shared, held by the requester in M, E and S, and a
                          coarse line with a dead tile in a marked group (exact Recall count)
``home_amo_err``          misaligned and unknown AMOs (no Recall, no memory access, logged), a
                          memory read error on an uncached and a shared line, a memory write error
``home_amo_parallel``     20 AMOs at once on lines in every state, at least 4 running together
``home_amo_same_line``    four tiles' AMOs on one line at once, each at its own offset, on 12 lines
``home_amo_revisit``      AMO sequences that bring a line back to an earlier value, each read back
``home_dma_read``         ReadOnce from memory, from owners in E and M (state kept), from an owner
                          on the I/O port's node, from shared and coarse lines, and read errors
``home_dma_write``        WriteLine to owned, shared, coarse and uncached lines, WritePartial with
                          and without dirty owner data (merged or partial MemWrite), write errors
``home_dma_amo_buffers``  partial DMA writes and AMOs while PutMs and CopyBacks with slow memory
                          hold all eight line buffers
``home_dbe_dma``          AMO, WriteLine, WritePartial and ReadOnce misses beside a retired way (error
                          answers, no memory access), and an AMO that hits in that set
``home_owner_ack``        an owner that answers its Recall without data (excluded by the agent
                          rules): the AMO reads memory, the WritePartial writes with its mask
``home_random_amo*``      random traffic with AMOs and DMA requests mixed in, at 64 sets, at 4 sets
                          (victims and full sets), and with dead nodes and heavy backpressure. A
                          line takes no other request while one of these is in flight, so the
                          model knows the value each starts from.
``home_random*``          random traffic on fixed seeds: 64 sets, 4 sets, dead nodes in coarse
                          groups, heavy backpressure, 512 sets
========================  =====================================================================

The two-socket tests run with ``+SOCKETS=2``. The testbench then adds the
other socket as one more agent model, written from the Global home and
Snoops sections of "Coherence protocol". It sits at node K-1 beside that
tile's own agent, answers with the unit in ``runit``, can Downgrade, and
serves forwards from a Downgrade's buffer as the proxy home does. A test
can reset it, after which it drops its copies without a word to home,
memory's value becomes the line's value, and it answers forwards and owner
Recalls with NoCopy. The checker also fails a second F message to the other
socket before the answer to the first has reached home (a CopyBack, a
recall answer, a NoCopy, or the requester's Unblock).

============================  =================================================================
test                          case
============================  =================================================================
``home_sock_txn``             remote GetS, GetM, Upgrade (named and not), PutM, PutE, a DMA
                              read and write and AMOs against agents
``home_sock_tile_k1``         tile K-1's own agent beside the other socket (design review row
                              13): Invs and acks, Upgrades, forwards between the two units, and
                              remote PutM and PutE crossing a forward that makes tile K-1 owner
``home_sock_f_limit``         forwards and Invs to the other socket for ten lines at once
``home_sock_downgrade``       clean and dirty Downgrades, stale ones crossing a FwdGetM and a
                              FwdGetS, a remote Upgrade after a Downgrade, a Downgrade that misses
``home_sock_nocopy``          NoCopy for FwdGetS, FwdGetM, FwdReadOnce and owner Recalls of an
                              AMO and a WritePartial, a stale remote bit, and remote requests
                              that find the other socket named as owner
``home_sock_nocopy_victim``   owned victims answered by NoCopy at 4 sets
``home_sock_coarse``          coarse entries with the remote-socket bit: GetM from an agent and
                              from the other socket, remote Upgrade, AMO, DMA write, and the
                              other socket as the only sharer turning coarse
``home_sock_random*``         random traffic with the other socket and tile K-1: 64 sets, 4 sets,
                              socket 1 with SOCK_BIT 20 and backpressure, AMOs and DMA, dead nodes
                              in coarse groups
============================  =================================================================

Measured by ``make test`` (``home_latency`` and ``home_rate``):

==========================================  ================================================
figure                                      result
==========================================  ================================================
head offered to first message, hit or miss  5 cycles (8 with the three NI cycles, budget 8)
requests alternating between the banks      1.00 per cycle (128 in 128 cycles)
requests in one bank                        0.51 per cycle (128 in 253 cycles)
requests in one set                         0.52 per cycle (16 in 31 cycles)
==========================================  ================================================

The twelve home tests that replay the protocol models' counterexamples
(``home_coarse_upgrade_grant`` to ``home_partial_dirty_owner``) are not in
the table above. Each is listed with its sequence in the Counterexamples
table of "Coherence protocol".
