Coherence protocol
==================

Carrizozo-DIR keeps the private L2s of all tiles coherent with MESI and a
sparse directory. Every line has one home slice, chosen by
``remap[cz_fold6(line)]``, and that home serializes the line. It takes one
transaction per line at a time, sends the commands the transaction needs,
and keeps the line busy until the transaction has finished everywhere. The
requester closes a transaction with Unblock once it holds its data, every
acknowledgement it was promised, and the L2's acceptance of the fill. Because
of this, any forward, invalidation or recall that reaches an agent belongs to
the transaction the home is running for that line, and a memory read of a
line has finished before a later write of it is issued.

The directory entry is written exactly once per transaction, in the home
pipeline, and it is written with the line's next stable state. Nothing at
home waits for a response before it can decide what the entry becomes.

This document is the reference for the agent (``cz_agent``), the home
(``cz_home``, ``cz_dir``, ``cz_amo``) and their tests. The header fields,
types and data flit counts are those of ``rtl/common/cz_pkg.sv``. The
signals at the L2 port are specified in "Carrizozo-DIR interface specification".

Message classes
---------------

There are three classes. Class Q travels on the request network. Classes F
and R share the response network on separate VCs (F on VCs 0 and 1, R on
VCs 2 and 3), and a packet never leaves its class's VCs. The order is
Q < F < R, and every consumer sinks a class while waiting only on the
injection of later classes (see `Deadlock freedom`_).

Messages
--------

Every header carries ``dst``, ``src``, ``msg``, ``ybit`` (set by the NI),
``route`` (owned by the router, zero from senders), ``dunit`` and ``line``.
The table lists the other fields each message uses. Fields a message does
not use are sent as zero and ignored at the receiver. ``txn`` always names
the requester's own entry (a miss tracker, a writeback buffer or an I/O-port
entry) and ``trk`` always names the home tracker. ``req`` is the node that
receives the data or the acknowledgements of a command. ``runit`` names the
requester's unit. Every request carries its sender's unit there, and a home
copies it into the forwards and Invs of that request, so that the Data or
InvAck goes to ``req`` with ``dunit`` equal to ``runit``. In one socket it is
``UNIT_IOP`` for a ReadOnce and ``UNIT_AGENT`` otherwise. Downgrade (class Q)
and NoCopy (class R) exist only with two sockets and are described in
`Two sockets`_. A Downgrade carries the line exactly when it sets ``dirty``,
and it then sets ``partial`` too, so that the flit count follows from the
message type and ``partial`` as for every other message.

.. list-table::
   :header-rows: 1
   :widths: 14 5 20 20 33 8

   * - message
     - class
     - sender
     - consumer (``dunit``)
     - fields used
     - data flits
   * - GetS
     - Q
     - agent
     - home
     - ``txn``
     - 0
   * - GetM
     - Q
     - agent
     - home
     - ``txn``
     - 0
   * - Upgrade
     - Q
     - agent
     - home
     - ``txn``
     - 0
   * - PutE
     - Q
     - agent
     - home
     - ``txn`` (writeback buffer)
     - 0
   * - PutM
     - Q
     - agent
     - home
     - ``txn`` (writeback buffer)
     - 4
   * - AMO
     - Q
     - agent
     - home
     - ``txn``, ``amo_op``, ``amo_dw``, ``offset``
     - 1
   * - ReadOnce
     - Q
     - I/O port
     - home
     - ``txn``
     - 0
   * - WriteLine
     - Q
     - I/O port
     - home
     - ``txn``
     - 4
   * - WritePartial
     - Q
     - I/O port
     - home
     - ``txn``, ``partial`` = 1
     - 5
   * - FwdGetS
     - F
     - home
     - owner agent
     - ``req``, ``txn``, ``trk``
     - 0
   * - FwdGetM
     - F
     - home
     - owner agent
     - ``req``, ``txn``, ``trk``
     - 0
   * - FwdReadOnce
     - F
     - home
     - owner agent
     - ``req`` (I/O port node), ``txn``, ``trk``
     - 0
   * - Inv
     - F
     - home
     - sharer agent
     - ``req``, ``txn``
     - 0
   * - Recall
     - F
     - home
     - agent
     - ``trk``, ``owner``
     - 0
   * - MemRead
     - F
     - home
     - bridge
     - ``req``, ``dunit`` (unit that takes the Data), ``txn``, ``trk``,
       ``grant``, ``acks``
     - 0
   * - MemWrite
     - F
     - home
     - bridge
     - ``trk``, ``partial``
     - 4, or 5 with ``partial``
   * - Data
     - R
     - bridge, owner agent or home
     - agent, home or I/O port
     - ``txn``, ``trk``, ``grant``, ``acks``, ``err``
     - 4
   * - Grant
     - R
     - home
     - agent
     - ``txn``, ``trk``, ``grant`` = M, ``acks``
     - 0
   * - InvAck
     - R
     - sharer agent
     - requester agent
     - ``txn``
     - 0
   * - RecallAck
     - R
     - agent
     - home
     - ``trk``
     - 0
   * - RecallData
     - R
     - agent
     - home
     - ``trk``, ``dirty``
     - 4
   * - CopyBack
     - R
     - owner agent
     - home
     - ``trk``, ``dirty``
     - 4
   * - PutAck
     - R
     - home
     - agent
     - ``txn``, ``err``
     - 0
   * - Unblock
     - R
     - agent or I/O port
     - home
     - ``trk``
     - 0
   * - MemWriteAck
     - R
     - bridge
     - home
     - ``trk``, ``err``
     - 0
   * - AmoResult
     - R
     - home
     - agent
     - ``txn``, ``err``
     - 1
   * - WriteDone
     - R
     - home
     - I/O port
     - ``txn``, ``err``
     - 0

A few conventions need a word. The NI delivers MemRead and MemWrite to the
bridge by message type, so the ``dunit`` of a MemRead names the unit that
will consume the Data, and the bridge copies it, with ``req``, ``txn``,
``trk``, ``grant`` and ``acks``, into the Data header. A bridge sends
MemWriteAck to the MemWrite's ``src``. The owner that answers a forward
copies ``txn`` and ``trk`` into its Data and sets ``acks`` to zero. The
mask flit of a partial MemWrite or WritePartial comes first and holds the
byte mask in ``payload[63:0]`` (bit i is byte i). The AMO operand and the
AmoResult value sit in ``payload[63:0]`` of their one data flit.

Directory states
----------------

An entry (``cz_dir_state_e``) is invalid (I), owned by one tile (O, pointer 0
names the owner), shared with one to four tiles named by pointers (S1 to S4),
coarse (C, a 16-bit vector with one bit per group of four nodes, group
``node >> 2``), or retired (X) after a double-bit error. A way in state I
is free. An O entry covers both E and M at the owner, because the home never
needs to know which.

A sharer is added by naming it in the next free pointer. A sharer that is
already named changes nothing. A fifth sharer turns the entry coarse, with
the groups of the four pointers and of the new sharer set. A coarse entry
only gains groups, and it leaves C only through a GetM, an Upgrade, a
victim recall or a DMA write or AMO.

The targets of a coarse entry are the live nodes in its groups, where live
means set in the tile-live mask. Dead tiles in a group get no message and
are not counted. For example, with tiles 8 to 11 in group 2 and tile 10
fused off, a GetM by tile 8 on an entry with only group 2 set sends Inv to
tiles 9 and 11 and tells tile 8 to expect 2 acknowledgements.

Transactions at home
--------------------

The home decides each request from the entry it reads, and the entry's next
state is written in the same pass. The tracker then waits for the messages
listed in the last column and retires when all have arrived, which frees
the line. An Upgrade whose requester is not named by a pointer is handled
exactly as a GetM, and a coarse entry never names anyone, so an Upgrade to
a coarse entry always gets data.

.. list-table::
   :header-rows: 1
   :widths: 13 15 37 15 20

   * - request
     - entry
     - home sends
     - next entry
     - line is free after
   * - GetS
     - I (miss)
     - MemRead (grant E)
     - O (requester)
     - Unblock
   * - GetS
     - S1-S4, C
     - MemRead (grant S)
     - requester added
     - Unblock
   * - GetS
     - O
     - FwdGetS to the owner, line buffer bound
     - S2 (owner, requester)
     - Unblock, CopyBack, and MemWriteAck if the CopyBack was dirty
   * - GetM
     - I (miss)
     - MemRead (grant M, acks 0)
     - O (requester)
     - Unblock
   * - GetM
     - S1-S4, C
     - MemRead (grant M, acks n), Inv to the n targets other than the
       requester
     - O (requester)
     - Unblock
   * - GetM
     - O
     - FwdGetM to the owner
     - O (requester)
     - Unblock
   * - Upgrade
     - S1-S4 naming the requester
     - Grant (acks n), Inv to the n other sharers
     - O (requester)
     - Unblock
   * - Upgrade
     - any other
     - as GetM
     - O (requester)
     - Unblock
   * - PutE
     - O naming the requester
     - PutAck
     - I
     - at once
   * - PutM
     - O naming the requester
     - PutAck, MemWrite from the line buffer
     - I
     - MemWriteAck
   * - PutE, PutM
     - any other, or a miss
     - PutAck, data dropped
     - unchanged
     - at once
   * - ReadOnce
     - O
     - FwdReadOnce to the owner, with ``req`` the I/O port
     - unchanged
     - Unblock from the I/O port
   * - ReadOnce
     - S1-S4, C, or a miss
     - MemRead (``dunit`` home, line buffer bound), then Data to the I/O
       port
     - unchanged
     - Unblock from the I/O port
   * - WriteLine
     - O, S1-S4, C
     - Recall to every copy, MemWrite of the new line
     - I
     - every recall answer and MemWriteAck, then WriteDone
   * - WriteLine
     - a miss
     - MemWrite of the new line
     - unchanged
     - MemWriteAck, then WriteDone
   * - WritePartial
     - O
     - Recall to every copy, then MemWrite of the merged line if the
       RecallData was dirty, else a partial MemWrite
     - I
     - every recall answer and MemWriteAck, then WriteDone
   * - WritePartial
     - S1-S4, C
     - Recall to every copy, partial MemWrite
     - I
     - every recall answer and MemWriteAck, then WriteDone
   * - WritePartial
     - a miss
     - partial MemWrite
     - unchanged
     - MemWriteAck, then WriteDone
   * - AMO
     - O
     - Recall to every copy including the requester's, then MemWrite and
       AmoResult
     - I
     - every recall answer and MemWriteAck
   * - AMO
     - S1-S4, C
     - Recall to every copy including the requester's, MemRead
       (``dunit`` home), then MemWrite and AmoResult
     - I
     - every recall answer, the Data and MemWriteAck
   * - AMO
     - a miss
     - MemRead (``dunit`` home), then MemWrite and AmoResult
     - unchanged
     - the Data and MemWriteAck
   * - AMO, misaligned or with an unknown operation
     - any, or a miss
     - AmoResult with ``err``, logged as unexpected
     - unchanged
     - at once

A GetS that misses gets E, because nobody else can hold the line. A GetS to
an S or C entry is granted S even when the only named sharer is the
requester itself, which can happen after a silent eviction. A GetS, GetM
or Upgrade from the node that the entry names as owner cannot occur under
the L2 rules. Home logs it as unexpected and answers it as for a retired
way (Data with ``err``, entry unchanged), so that the requester does not
hang.

Puts never take a way. A Put that misses, or finds an entry that does not
name the sender as owner, is stale: its line was already handed to someone
else by a forward or a recall, and the buffer that sent it has given its
data away. The home answers PutAck, drops the data and keeps the entry.

AMOs and DMA requests
~~~~~~~~~~~~~~~~~~~~~

An AMO, a WriteLine or a WritePartial is a transaction on its line like any
other, and it never takes a way. When it hits, the entry is written invalid
in the same pass and every copy is recalled, the requester's own included.
A miss has no copies to recall and leaves the directory alone, since the
entry would end invalid anyway. A ReadOnce leaves the entry as it is. The
I/O port's node may also be a tile, so a ReadOnce from the node that owns
the line is forwarded like any other and is not an error.

Recalls carry the ``owner`` bit only when the entry is O and the Recall goes
to the owner. The owner answers with RecallData, and sharers and coarse
groups answer RecallAck, with dead tiles masked out of the count as for
invalidations. The request's own flits (the AMO operand, the byte mask and
the data of a DMA write) are in its line buffer before the first Recall
leaves.

* WriteLine writes the new line to memory at once. The owner's RecallData
  is consumed and discarded, because the line is overwritten.
* WritePartial merges the new bytes into the owner's dirty RecallData under
  the byte mask and writes the full line. With clean RecallData, or no
  owner, it writes the new bytes alone, as a partial MemWrite whose mask
  flit holds the byte mask.
* An AMO takes the line from the owner's RecallData, or else from a MemRead
  whose Data returns to home (``req`` the home node, ``dunit`` home). The
  operand is held in the line buffer's side field. Home applies the
  operation to the line buffer, writes the line to memory with MemWrite
  and returns the old value in ``payload[63:0]`` of the AmoResult (a word
  sign-extended to 64 bits). An owner that answers its Recall with
  RecallAck (the excluded case below) makes home read memory instead.

AmoResult and WriteDone leave only after every recall answer is in, so that
no tile can still read the old line once the requester has its answer.
WriteDone also waits for MemWriteAck and carries its ``err``. AmoResult
does not wait for memory, and a write error behind it is logged by the
bridge like any other write error. The line stays busy until MemWriteAck
in both cases.

A misaligned AMO (a word needs ``offset[1:0]`` = 0, a doubleword
``offset[2:0]`` = 0) or one whose ``amo_op`` is not a RISC-V AMO is
rejected in the pipeline before any recall. It gets AmoResult with ``err``,
no cache or memory is touched, and home logs ERR_UNEXPECTED with type AMO
and the line. The size is the single bit ``amo_dw``, which has no illegal
value.

Memory errors at home:

* A ReadOnce whose Data comes back with ``err`` passes it on to the I/O
  port with ``err`` set, and the line is free after the Unblock as usual.
* An AMO whose Data comes back with ``err`` gets AmoResult with ``err`` and
  writes nothing to memory. The recalls have already left by then, so every
  copy is still invalidated and the entry ends invalid. Memory keeps its
  contents (whatever the failed read saw there), and no cache holds the
  line afterwards.
* A DMA write whose MemWriteAck carries ``err`` gets WriteDone with
  ``err``. Every copy was recalled and the entry ends invalid, so the next
  access reads whatever memory holds.

A DMA request and an L2 request to one line are serialized at home in the
order home takes them. In a build without AMOs or without the I/O port
those requests never reach the home, and an AMO from an L2 is answered by
its agent with an error completion. If one arrives anyway it is a message
the home does not expect: it is logged as ERR_UNEXPECTED and dropped with
its flits.

Directory victims
-----------------

A GetS, GetM or Upgrade that misses needs a way. Puts, ReadOnce, DMA
writes and AMOs never take one, because their entry ends invalid or
unchanged. The home takes an invalid way first. Otherwise it takes a
victim among the ways whose line has no tracker, with the fewest recall
targets first and ties broken by a rotating pointer. The victim's way is
given to the new line at once, in the same entry write, and a second
tracker (the victim tracker) keeps the old line busy while it recalls every
copy.

.. list-table::
   :header-rows: 1
   :widths: 15 45 40

   * - victim entry
     - victim tracker sends
     - victim tracker retires after
   * - O
     - Recall with ``owner`` to the owner, line buffer bound
     - RecallData, and MemWriteAck if it was dirty
   * - S1-S4
     - Recall to each pointer
     - one RecallAck per Recall
   * - C
     - Recall to each live node of each set group
     - one RecallAck per Recall

When no way is usable (every way's line has a tracker) the request sleeps
until a tracker retires. When a victim needs a tracker and none is free, or
an owned victim needs a line buffer and none is free, the request sleeps in
the same way, and it is woken by the next release.

Agent
-----

The agent owns misses, forwards and writebacks, while the L2 owns lookups
and its stable state. The agent learns the L2's state from the probe
response (the state before the probe), so the stable states below are the
L2's. The agent keeps its own transient state in a miss tracker (one per
outstanding request) or a writeback buffer (one per accepted PutE or PutM).
The L2 never has two requests to one line and never issues a request for a
line while that line's writeback is pending. An L2 keeps an S line for
which it has an Upgrade outstanding until the Upgrade completes or a probe
invalidates it, and an L2 that is evicting a line keeps answering probes
for it until the agent accepts the eviction.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - state
     - meaning
   * - I, S, E, M
     - stable, as reported by the L2
   * - IS_D
     - GetS sent, waiting for Data
   * - IM_AD
     - GetM sent, or an Upgrade whose S copy was invalidated while it was
       pending, waiting for Data and acknowledgements
   * - IM_A
     - Data received, waiting for acknowledgements
   * - SM_AD
     - Upgrade sent, S copy still valid, waiting for Grant or Data and
       acknowledgements
   * - SM_A
     - Grant or Data received, waiting for acknowledgements
   * - FILL
     - everything received, fill offered to the L2, Unblock follows the
       fill handshake
   * - AMO_R
     - AMO sent, waiting for AmoResult. The agent keeps no copy of the
       line, and home recalls the L2's copy, if any, before it answers
   * - EI_A, MI_A
     - PutE or PutM sent, the writeback buffer holds clean or dirty data,
       waiting for PutAck
   * - II_A
     - writeback buffer data given to a forward or an owner recall,
       waiting for PutAck

Acknowledgements are counted as a signed number. InvAcks can arrive before
the Data or Grant that states how many to expect, so the count goes
negative and the miss tracker is complete when the data is in and the
count equals the number in the Data or Grant. Miss data waits in the miss
buffer until then, and only a complete transaction is offered to the L2.

Class F at the agent
~~~~~~~~~~~~~~~~~~~~

Every F message probes the L2: FwdGetS with PROBE_SHARE, FwdReadOnce with
PROBE_READ, and FwdGetM, Inv and Recall with PROBE_INV. The probes leave in
arrival order, with up to four in flight, and each message is answered as
its probe response arrives. The F messages in flight at one agent are for
different lines, because home keeps a line busy until the answer has
arrived, so the order of the answers is free. A forward or an owner Recall
whose probe finds the line in S or I is served from the writeback buffer
that holds the line in EI_A or MI_A, because the L2 has already handed the
line over.

In the table, "x" means the message is not expected in that state. It is
logged with its type and line, raises the interrupt, and is dropped.

.. list-table::
   :header-rows: 1
   :widths: 11 16 15 15 15 15 13

   * - state
     - FwdGetS
     - FwdGetM
     - FwdReadOnce
     - Inv
     - Recall, ``owner``
     - Recall
   * - I
     - x
     - x
     - x
     - InvAck
     - x
     - RecallAck
   * - S
     - x
     - x
     - x
     - InvAck, to I
     - x
     - RecallAck, to I
   * - E
     - Data (S) to ``req``, clean CopyBack, to S
     - Data (M) to ``req``, to I
     - Data to ``req``, stays E
     - x
     - clean RecallData, to I
     - x
   * - M
     - Data (S) to ``req``, dirty CopyBack, to S
     - Data (M) to ``req``, to I
     - Data to ``req``, stays M
     - x
     - dirty RecallData, to I
     - x
   * - IS_D, IM_AD
     - x
     - x
     - x
     - InvAck
     - x
     - RecallAck
   * - SM_AD
     - x
     - x
     - x
     - InvAck, to IM_AD
     - x
     - RecallAck, to IM_AD
   * - IM_A, SM_A, FILL
     - x
     - x
     - x
     - x
     - x
     - x
   * - EI_A
     - Data (S) and clean CopyBack from the buffer, to II_A
     - Data (M) from the buffer, to II_A
     - Data from the buffer, stays EI_A
     - InvAck
     - clean RecallData from the buffer, to II_A
     - RecallAck
   * - MI_A
     - Data (S) and dirty CopyBack from the buffer, to II_A
     - Data (M) from the buffer, to II_A
     - Data from the buffer, stays MI_A
     - InvAck
     - dirty RecallData from the buffer, to II_A
     - RecallAck
   * - II_A
     - x
     - x
     - x
     - InvAck
     - x
     - RecallAck

An AMO_R line follows the row of the L2's copy state (I, S, E or M). The
only F message it can meet is the Recall of its own AMO, because home
serializes the AMO with every other request for the line. An S copy is
answered with RecallAck and an E or M copy with RecallData (dirty for M),
so the L2 keeps no copy across its own AMO. The FwdGetS, FwdGetM and owner
Recall cells of E and M apply equally to a line that the L2 is still
evicting.

An Inv and a Recall without the ``owner`` bit never take data from a
writeback buffer and never change it. A coarse entry names groups rather
than tiles, so such a message can reach a tile whose writeback the home has
already taken (EI_A or MI_A with the PutAck still in flight), and the buffer
is stale by then. An owner Recall is answered with RecallData, dirty when
the line was M, because the owner always has the line (in the L2 or in a
writeback buffer), and home then has the data for an AMO or a partial
write without a memory read. Should neither hold it, which these rules
exclude, the agent answers RecallAck and home leaves memory as it is, so
nothing hangs.

If the L2 reports E or M to an Inv or to a Recall without the ``owner`` bit,
the agent logs the message as unexpected and still sends the
acknowledgement, so the home does not hang on a fault that has already lost
data. In the same way a forward that finds the line neither in the L2 (E or
M) nor in a writeback buffer is logged and answered with Data with ``err``
set and four zero data flits (and, for FwdGetS, a clean CopyBack with zero
data), so that neither the requester nor home hangs.

FwdReadOnce comes from home for a ReadOnce of the I/O port when the entry is
O. The owner sends Data with grant S, ``dunit`` UNIT_IOP and ``txn`` and
``trk`` copied to the node in ``req``, and keeps its state. PROBE_READ leaves
the L2's E or M copy as it is, and a writeback buffer that serves it stays in
EI_A or MI_A, so a later forward or owner Recall still finds the line
there.

Class R at the agent
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 30 22 18 18

   * - state
     - Data
     - Grant
     - InvAck
     - PutAck
   * - IS_D
     - grant S or E, to FILL
     - x
     - x
     - x
   * - IM_AD
     - grant M, to IM_A (or FILL when the count is met)
     - x
     - counted
     - x
   * - IM_A
     - x
     - x
     - counted, to FILL at the last
     - x
   * - SM_AD
     - grant M, the data replaces the copy, to SM_A (or FILL)
     - to SM_A (or FILL)
     - counted
     - x
   * - SM_A
     - x
     - x
     - counted, to FILL at the last
     - x
   * - EI_A, MI_A, II_A
     - x
     - x
     - x
     - buffer freed, to I
   * - others
     - x
     - x
     - x
     - x

AmoResult completes an AMO_R line and is not expected anywhere else. The
agent passes the old value in ``payload[63:0]`` of its data flit, and its
``err``, to the L2 in a one-beat FILL_AMO and frees the tracker when the L2
takes it. No Unblock follows, because home frees the line on its own
MemWriteAck. An
Upgrade that ends with Data is filled as FILL_M with the data, and one that
ends with Grant is filled as FILL_UPGRADE. A Data or Grant with the wrong
grant (M for a GetS, S or E for a GetM or Upgrade) is not expected. Data,
AmoResult, PutAck or WriteDone with ``err`` set completes its request with
the error bit passed to the L2 or the DMA port. An erroneous Data is
followed by Unblock like any other, because home keeps the line busy until
the requester has its fill, whether the error came from memory or from
home.

Home tracker
------------

Each tracker holds one request (or one victim) from intake to retirement.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - tracker state
     - meaning
   * - free
     - available
   * - reserved
     - released while a request waited for a victim tracker, and held for
       that request
   * - pipe
     - in home pipeline cycles 1 to 5
   * - sleep line
     - behind the youngest tracker of its line, woken when that tracker
       retires
   * - sleep resource
     - waiting for a victim tracker, a line buffer or a usable way, woken by
       any retirement
   * - replay
     - woken, waiting for pipeline cycle 1
   * - active
     - request transaction running, waiting for the messages of its row in
       the transaction table
   * - victim
     - recalling a victim line

An active or victim tracker takes the R messages addressed to it by
``trk``. Unblock, CopyBack, RecallAck, RecallData, MemWriteAck, a Data with
``dunit`` home, and the I/O port's Unblock are each expected only by a
tracker whose transaction is waiting for that message, and from the node it
was expected from. Anything else is not expected: it is logged, raises the
interrupt and is dropped. The data flits of an R message always go into the
line buffer that the tracker bound before it sent the message that caused
the response, or are dropped when the transaction has no use for them (a
WriteLine's RecallData, and clean RecallData for a WritePartial). Dirty
RecallData for a WritePartial is written only to the bytes outside the
byte mask.

Home pipeline
-------------

A request passes through five cycles. The table gives the work of each and
the rules that connect them. The array has two banks, selected by the low
set bit.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - cycle
     - work
   * - 1
     - The NI hands over a header. A woken tracker (replay) goes first, and
       otherwise the head of the ejection VC is taken if at least two
       trackers were free at the start of the cycle and, for a PutM, AMO,
       WriteLine or WritePartial, a line buffer other than the last free one
       can be bound. The line is matched against the trackers registered at
       the start of the cycle. A match puts the new tracker to sleep behind
       the youngest tracker of the line, and the request leaves the
       pipeline. If that tracker retires in this same cycle, the new tracker
       goes straight to replay. The RAM address is issued.
   * - 2
     - RAM read. If a row write to the same bank happens in this cycle, the
       read and cycle 1 wait one cycle and a bubble enters cycle 3. A replay
       that owns the held row takes it instead of reading, and does not
       wait.
   * - 3
     - Tag compare on every way, SECDED syndromes and per-way recall target
       counts. If the request in cycle 5 writes the same set in this clock,
       its row replaces the row read.
   * - 4
     - The cycle 5 write of the same set in this clock replaces the row
       again, in the same way. A nonzero single-bit syndrome ends the pass as a replay. A
       double-bit syndrome marks its way retired. The line is matched again,
       against every other tracker that is active, recalling a victim or in
       the pipeline, so that a victim chosen by an older request while this
       one was already in the pipeline is seen, and a match puts the tracker
       to sleep behind the youngest tracker of the line. Otherwise hit or
       victim select, resources and next state.
   * - 5
     - SECDED encode and row write (only when the row changed, or after a
       corrected error or a retirement), acknowledgement count and message
       header.

A sleeping request never stalls the pipeline, and the only stall is the
one-cycle read wait of cycle 2. When consecutive requests alternate banks,
home takes one request per cycle. Requests to one bank that all write their
row take one cycle each for the read and the write, so the sustained rate
into one bank is one request every two cycles.

Home takes a request from the NI only while at least two trackers are free,
so the last free tracker is always available to a victim, and a victim
needs only F and R progress to retire. A tracker released while a request
is waiting for a victim tracker is reserved for that request, which replays
and finds it at cycle 4, so new requests cannot starve a waiting victim.

There are eight line buffers per slice. PutM, AMO, WriteLine and
WritePartial bind a line buffer before they are taken from the NI, and
their flits wait in the ejection VC until then. They can never bind the last
free buffer. A GetS to an O entry (for its CopyBack), an owned victim (for
its RecallData) and a ReadOnce served from memory bind a buffer at cycle 4
and may take the last one. Every one of these later bindings completes with
F and R progress alone, so the last buffer always comes back, and
data-carrying requests that sleep while holding buffers cannot starve the
CopyBack that the line they sleep on is waiting for.

After reset the directory writes every row invalid, and home takes no
request until that sweep has finished.

Directory errors
~~~~~~~~~~~~~~~~

A single-bit error found at cycle 3 is corrected. The corrected row is kept
in the slice's held-row register and written back at cycle 5, the error is
counted, and the request replays. The replay takes the held row at cycle 2
instead of reading the RAM, so a stuck bit that shows up on every read
cannot make a request replay forever. The held row is updated by every row
write to its set, like a row in the pipeline. The register belongs to the
first request that loaded it until that request's replay reads it. A second
single-bit error while it is taken replays through the RAM.

A double-bit error retires its way. At cycle 5 the way is written in state X
with fresh check bits, the error is logged and the interrupt raised. A
retired way is never used again until reset. A request that misses in a set
holding a retired way may be for the line the way had, so it is answered
with an error and never with a normal grant or unmarked memory data. A
GetS, GetM, Upgrade or ReadOnce gets Data with ``err`` set, an AMO gets
AmoResult with ``err``, a DMA write gets WriteDone with ``err`` and a Put gets
PutAck (its data is dropped). A Data answer is sent by home itself, with
four zero data flits, the grant that was asked for and no acknowledgements,
and its tracker waits for the Unblock. An AmoResult carries one zero data
flit. The tracker of a Put, an AMO or a DMA write retires at once, after
its own flits are in. The
entry does not change and the requester is not recorded. A hit in another
way of the same set is served normally.

Races
-----

The home serializes each line, so the races that remain are between
messages already in flight when the home decides. Every one of them is
covered by the message model.

PutM crossing FwdGetM
  Tile A holds M and evicts, so its agent sends PutM and keeps the line in
  a writeback buffer (MI_A). Tile B's GetM reaches home first, and home
  sends FwdGetM to A and records B as owner. A serves the forward from the
  buffer (Data to B, II_A). When A's PutM reaches home, the entry names B,
  so the Put is stale. Home answers PutAck and drops the data, and A frees
  the buffer.

PutE or PutM crossing FwdGetS
  As above, but B sends GetS. A serves FwdGetS from the buffer with Data (S)
  to B and CopyBack (dirty for MI_A) to home, and the entry becomes S2 (A,
  B) although A keeps no copy. A's Put is stale because the entry is not O,
  and A's pointer is a stale sharer that later Invs and Recalls simply
  acknowledge.

Inv or Recall reaching a pending Upgrade
  Tile A holds S and has sent an Upgrade. An older GetM by B, or a victim
  recall, invalidates A first. A's agent invalidates the L2 copy with a
  probe, acknowledges, and turns the Upgrade into a GetM (IM_AD). By the
  time the Upgrade reaches home no pointer names A, so home handles it as a
  GetM and sends data, which A fills as FILL_M.

Victim whose sharer has an Upgrade in flight
  The entry is S1 (A) and A's Upgrade is in flight when a miss to another
  line takes the way. The victim tracker recalls A, which invalidates its
  copy and answers RecallAck. The Upgrade then misses, and home serves it
  as a GetM from memory.

Coarse Upgrade
  A coarse entry cannot tell whether the requester still holds the line. A
  and B share X (coarse), both send Upgrade, and B's is served first and
  invalidates A. A GetS by a tile in A's group then makes X coarse again
  with A's group set. A's Upgrade must now get data, and it does, because
  only a pointer naming the requester earns a Grant.

Coarse groups with dead tiles
  The Inv sequencer and the acknowledgement count skip every node that is
  clear in the tile-live mask, so the requester never waits for a dead
  tile. Victim and DMA recalls skip them in the same way.

Recall of a coarse entry meeting an old writeback buffer
  A holds M, evicts (MI_A) and is forwarded a GetM from B before its PutM
  is processed, so A's buffer has given its data (v1) away. B writes v2,
  and later GetS requests make the entry coarse with A's group set. An AMO
  or a victim recall now sends a Recall without the ``owner`` bit to A, and
  A answers RecallAck. Had A answered from its buffer, v1 would have been
  written over v2. The same holds for a buffer whose Put the home has
  already taken: the entry no longer names A, and the buffer is stale.

Deadlock freedom
----------------

Within a class, deadlock freedom comes from minimal routing and double-Y.
The NI sets ``ybit`` at injection (0 when the destination lies east, 1 when
west, and its own choice within a column) and it never changes. Every Y hop
uses the VC of the packet's class that matches ``ybit``, while X and
ejection hops may use either VC of the class. In each class the channels
therefore split into two subnetworks:

* eastbound: the X+ channels (both VCs of the class) and the Y0 channels,
* westbound: the X- channels (both VCs of the class) and the Y1 channels.

A packet stays in one subnetwork, because ``ybit`` is fixed and X+ and X-
are used only by eastbound and westbound packets respectively. Within the
eastbound subnetwork a channel dependency goes from X+ to X+ further east,
from X+ to Y0, from Y0 to Y0 further in the same Y direction and from Y0 to
X+. Numbering channels by column, and within a column by distance along
their Y direction, every dependency goes to a higher number, since a
minimal packet never moves west and never reverses its Y direction. The
westbound graph is the mirror image. A same-column packet only adds Y to Y
edges in one direction and never turns. Both graphs are acyclic, so every
class drains as long as its ejection channels drain. A ``ybit`` recomputed
per hop would let a same-column packet change VCs and join the two graphs
into a cycle.

The NI makes use of its choice within a column for one kind of packet. A
class R head for the proxy agent whose destination is in its own column,
which means the Data that the memory bridges of column K-1 send up to node
K-1, takes the low bit of its ``txn`` (the proxy agent's tracker) as
``ybit``. Such a packet has no X hop, so with ``ybit`` 1 it adds only
northbound Y1 edges in column K-1 to the westbound graph, which the
numbering above already orders. Both graphs stay acyclic. The consumption
argument below is unchanged too, because the proxy agent takes every class
R flit as it arrives, into the tracker that sent the request.

Across classes the argument is the consumption assumption: each consumer
sinks a class while waiting only on the injection of later classes.

* R is always sunk. Every R message goes to a miss tracker, a writeback
  buffer, a home tracker, a line buffer or an I/O-port entry that was
  reserved before the message that causes it was sent, and its data flits
  go straight into that storage. Home never waits to sink an R message. A
  MemWrite that follows a CopyBack or RecallData is sent later from the
  line buffer, so R consumption does not wait on F injection.
* F waits only on R. An agent answers a forward, Inv or Recall with R
  messages and needs the L2's probe response, and the L2 answers probes
  without waiting on any request of its own. A bridge answers MemRead and
  MemWrite with R messages and may stop taking F while its R output or its
  AXI resources are full.
* Q waits only on F and R. Home takes a request when two trackers are free
  and, for a data-carrying request, a line buffer other than the last. Both
  are released by transactions that need only F and R progress, and a
  sleeping request never blocks the pipeline.

The L2 port keeps the same order. Fills (R) and probes (F) are accepted
without waiting on the L2's own requests (Q). The agent sends Unblock only
after the fill handshake, so a probe presented after that handshake sees
the filled line.

Two sockets
-----------

The multi-socket bridge (``cz_sock``) is specified, model-checked and
built.

With two sockets (SOCKETS = 2) a line's home socket is ``A[SOCK_BIT]``. Inside
its home socket the line keeps its slice, ``remap[cz_fold6(line)]``, and we
call that slice the line's global home. The other socket reaches the line
through the two halves of ``cz_sock`` at tile K-1. The proxy home (unit
``UNIT_SOCK_HOME``) is the home of every remote line inside its own socket,
and the proxy agent (unit ``UNIT_SOCK_AGENT``) of the home socket stands for
the whole remote socket at the global home. Inside each socket the protocol is
the one above, and the agents do not change. Between the sockets, the remote
socket looks to the global home like one more agent, and the proxy home's
entry says which copy that agent holds.

Take a load by tile 3 of socket 1 from a line homed in socket 0. The agent
sends GetS to the proxy home of socket 1, which has no entry for the line
and sends RemoteGetS over the link. The proxy agent of socket 0 issues GetS
to the line's slice as requester, takes the Data and sends one RemoteData
back. The proxy home runs a second pass, writes its entry and sends Data to
tile 3, which fills and sends Unblock. The proxy home passes that on as
RemoteUnblock, and the proxy agent sends Unblock to the slice, which frees
the line.

Link messages
~~~~~~~~~~~~~

The link has three classes with their own credits. REQ carries requests and
give-ups from a proxy home to the far proxy agent, SNP carries the global
home's F messages from a proxy agent to the far proxy home, and RSP carries
responses both ways. The proxy agent turns each REQ message into the request
in the second column and issues it as requester (tile K-1, unit
``UNIT_SOCK_AGENT``, its own tracker). Each remote request carries the proxy
home's tracker number and its combined response returns it. Each snoop carries
the number of the slice that sent it, which is its entry in the proxy agent's
snoop queue, and its answer returns that number.

.. list-table::
   :header-rows: 1
   :widths: 20 8 22 38 12

   * - message
     - class
     - at the global home
     - use
     - data flits
   * - RemoteGetS, RemoteGetM, RemoteUpgrade
     - REQ
     - GetS, GetM, Upgrade
     - a request that the socket's own permission does not serve
     - 0
   * - RemoteReadOnce, RemoteAMO
     - REQ
     - ReadOnce, AMO
     - DMA read with no local owner, and every AMO
     - 0, 1
   * - RemoteWriteLine, RemoteWritePartial
     - REQ
     - WriteLine, WritePartial
     - every DMA write
     - 4, 5
   * - RemotePutE, RemotePutM
     - REQ
     - PutE, PutM
     - the socket gives up E or M (``dirty`` for M). The proxy home keeps
       the line in a line buffer for either
     - 0, 4
   * - Downgrade
     - REQ
     - Downgrade (new, class Q)
     - the socket goes from E or M to S after a local GetS
     - 4 with ``dirty``, else 0
   * - FwdGetS, FwdGetM, FwdReadOnce, Inv, Recall
     - SNP
     - sent by the global home
     - a snoop, with the fields of the F message
     - 0
   * - RemoteData
     - RSP
     - answers a remote request
     - the line with ``grant`` and ``err``, all acknowledgements in
     - 4
   * - RemoteGrant
     - RSP
     - answers RemoteUpgrade
     - Upgrade granted without data, all acknowledgements in
     - 0
   * - RemoteAmoResult, RemoteWriteDone
     - RSP
     - answer RemoteAMO and the DMA writes
     - AmoResult and WriteDone passed on, with ``err``
     - 1, 0
   * - RemoteAck
     - RSP
     - answers a give-up
     - the PutAck passed on
     - 0
   * - InvAck, RecallAck, RecallData
     - RSP
     - snoop answers
     - passed on to the requester (InvAck) or to home
     - 0, 0, 4
   * - CopyBack
     - RSP
     - answers FwdGetS
     - always carries the line, and the proxy agent sends Data (S) to the
       requester and CopyBack (with ``dirty``) to home
     - 4
   * - Data
     - RSP
     - answers FwdGetM, FwdReadOnce
     - passed on to the requester
     - 4
   * - NoCopy
     - RSP
     - answers a forward or an owner Recall
     - the socket has no data for the line (new, class R)
     - 0
   * - RemoteUnblock
     - RSP
     - ends a remote request
     - the proxy agent sends Unblock to the global home
     - 0

Global home
~~~~~~~~~~~

The global home records the remote socket in the entry's freed tag bit at
SOCK_BIT. An O entry with the bit set names the remote socket as owner, and in
an S or C entry the bit adds the remote socket to the sharers. The home tells
the remote socket from tile K-1's own agent by the header's unit field. A
request from ``UNIT_SOCK_AGENT`` matches only the remote-socket bit, and a
pointer matches only a request from an agent, in the owner check of a Put or
Downgrade, in the Upgrade test, in the Inv sequence and in the acknowledgement
count. The remote socket counts as one acknowledgement, and it gets its F
messages through the proxy agent. A slice keeps at most one of them
unanswered, and a second request that needs one sleeps for a resource until
the first answer arrives.

.. list-table::
   :header-rows: 1
   :widths: 24 22 34 20

   * - message at the global home
     - entry
     - home does
     - line is free after
   * - Downgrade from the remote socket
     - O naming the remote socket
     - PutAck, entry S with the remote-socket bit, MemWrite when ``dirty``
     - MemWriteAck, or at once when clean
   * - Downgrade
     - any other, or a miss
     - PutAck, data dropped
     - at once
   * - NoCopy for FwdGetS
     - (S, written in the pass)
     - MemRead (grant S) for the requester, no CopyBack awaited, line logged
     - Unblock
   * - NoCopy for FwdGetM
     - (O, written in the pass)
     - MemRead (grant M, acks 0) for the requester, line logged
     - Unblock
   * - NoCopy for FwdReadOnce
     - (unchanged)
     - MemRead (grant S) for the requester, line logged
     - Unblock
   * - NoCopy for an owner Recall
     - (invalid)
     - counted as RecallAck, memory kept, line logged
     - as for RecallAck
   * - GetS, GetM, Upgrade from the remote socket
     - O naming the remote socket
     - line logged, the entry taken as a miss and the request served from
       memory
     - Unblock
   * - ReadOnce from the remote socket
     - O naming the remote socket
     - line logged, Data from memory as for an unowned line, entry unchanged
     - Unblock

The last two kinds of row only occur after the remote socket was reset and
lost the line. The line is logged as possibly lost, and the entry keeps any
remote-socket bit as a stale sharer, which a later Inv or Recall clears at
no cost. A NoCopy for a FwdReadOnce reads memory straight to the requester,
with ``dunit`` the requester's unit, so no line buffer is needed at home.

The remote-socket bit is exact for an Upgrade, unlike a coarse group,
because only the remote socket's own requests set it, and its proxy home
holds the line while a RemoteUpgrade is in flight. An Upgrade from the
remote socket is therefore granted without data whenever the bit is set,
in a coarse entry too. After a Downgrade the remote socket can be the only
sharer, and the entry then has no pointer and no group besides the bit.
Home counts the F message to the remote socket as answered when the
CopyBack or NoCopy of a FwdGetS arrives, when the requester's Unblock
arrives after a FwdGetM, FwdReadOnce or Inv, and with the last recall
answer of a Recall, because the proxy agent passes the answer on only
after it has it. With
one socket Downgrade and NoCopy are strays, and so is a Downgrade from any
unit other than the proxy agent.

Proxy home
~~~~~~~~~~

The proxy home is a second ``cz_home`` and ``cz_dir`` pair in proxy mode.
Its entries track the local copies as a slice's entries do, and the state
also gives the socket's permission at the global home.

.. list-table::
   :header-rows: 1
   :widths: 16 30 54

   * - proxy entry
     - local copies
     - the socket at the global home
   * - O
     - one E or M copy, named by pointer 0
     - holds E or M, and the entry there is O with the remote-socket bit
   * - S1-S4, C
     - S copies
     - holds S, and the entry there has the remote-socket bit
   * - I, or a miss
     - none
     - holds nothing. S copies are dropped silently, so the global home can
       still carry a stale remote-socket bit.

A request that the socket's permission serves runs as at a slice, with the
local owner as the only source of data. Anything else goes over REQ where a
slice would read memory, in two pipeline passes. The first pass binds the
tracker's own fill line, sends the remote request and holds the line with
no local action in flight. A GetS, GetM or Upgrade that misses also takes
a way there (recalling a victim if needed), which stays invalid until the
second pass, and its tracker keeps it from being chosen as a victim. A
ReadOnce, AMO, WriteLine or WritePartial never takes a proxy way. The
second pass runs on the combined response, reads the entry again, and only
then sends the local invalidations, the fill and the grant. A RemoteData
with ``err`` is applied like any other, because the global home records
its grant even when the memory read behind the data failed. The passes are
described cycle by cycle in "Multi-socket bridge microarchitecture",
section Proxy home pipeline.

.. list-table::
   :header-rows: 1
   :widths: 12 14 32 28 14

   * - request
     - proxy entry
     - first pass
     - second pass, on the combined response
     - line is free after
   * - GetS
     - O
     - FwdGetS to the owner, entry S2 (owner, requester), line buffer bound.
       On the CopyBack and the Unblock, Downgrade with the CopyBack's data
     - none
     - RemoteAck
   * - GetS
     - S1-S4, C, a miss
     - RemoteGetS
     - Data with the grant, requester added (O for grant E)
     - Unblock, then RemoteUnblock is sent
   * - GetM
     - O
     - FwdGetM to the owner, entry O (requester)
     - none
     - Unblock
   * - GetM
     - S1-S4, C, a miss
     - RemoteGetM
     - Inv to the n local sharers other than the requester, Data (grant M,
       acks n), entry O (requester)
     - Unblock, then RemoteUnblock
   * - Upgrade
     - S1-S4 naming the requester
     - RemoteUpgrade
     - on RemoteGrant, Grant (acks n) and Inv as above. On RemoteData, as
       GetM
     - Unblock, then RemoteUnblock
   * - Upgrade
     - any other
     - as GetM
     - as GetM
     - as GetM
   * - PutM
     - O naming the requester
     - PutAck, RemotePutM from the line buffer, entry I
     - none
     - RemoteAck
   * - PutE
     - O naming the requester
     - Recall with ``owner`` to the requester, entry I. On its RecallData,
       PutAck and RemotePutE, keeping the line in the line buffer
     - none
     - RemoteAck
   * - PutE, PutM
     - any other, or a miss
     - PutAck, data dropped
     - none
     - at once
   * - ReadOnce
     - O
     - FwdReadOnce to the owner
     - none
     - Unblock
   * - ReadOnce
     - any other
     - RemoteReadOnce
     - Data to the I/O port
     - Unblock, then RemoteUnblock
   * - AMO, WriteLine, WritePartial
     - any
     - RemoteAMO, RemoteWriteLine or RemoteWritePartial
     - AmoResult or WriteDone. The global home's Recall has removed every
       local copy by then, so the entry ends invalid
     - at once

While the link is down, a request that would go remote gets an error
completion instead (Data with ``err`` and four zero flits, AmoResult or
WriteDone with ``err``), and its tracker waits for the Unblock where one
follows. A misaligned or unknown AMO is rejected at the proxy home as at a
slice.

Every message by which the proxy home gives up permission (RemotePutE,
RemotePutM, Downgrade) keeps its line in a line buffer until RemoteAck, and
the line stays busy until then. The global home cannot tell an old give-up
from a new request of the same socket, so no request for the line may leave
the socket before that acknowledgement. A PutE brings no data, so the proxy
home first takes the line from the agent's writeback buffer with an owner
Recall. A proxy victim recalls its local copies like a slice's victim, and
an owned victim then gives up the socket's permission with RemotePutM
(dirty RecallData) or RemotePutE. A shared victim sends nothing over the
link.

Snoops
~~~~~~

The proxy agent sinks every F message for the remote socket into its snoop
queue (one entry per slice) and sends it over SNP. It keeps the entry until
the answer has come back, so it knows which snoops to close when the link
goes down. The proxy home takes each snoop into one of four snoop trackers,
which the far side reserves through SNP credits. The data that a snoop
collects goes into a line buffer, and the last free line buffer is kept for
snoops, so a snoop never waits for a buffer that a give-up holds.

A snoop is served at once when its line is free or held by a transaction
that waits only on the link (a first pass waiting for its combined
response, a give-up waiting for RemoteAck, or a request held for that
give-up). That transaction cannot finish before the snoop does, because the
global home serves the line's next step only after the snoop's answer. A
snoop that finds a transaction running locally (a local forward, a second
pass, a victim or PutE recall, or an error completion) waits right behind
it, ahead of the requests that were already waiting for that transaction,
and local requests for the line that arrive after the snoop wait behind the
snoop. The message model checks this rule with one tracker per line, and
the pipeline model checks the place in the queue.

.. list-table::
   :header-rows: 1
   :widths: 14 26 26 18 16

   * - snoop
     - proxy entry O
     - proxy entry S1-S4, C
     - miss, give-up buffer not yet served
     - miss, nothing held
   * - Inv
     - x
     - Recall to each sharer, then InvAck, entry I
     - InvAck
     - InvAck
   * - Recall
     - x
     - Recall to each sharer, then RecallAck, entry I
     - RecallAck
     - RecallAck
   * - Recall, ``owner``
     - Recall with ``owner`` to the owner, then RecallData, entry I
     - RecallData from the give-up buffer, sharers recalled, entry I
     - RecallData from the buffer
     - NoCopy
   * - FwdGetS
     - FwdGetS to the owner with ``req`` the proxy home, then CopyBack,
       entry S1 (owner)
     - CopyBack from the give-up buffer, entry unchanged
     - CopyBack from the buffer
     - NoCopy
   * - FwdGetM
     - Recall with ``owner`` to the owner, then Data, entry I
     - Data from the give-up buffer, sharers recalled, entry I
     - Data from the buffer
     - NoCopy

An "x" is a message the proxy home does not expect. The S column with a
forward or an owner Recall applies only while a Downgrade waits for its
RemoteAck, and the buffer is marked served after it has given its data
away, as an agent's writeback buffer goes to II_A. The late give-up then
reaches a global home entry that no longer names the socket as owner, and
it is dropped as stale. In the last column, outside the reset case below,
the snoop is logged as unexpected.

Rules that keep the two levels coherent
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The global home keeps a line busy for a remote request until the
  RemoteUnblock arrives, and the proxy home sends RemoteUnblock only after
  its own requester's Unblock. A snoop therefore never overtakes the
  response to a transaction that the global home has already served.
* A proxy transaction that goes remote takes the two passes above, and the
  second pass reads the entry again.
* A snoop meets a transaction that waits on the link only at the proxy
  home, and it is served at once. It invalidates or downgrades the local
  copies, and the waiting transaction sees the new entry in its second
  pass. An Upgrade overtaken in this way comes back from the global home as
  RemoteData, because the Inv has cleared the remote-socket bit, and the
  agent has already turned it into a GetM on the local Recall.
* A give-up keeps its data until RemoteAck and holds the line until then.
* The proxy agent may receive a new REQ message for a line before the
  RemoteUnblock of the last one, because the two travel in different
  classes. It takes the request in a new tracker, and the global home keeps
  the request asleep behind the line until the Unblock.

Link down and reset
~~~~~~~~~~~~~~~~~~~

The link goes down when either socket resets or firmware clears the enable
bit of LINK_CTRL, and every message on the link is lost. Each side then
closes what waits on the link.

* The proxy agent sends Unblock for each request tracker once the home's
  responses for it are in, and drops the combined response. A tracker that
  waits for RemoteUnblock sends its Unblock at once. A give-up tracker
  closes on its PutAck.
* A tracker granted E or M whose combined response never crossed the link
  hands the line back after its Unblock, with PutM and the line for grant
  M and with PutE for grant E or a Grant, and closes on the PutAck. The
  other socket never saw that grant, so the tracker holds the line's
  newest value, which can be a local tile's write. Take a GetM of socket 1
  that waits at socket 0's home behind a local GetM when socket 1 resets.
  The home forwards it to the local owner, and the owner's data reaches
  the proxy agent after the link went down. Until the PutAck, a forward or
  an owner Recall for the line is answered from the tracker's data, as an
  agent answers from its writeback buffer, and the hand-back then reaches
  the home as a stale give-up.
* A tracker whose combined response left but whose RemoteUnblock never
  came does not hand the line back, because the proxy agent cannot tell
  whether the other socket took the grant. Socket 0 notices a reset of
  socket 1 only after 64 silent cycles or the first LinkInit, so a
  response sent in that window reaches a restarted socket, which drops
  it. The home then gets NoCopy later and logs ERR_LINE_LOST, and a local
  write that the response carried is lost. A hand-back would keep that
  write, but where socket 1 did take the grant and stored to the line
  before its reset, it would also replace that store by the granted value
  with nothing logged, since the restarted socket logs nothing. We keep
  the log and leave this window open. Closing it needs a test of whether
  the other end consumed the response, for example by the RSP credits
  that came back for its flits.
* The proxy agent answers each open snoop queue entry itself. Inv gets
  InvAck, a Recall without ``owner`` gets RecallAck, and a forward or an
  owner Recall gets NoCopy.
* The proxy home gives every transaction that waits on the link an error
  completion and frees every give-up as if acknowledged. It then recalls
  every local copy of a remote line by walking its directory through the
  victim path, and drops dirty data with an ERR_LINE_LOST log, because the
  global home no longer counts on this socket's copies. New remote
  requests get error completions until the link is up again.
* An error completion of a GetS, GetM or Upgrade gives the requester a
  copy that the entry does not describe, in S or in M. The transaction
  leaves the entry as it is and does not retire at the requester's
  Unblock. It then recalls that copy, with a plain Recall for S and an
  owner Recall for M, drops the answer without a count or a log, and only
  then retires. The line stays busy meanwhile, so a later request or
  snoop for it, a PutM of that copy included, and the walk's Recall of the
  entry's own copies all wait behind the transaction. A PutM that
  crossed the Recall then finds an entry that does not name it as owner
  and is acknowledged with its data dropped.
* The close completes the transactions that wait on the link, but not a
  request that sleeps behind another transaction of its line. That one
  wakes when the transaction ahead retires, which can be after the close
  has ended, and then gets its error completion in DOWN or TRAINING, as
  does a request that reaches the proxy home after the close.
* A proxy home after its reset answers NoCopy to any forward or owner
  Recall for a line that it holds no entry or buffer for, so global home
  entries that still name a restarted socket clean themselves up. A
  request from the restarted socket that finds itself named as owner is
  served from memory, as in the global home table.
* The link comes up again only after the proxy agent has closed every
  tracker and snoop queue entry of the old link and the proxy home has
  ended its flush and retired every transaction that the close completed
  with an error, so no request of a restarted socket meets a tracker of
  its earlier life and no copy of the old session survives.
* An error completion given after the close can still be open when the
  LinkInit exchange brings the link up. Inside the bridge the link is up
  from then on. A remote request that reaches the proxy home goes over it
  and is served without ``err``, and snoops from the other socket are
  served, one for the line of such a transaction behind it. Software sees
  UP only later, because LINK_STATUS.STATE reads TRAINING until the proxy
  home is settled, with no error completion open and none being decided. No error completion
  starts while the link is up, so the wait ends once those open at the
  exchange have recalled their copies and retired. Software that uses
  remote lines only while STATE reads UP therefore never meets such a
  copy, and a store it makes to a line it holds is never dropped with the
  answer to a take-back.

The steps at each unit are in "Multi-socket bridge microarchitecture".

These rules keep a line coherent across a reset of the socket that holds
copies of it. Across a reset of the line's home socket, or a link disable
while both sockets run, the home socket can grant the line afresh while the
other socket's proxy home still holds copies of it. After a reset the
home's directory is empty, and after a disable the home socket's proxy
agent has answered the open snoops as if the other socket held nothing. A
tile of the home socket could then be granted M while a tile of the other
socket still reads its S copy, until the flush of the other proxy home
reaches that copy.

The hardware leaves this window open and the firmware rules of
"Carrizozo-DIR interface specification" (section Firmware rules for two
sockets) close it. Software uses a remote line only while its socket's
LINK_STATUS.STATE reads UP, and stops before a disable, so no stale copy
is read before the flush removes it. A restarted socket leaves the lines
that the other socket may have cached alone until its STATE reads UP
again, and the link comes up only after both ends have closed, so the
other proxy home has flushed by then. An end whose STATE reads DOWN or
TRAINING holds no copy of a line homed in the other socket from before
the link went down. In CLOSING, DOWN and TRAINING it can hold copies of
error completions given since, each only until its transaction has
recalled it, and none is left when STATE reads UP. That is the status
firmware needs where the link stays down.

We did not close the window in hardware. The home socket's proxy agent
could hold the snoops it would answer as empty until the other end sends
a LinkInit, which it does only after its own flush. But a far end that
stays disabled, or a cut PHY, would then hold the home socket's own lines
forever, and the socket that stays up must close and keep serving its own
lines without the other one. Neither case is in the models, and nor is
the hand-back of a grant made after the link went down (see `What the
models leave out`_).

Deadlock freedom across sockets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Take a line homed in socket A and used in socket B. Its messages follow the
class order local Q (B's agents to B's proxy home), link REQ, remote Q (A's
proxy agent to the slice), remote F (the slice's F messages in A, to agents
or to the proxy agent), link SNP, local F (B's proxy home to its agents),
local R, link RSP and remote R. Every consumer sinks a class while waiting
only on the injection of later classes, or sinks it into storage that was
reserved before the message that causes it was sent.

* Remote R and local R are sunk as in one socket. The proxy agent sinks R
  into its request trackers, and the proxy home sinks Unblock, CopyBack,
  RecallData and the Data of a local FwdGetS into its trackers and line
  buffers, all bound when the message that causes the response was sent.
* Link RSP is always sunk. Combined responses go into the proxy home's
  remote tracker and the fill line it bound when the REQ was sent, and
  RemoteAck into the give-up tracker. Snoop answers and RemoteUnblock go to
  the proxy agent, which passes them on as remote R.
* Local F waits only on local R, because the agents answer it as in one
  socket.
* Link SNP is sunk into the four snoop trackers that the far side reserves
  through SNP credits. A snoop is served at once or waits behind a local
  transaction, which needs only local F and R to finish, and its answer
  needs only local F, local R and link RSP. The last free line buffer is
  kept for snoops, so a give-up never holds the buffer a snoop needs.
* Remote F is always sunk. The agents answer it as in one socket, and the
  proxy agent keeps one snoop queue entry per slice, which a slice never
  exceeds, so it never waits for SNP credits to sink an F message. This
  breaks the cycle that two sockets snooping each other would otherwise
  form through their F networks.
* Remote Q waits only on remote F and R at the slice, as in one socket, and
  on link RSP for a remote-socket transaction.
* Link REQ is sunk into the proxy agent's request trackers and its four
  line buffers, which the far side reserves through REQ credits. The
  proxy agent injects remote Q from an NI queue of its own on a local input
  VC of the request router that nothing else at tile K-1 uses, so it never
  waits behind requests for the proxy home.
* Local Q waits at the proxy home for a free tracker, which transactions
  release with the help of later classes only.

The proxy home and the proxy agent also inject after they sink. A second
pass sends local F and R after its combined response has been sunk, an
error completion sends the Recall of its requester's copy after the
Unblock has been sunk, and a give-up sends REQ after its CopyBack or
RecallData has been sunk. As with
the MemWrite that follows a CopyBack at a slice, the message waits in its
tracker and is injected later, so the sink never waits on that injection.

Local Q and remote Q share each socket's request network. With two sockets
the slice of tile K-1 is no home, so the request ejection at tile K-1
serves the proxy home alone. Every request for the proxy home travels east
or north to the north-east corner, and every request of the proxy agent
travels west or south from it. Under double-Y a westbound packet uses only
X- channels and Y1 channels, while a packet for the corner uses X+ and Y0
channels, or a northbound Y channel of column K-1 that no southbound request
shares. A backlog of requests for a full proxy home therefore never blocks
a request of the proxy agent. Both sockets hold both roles at once, for the
lines each one homes, and the argument holds for each direction on its own,
because no consumer of one direction waits on a class of the other except
through storage that is reserved.

Models
------

The Murphi models below, checked with rumur, cover the protocol. ``make
model`` runs each of them in every configuration below, and each
configuration must finish in under five minutes on eight cores with no
error, assertion, invariant failure or deadlock. ``MODEL_THREADS`` limits the checker's threads and
``MODEL_CONFIGS`` picks configurations by name.

The message model (``model/msg.m``) has three caches, two lines, one home
and memory. Node 3 is a dead tile in coarse group 1 with tile 2, and group
0 holds caches 0 and 1. The directory has a single way, so each line's
misses take the other's way and victims are frequent. The network delivers
every message in any order. Each channel (requests from a cache for a
line, F messages to an agent for a line, R messages to an agent for a line,
InvAcks as a count, and home and memory channels) holds at most one
message, and sending into a full channel is an error, which also checks
that an agent never has two F messages for one line outstanding. Line 0 is
loaded, stored, upgraded and evicted (silently from S, with PutE and PutM)
by all three caches. Line 1 is only loaded and evicted by one cache.

The AMO and DMA flows are switched on by constants. Caches send AMOs on line
0 from any state, and the home recalls every copy, the requester's own
included, takes the line from the owner's RecallData or from a MemRead of
its own, writes the new value and answers AmoResult. An I/O port sends
ReadOnce, WriteLine and WritePartial, one at a time per line. ReadOnce is
forwarded to an owner, which answers the port from its L2 copy or its
writeback buffer and keeps its state, and is otherwise read from memory
through the home. WriteLine and WritePartial recall every copy, and the
owner's RecallData is discarded by WriteLine and merged by WritePartial when
it is dirty. Data values are counted modulo two, so a write is an increment
of the line's value, and a partial write without dirty data is an increment
done by memory on its own copy. An AMO or DMA write that misses takes the
way, and the entry ends invalid. Three more constants say which of the
three requests the port may send (``IOP_READS``, ``IOP_LINE_WRITES`` and
``IOP_PARTIAL_WRITES``).

It checks:

* single writer (at most one E or M copy, and no S copy beside it),
* every valid copy holds the last value written to its line (two data
  values, with a store changing the value),
* an AMO is applied to the last value written, and ReadOnce returns it,
* memory holds the last write whenever no cache owns the line and no
  transaction is open on it,
* every message is expected by its receiver (the "x" cells above are
  assertions),
* deadlock: a drain rule stops all new L2 activity, and the model must then
  reach the state with no transaction open, so a transaction that cannot
  finish shows as a deadlock.

The home pipeline model (``model/pipe.m``) runs the home slice cycle by
cycle with three trackers, two line buffers (one of them the last), one set
with one way and two lines. Each step is one clock. The environment offers
at most one request per cycle at the head of the ejection VC (GetS, GetM,
or a PutM from the owner or a stale one), completes at most one active or
victim tracker per cycle, and can inject a transient single-bit error, a
stuck bit that shows on every later read, or one double-bit error. It
checks that no two trackers ever work on one line, that a decision never
misses a line whose copies still exist (which is what a younger request
that missed an older victim would do), that line buffers are conserved, and
that once requests stop the home drains. While no transaction is waiting
on the environment, some tracker must start or retire at least once every
11 cycles, which catches replay loops as well as deadlock.

The two-socket model (``model/sock.m``) has two sockets with two caches
each, one global home with memory in socket 0, and the proxy agent and the
proxy home between them. Both lines are homed in socket 0, so socket 1's
caches reach them only through the proxy home. The global home and the
proxy home each have one way, so a miss on one line takes the other's way,
and victims occur at both levels. The agents, the global home and the
channels inside each socket are those of the message model, with sharer
sets instead of pointers. The proxy agent is node 2 of socket 0, and the
remote-socket bit is that node's sharer bit. The link hands over REQ and
RSP messages in the step that sends them, and the snoop queue entry of the
one slice waits for a step of its own before the proxy home takes it. The
proxy home has one snoop tracker, and the proxy agent has one tracker per
line plus a flag for a tracker that waits for RemoteUnblock.

With ``AMO_CACHES1`` set, caches of socket 1 send AMOs on line 0, and
every one goes over the link. The global home recalls every copy, the
remote socket's included, takes the line from the owner's RecallData or
from memory, and answers AmoResult, which comes back as RemoteAmoResult.

With ``RESETS`` set, socket 1 can reset at any step while the link is up.
Its caches, its proxy home and every message on the link are lost, the link
goes down, and the rules of `Link down and reset`_ close what waited on it.
When the global home gets NoCopy, the model takes memory's value as the
line's value from then on, which stands for the logged loss of a dirty
line.

With ``DROPS`` set, the link can go down at any step while both sockets
run. Socket 1 keeps its copies until the flush, but they no longer count
at the global home, so the model marks them as copies of the old link and
forgets their data. The proxy home gives each waiting remote transaction
its error completion, frees each give-up and flushes its directory through
the victim path. In both cases an error fill is installed in the state it
grants (S for a GetS, M otherwise) with undefined data, as the L2 does. The
proxy home keeps the line busy after the Unblock, takes the copy back with
Inv or an owner Recall, drops the answer and only then retires, and a PutM
of that copy waits behind it and is taken as stale.

The close ends only when the flush is done, no snoop, victim or give-up
is left, and every error completion given during the close has taken its
copy back and retired. A request that arrives after that still gets its
error completion at once, and the link can come up while the copy is on
its way out. Its line stays busy until the transaction retires, so every
later request and snoop for the line waits behind it. The model takes
LINK_STATUS.STATE of socket 1 to read UP only while the link is up and no
such transaction is open, counting its fill, Unblock and take-back, and
the L2s of socket 1 send requests only while STATE reads UP. A remote transaction whose line has a snoop still recalling
local copies gets its error completion only after the snoop has ended,
because the close's completion is a replay and a replay that finds a snoop
running on its line sleeps until the snoop ends.

It checks single writer across both sockets among the copies that count
(no error fill and no copy of the old link), single writer inside each
socket among all copies but an error fill whose transaction is still open,
that no copy of the old link is left once the link is up, that an error
fill is left at link up only while its own transaction is open, that no
L2 of socket 1 holds an error fill and none is on its way while STATE
reads UP, and that
the proxy home serves no request or snoop for a line while an error fill of
it is installed. It also checks that every valid copy holds the last value
written (the data of an error fill is never compared), that memory holds
the last write whenever no socket owns the line and no transaction is open
on it, and that every message is expected by its receiver (the "x" cells
are assertions, and NoCopy is one before the first reset or drop). The
drain rule of the message model also lets the link come back up, so a
transaction that a lost link leaves open shows as a deadlock.

A store of socket 1 that hits while STATE reads UP counts as a write even
on an error fill, so the data checks fail if a take-back drops it. With
STATE reading UP as soon as the link is up, ``sock_line1_reset`` and
``sock_line1_drop`` fail the check on STATE within a few hundred states: a
request taken by the proxy home after the close gets its error fill, and
the link comes up with that fill still on its way. With that check also
removed, an L2 then stores to the error fill of a GetM and the take-back
drops the store, and the check that memory is current fails.

With the take-back taken out, the model finds both faults that the error
fills caused. In ``sock_line1_drop`` a GetS sent just before the drop gets
its error completion during the close, its S fill outlives the retired
transaction, and the invariant on error fills at link up fails. With the
take-back left out for Upgrade alone, an Upgrade of a sharer closed by the
drop installs M, and the flush's Recall without the ``owner`` bit reaches
that copy and fails the agent's assertion "non-owner Recall to an owner"
(with the check on requests served beside an error fill removed, which
otherwise stops the run first).

To see that the model reaches its new paths, each of 17 points was made
an error in a copy of the model and checked with one storing cache per
socket, with two lines or resets where the point needs them. Every one was
reached: NoCopy at the global home, a snoop served from a give-up buffer, a
snoop against a waiting first pass and against a Downgrade, a snoop that
waits, a stale Downgrade, RemoteGrant, an Upgrade answered with RemoteData,
a proxy victim's give-up, a global home victim that recalls the remote
socket, a request from a restarted socket named as owner, an error
completion, a tracker closed by the link going down, the PutE recall, a
FwdGetS snoop served by a local forward, a remote AMO whose Recall snoop
emptied the proxy entry while the AMO waited, and NoCopy for an AMO's owner
Recall. For the error fills and the link drop, 19 more points were checked
in the same way in the reset and drop configurations, and every one was
reached. Among them are the take-back of an error fill by Inv and by owner
Recall, a PutM of an error fill, the close's error completion of a waiting
GetS, GetM and Upgrade and of one that waited for a snoop, and the flush of
an owned and of a shared entry. Three more points were reached for the
close's end: the link coming up with an error completion open (in the reset
and the drop configurations), a snoop taken with the link up that waits
behind such a transaction (in both), and an owner take-back that ends with
the link up (reset).

The proxy home pipeline model (``model/sock_pipe.m``) runs the proxy home
of one socket cycle by cycle. It is written beside the home pipeline model
and keeps its stages, its cycle 1 and cycle 4 matches, its row bypass and
its one-cycle read wait, with one set of one way and two lines. It has three
request trackers, one snoop tracker and three line buffers, the last of
which only a snoop may take. Each tracker has its own fill line, as in the
specification, so the model needs no fill RAM.

Each step is one clock. The environment offers at most one request per
cycle at the head of the ejection VC (GetS, GetM, Upgrade, or a PutM from
the owner). In the same cycle it either completes one running local
transaction or acts as the global home of both lines. As the global home it
can answer a remote request (E or S for a GetS, Grant or Data for an
Upgrade, Data for a GetM), acknowledge a give-up, or send a snoop. A snoop
either ends the socket's permission (Inv, FwdGetM or Recall) or leaves it S
(FwdGetS). The global home keeps its own rules, so it

* answers a remote request or takes a give-up only while no snoop of that
  line is open,
* sends a snoop only while it records the socket as holding the line, no
  other snoop of that line is open and no answered remote request of the
  line waits for its RemoteUnblock,
* holds one SNP credit per snoop tracker,
* records the socket's permission from its grants, from each snoop answer
  and from each give-up, and takes a give-up that no longer matches the
  record as stale and only acknowledges it.

It checks that

* local copies never exceed the socket's permission (a local owner only
  while the socket holds E or M, a local sharer only while it holds S or
  more), which is single writer across the two sockets,
* the global home never gets a request from the socket that it records as
  the owner, which is what a new request that overtakes the socket's own
  give-up looks like,
* a line has at most one running local transaction, at most one remote
  request and at most one give-up,
* the directory never misses a line whose copies still exist,
* a second pass never finds a local owner, and a RemoteGrant only reaches
  an entry that still has local sharers,
* line buffers are conserved across trackers and give-ups,
* once requests and snoops stop, the proxy home starts or retires some
  tracker at least once every 11 cycles whenever the global home has
  nothing left that it could answer, which catches a snoop stuck behind a
  transaction that waits on it.

Cover statements name the cases that every configuration must reach, and a
configuration in which one is not reached fails. They are a snoop served
while a request of its line waits remote, a snoop cut in ahead of a sleeping
request, a snoop that meets a give-up, a held request, an owned victim, and
in the Upgrade configuration an Upgrade that a snoop overtook and that gets
Data.

The first table gives the states and time of every configuration but the
proxy home pipeline model's, which follow in a table of their own.

.. list-table::
   :header-rows: 1
   :widths: 50 16 14

   * - configuration
     - states
     - time (s)
   * - message model, one pointer (``msg_ptr1_line1_cache0``)
     - 4,607,452
     - 132
   * - message model, two pointers (``msg_ptr2_line1_cache0``)
     - 4,095,412
     - 80
   * - message model, AMOs from caches 0 and 1, cache 2 loads only
       (``msg_amo_two``)
     - 4,588,848
     - 93
   * - message model, DMA on line 0, line 1 idle (``msg_dma_line0``)
     - 2,164,784
     - 36
   * - message model, DMA on line 0, victims, cache 0 stores, ReadOnce
       only (``msg_dma_victim_read``)
     - 1,823,820
     - 33
   * - the same, WriteLine only (``msg_dma_victim_line``)
     - 3,352,672
     - 58
   * - the same, WritePartial only (``msg_dma_victim_partial``)
     - 3,411,424
     - 73
   * - home pipeline model, three trackers, two line buffers
       (``pipe_trk3_buf2``)
     - 3,223,324
     - 96
   * - two-socket model, one line, both caches of socket 1 and one of
       socket 0 store (``sock_line1``)
     - 988,508
     - 44
   * - the same the other way round, two caches of socket 0 against one of
       socket 1 (``sock_line1_home2``)
     - 1,060,408
     - 51
   * - as ``sock_line1``, with resets of socket 1, and the cache of
       socket 0 only loads (``sock_line1_reset``)
     - 2,424,488
     - 108
   * - two-socket model, two lines, one storing cache per socket on line 0,
       line 1 loaded by socket 1 (``sock_line2``)
     - 2,549,924
     - 121
   * - as ``sock_line1``, both caches of socket 1 also send AMOs
       (``sock_amo``)
     - 1,914,576
     - 91
   * - one line, resets of socket 1, cache 0 of socket 1 stores and sends
       AMOs, cache 1 loads (``sock_amo_reset``)
     - 3,956,772
     - 176
   * - one line, link drops, cache 0 of socket 1 and the cache of socket 0
       store, cache 1 of socket 1 loads, no new requests while the link is
       down (``sock_line1_drop``)
     - 6,173,036
     - 247

The times are for the check alone. The one-socket rows come from one run
of ``MODEL_THREADS=3 make model``, with the checker held to three
threads on six cores of a machine that other jobs
kept at a load average of 5 to 13 on its eight cores. Every configuration
passed, and the whole run took 25 minutes, generating and compiling
included. The two-socket rows come from a later run of the two-socket
configurations alone (``MODEL_THREADS=3`` and ``MODEL_CONFIGS=^sock``,
with no core limit, at a load average of 7 to 31), in which all ten passed
in 16 minutes. The three proxy home pipeline configurations gave the state
counts of their own table there, in 61 to 72 seconds. The seven rows of
the two-socket message model were taken again after it gained the check on
STATE, with ``MODEL_THREADS=2`` and ``MODEL_CONFIGS='^sock_(line|amo)'``
at a load average of 12 to 40, one configuration at a time, and all seven
passed. In that run ``sock_line1_reset`` with the cache of socket 0
storing passed 6,800,172 states in 321 seconds, past the script's limit,
so it runs with that cache loading only. Its stores across a loss of the
link are checked in ``sock_line1_drop``. An earlier run of
the first eight rows with two threads, at a load average of 34 to 50, took
88 to 258 seconds for each and 29 minutes in all, inside the script's limit
of five minutes but without much margin.
With all eight cores on a quiet machine, the first two rows and the
pipeline model took earlier between 23 and 36 seconds.

The proxy home pipeline model was timed in a separate run, below, also
with ``MODEL_THREADS=3 make model``, the checker held to three threads on
six of the eight cores while other jobs kept the load average near 11.
Every configuration of ``make model`` passed in that run, and the whole run
took about 17 minutes.

.. list-table::
   :header-rows: 1
   :widths: 50 16 14

   * - configuration
     - states
     - time (s)
   * - proxy home pipeline, GetS, GetM and owner Puts on line 0, loads on
       line 1, snoops on line 0 (``sock_pipe_puts``)
     - 1,336,174
     - 71
   * - the same with Upgrades instead of owner Puts
       (``sock_pipe_upgrades``)
     - 1,532,530
     - 78
   * - GetS and GetM on line 0, loads on line 1, snoops on both lines, no
       FwdGetS on line 1 (``sock_pipe_snoops``)
     - 1,692,452
     - 101

What the models leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

The message model checks the AMO and DMA flows only in the reduced
configurations of the table. With AMOs and DMA together the model passed 6
million states, and DMA with two storing caches and victims passed 8
million, without finishing in five minutes on the shared machine, so AMOs
and DMA never run in one configuration, the AMO configuration lets only two
caches store and send AMOs, and the DMA configurations either leave line 1
idle (no victims) or let only cache 0 store. The I/O port uses line 0 only,
and the models use one sharer pointer for these flows.

With victims and cache 0 storing, the port's three requests together gave
6.7 million states in ``make model`` before the split, and the two writes
alone 5.2 million (one run of the same configuration with ``IOP_READS``
false, outside ``make model``), which is too many for the time limit on a
loaded machine. Each configuration with
victims therefore lets the port send one request type, so ReadOnce,
WriteLine and WritePartial each meet victims, but never in the same run.
The port has only one request open per line in any case, so no two of them
can overlap. What the split loses is a sequence of different types on the
line in one run, for example a ReadOnce that reads memory right after a
WriteLine has left the entry invalid. The configuration with line 1 idle
still sends all three.

Byte masks are not modelled: a partial write changes the whole value, which
is enough to tell a merge with the owner's dirty data from a write over
memory. The model also leaves out the error responses, the L2 port
handshakes (a fill and its Unblock are one step) and the network's finite
buffers, whose deadlock freedom rests on the argument above rather than on
the model. With one pointer, S1 entries are not reachable (two sharers
already make the entry coarse), so the Grant path of Upgrade is covered by
the two-pointer configuration. Line 1 is restricted because all three
caches on both lines give more than 30 million states. Line 1's misses
still take line 0's way in every state of line 0, which is where the victim
races are. Which cache uses line 1 makes no difference, because an agent
shares nothing between lines in the model, and all three choices give the
same state count.

The pipeline model leaves out Upgrade, PutE, the DMA requests and AMO
(their resource needs are those of GetM and PutM), the second bank (with one
set every write stalls the next read, the worst case), and the message
exchanges behind each transaction, which it replaces by a completion at an
arbitrary later cycle. With three trackers and two line buffers it cannot
build the case where sleeping data-carrying requests hold every buffer but
the last, which needs at least four trackers. With four trackers the
model passed 15 million states without finishing in five minutes. The
reservation of the last buffer rests on the argument in `Home pipeline`_.

The two-socket model leaves out the DMA requests and their link forms
(RemoteReadOnce, RemoteWriteLine, RemoteWritePartial and FwdReadOnce as a
snoop), AMOs from socket 0 and the AMO's error cases. At the global home
the DMA requests are the one-socket requests of the proxy agent, and at the
proxy home their only new step is the global home's Recall of the remote
socket, which the model checks for AMOs and victims. It also leaves out coarse entries (the remote-socket bit sits
beside the pointers and the vector, and the model keeps it as one more
sharer), memory errors, link credits and delays, a second slice (so the
rule of one open snoop per slice never meets another slice), more than one
snoop tracker, and the tracker and fill line counts. Tile K-1's own agent
is not modelled beside the proxy agent. The model's requesters are
distinct nodes, so it cannot show the mix-up of design review row 13,
which rests on the unit field alone.

The proxy agent holds one request per line. A request that overtook a
give-up would therefore fail the assertion "second remote request for one
line" instead of showing the stale Put of design review row 14, and the
model checks the hold rule in that form.

Only socket 1 resets, and the link drops only while it is up. A reset of
the home socket is not modelled, but to socket 1 it looks like a link drop.
Across a drop the model checks the copies of socket 1 only inside their
socket until the link is up again, because `Link down and reset`_ explains
why the rules do not keep them coherent with socket 0 meanwhile. The proxy
agent does not hand back a grant made after the link went down, and its
tracker closes with Unblock as after a reset. Socket 0's proxy home never
holds a line, so its own close and flush are not reached.

STATE is modelled for socket 1 only, as a condition on the link and the
proxy home's trackers. The model decides each proxy home request in one
step, so the register's cycle-by-cycle terms (a request in cycle 4 or 5)
are not in it and rest on the proxy home testbench. The credit fields of
LINK_STATUS and the time STATE takes to read UP are not modelled, and the
model has no load that hits, so only stores are gated on STATE.

``sock_line1_drop`` lets only cache 0 of socket 1 store, and no L2 sends a
new request while the link is down. Requests sent before the drop still
arrive during it, some of them after the close has ended, and get their
error completions. With both caches of socket 1 storing, the model passed
6.06 million states in 300 seconds without finishing, and with new
requests while the link was down it passed 5.66 million states in 300
seconds without finishing (both outside ``make model``, run side by side
with two threads each). Error completions of new requests while the link
is down are checked in the reset configurations, where the proxy home holds
no entry of the old link, and there the link also comes up while one of
them is open, with STATE reading TRAINING until it ends. AMOs never meet a
link drop.

Each configuration limits which caches use each line. With all four caches
on line 0 and one storer per socket, the model passed 4.49 million states
in 298 seconds without finishing, and with one cache per socket on both
lines it passed 8.88 million states in 297 seconds (both outside ``make
model``, with three threads on the shared machine). So ``sock_line1`` and
``sock_line1_reset`` give socket 1 both caches, both storing, against one
cache of socket 0 (storing in ``sock_line1``, loading in the reset run), ``sock_line1_home2`` turns that round, and
``sock_line2`` gives each socket one storing cache on line 0, with line 1
loaded by socket 1 alone. Line 1's misses at the proxy home take line 0's
way, and its remote requests take line 0's way at the global home, so
victims happen at both levels. What the split loses is a race between two
caches of one socket and two of the other in one run. Resets run on one
line only, because ``sock_line2`` with ``RESETS`` set passed 3.27 million
states in 129 seconds with 180,000 states still queued, and we stopped it.
So a reset never meets a proxy victim or a global home victim in the model.
``sock_amo`` adds AMOs to ``sock_line1``, and ``sock_amo_reset`` adds them
to a reset configuration in which cache 1 of socket 1 only loads.

The proxy home pipeline model has three request trackers, one snoop tracker
and three line buffers, against the specification's 52, 4 and 8. Three
request trackers are the fewest with which a chain, a victim and the intake
rule all occur, and three line buffers are the fewest that give every tier
of the binding rule a buffer of its own. With one snoop tracker, two snoops
never compete for the last buffer.

The pipeline model is split three ways to keep each configuration inside
five minutes. With GetS and GetM alone on both lines and every snoop on
both, it passed 3.6 million states without finishing in five minutes on the
shared machine (one run outside ``make model``), so line 1 is only loaded in
every configuration. The two lines still take each other's way, and a load
can be granted E, so owned victims of both lines, whose RemotePutM the hold
rule is about, occur in all three. Owner Puts and Upgrades never run in one
configuration, and only ``sock_pipe_snoops`` snoops line 1, with the snoops
that end the socket's permission but no FwdGetS. Stale Puts are left out,
since the proxy home treats them as a slice does.

The pipeline model also leaves out PutE and its owner Recall, AMO,
ReadOnce, WriteLine and WritePartial (their first pass is a remote request
with no local action, like a GetM, and their second pass writes no entry),
the FwdReadOnce snoop, bit errors and the held row, the second bank, the
link going down with its error completions and flush, and the messages
behind every local transaction, which it replaces by a completion at an
arbitrary later cycle. It does not know which tile sent a request, so every
Upgrade that finds a shared entry is treated as named by a pointer and goes
remote as RemoteUpgrade. The slice's home pipeline model covers the bit
errors and the held row. The messages, the PutE recall, the link going down
and the data values are the two-socket message model's part.

Decisions the models forced
---------------------------

* An Inv, and a Recall without the ``owner`` bit, are acknowledged in every
  writeback state without touching the buffer (EI_A and MI_A included),
  because a coarse entry can name a tile whose Put the home has already
  taken.
* The cycle 1 match uses the trackers registered at the start of the
  cycle, so a victim chosen at cycle 4 in the same cycle is invisible to it.
  The cycle 4 match is what catches it, and it also covers two replays of
  one line that are in the pipeline together.
* A request whose cycle 1 match names a tracker that retires in the same
  cycle goes straight to replay instead of sleeping behind a tracker that
  no longer exists.
* The directory bypass is taken from the cycle 5 row write into cycles 3
  and 4 and into the held row. With the one-cycle read wait of cycle 2 this
  covers every row a request can miss.
* A replay after a corrected error uses the held row, and the held row has
  one owner at a time.
* An owner Recall is answered with RecallData (RecallAck only in the
  excluded case that neither the L2 nor a writeback buffer has the line).
* The L2 keeps an S line while its Upgrade is outstanding. Without this a
  silent eviction lets a Grant reach a tile with no copy.
* Puts never take a way, and a Put that misses is stale.
* The proxy agent takes a REQ message for a line in a new tracker while an
  older tracker of the line still waits for its RemoteUnblock, because the
  two travel in different link classes. The global home keeps the new
  request asleep behind the line.
* A PutE at the proxy home takes the line from the agent's writeback buffer
  with an owner Recall before RemotePutE leaves, because a snoop that
  crosses the RemotePutE must be served with data.
* A local GetS that finds a local owner always sends a Downgrade, clean or
  dirty, and only after both the CopyBack and the Unblock are in. A snoop
  waits behind the local part and then meets a plain give-up.
* A FwdGetS snoop is served by a local FwdGetS whose ``req`` is the proxy
  home. The owner's Data and CopyBack both come to the proxy home, and the
  answer is one CopyBack with the line, which the proxy agent turns into
  Data for the requester and CopyBack for home. With one message a reset
  can lose the whole answer but never half of it.
* The proxy agent keeps a snoop queue entry until its answer has come back,
  so it can answer every open snoop when the link goes down.
* NoCopy answers only forwards and owner Recalls. Inv and a Recall without
  ``owner`` get their usual answers, which are right for a socket without
  the line.
* NoCopy leaves the remote-socket bit of an S entry as a stale sharer, so
  the entry is written once per transaction as before.
* A request from the remote socket that finds the entry naming that socket
  as owner is served from memory and logged, because the socket must have
  lost the line in a reset.
* The link comes up only after the proxy agent has closed every tracker and
  snoop of the old link.
* A remote request binds the fill line of its own tracker, addressed by
  the tracker number. The pipeline model has one fill line per tracker, and
  the specification keeps that instead of a shared pool.
* The last free line buffer is kept for snoops. A request binds at intake
  only while three are free and a CopyBack or owned victim in cycle 4 only
  while two are free, which the pipeline model checks with three buffers.
  The message model's one line of storage per snoop tracker is this rule
  with one snoop tracker.
* A snoop is matched against the trackers only in cycle 4. A snoop that is
  younger in the pipeline does not make an older request of its line sleep,
  because the snoop's own cycle 4 sees that request.
* A request that sleeps in cycle 4 goes behind the youngest tracker of its
  line other than its own followers, so two trackers never sleep behind
  each other.
* A snoop waits only behind a transaction running locally, and it goes
  right behind that transaction, ahead of the trackers that were asleep
  behind it. It passes a tracker that waits for its remote response and a
  request held for a give-up. This is the rule of `Snoops`_, which the
  message model checks at the level of one tracker per line.
* A request that would go remote is held while a give-up of its line is
  pending. The decision is made in cycle 4, where the request knows whether
  it goes remote, so local requests for the line go ahead.
* A miss takes its way in its first pass and writes it invalid with its own
  tag, so the way stays busy through the remote wait and the second pass
  finds it by the tag.
* RemoteUnblock is sent only after the requester's local Unblock. A
  variant of the two-socket model that dropped this order also
  passed one configuration, so the models do not force it. We keep it
  because the global home then never sends a snoop that could overtake the
  local fill.

Counterexamples
---------------

Every counterexample found while building the models is listed, with the
fix taken. Each one that is not a modelling slip becomes a directed test
with the name given here. The faulty variants were made by changing one
rule of a passing model, and they are not part of ``make model``.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - test name
     - sequence
     - fix
   * - agent_inv_to_acked_wb
     - Cache 0 gets X in E and evicts (PutE, EI_A). Home takes the PutE and
       sends PutAck, which is still in flight. Cache 1 gets E, cache 2's
       GetS makes the entry coarse with group 0 set, cache 1 upgrades, and
       the GetM path sends Inv to cache 0, which is still in EI_A.
     - The agent acknowledged only Invs it expected. An Inv (and a Recall
       without ``owner``) is now acknowledged in every writeback state,
       leaving the buffer alone.
   * - home_coarse_upgrade_grant
     - Caches 0 and 2 share X (coarse) and both send Upgrade. Cache 2's is
       served and invalidates cache 0. Cache 1's GetS makes X coarse with
       group 0 set. Cache 0's Upgrade meets group 0 set and, in the faulty
       variant, gets Grant with no copy.
     - Only a pointer naming the requester earns a Grant (design review 1).
       The variant fails "Grant after the copy was invalidated" and then
       single writer.
   * - agent_recall_stale_wb
     - Cache 0 holds X in M with v0 and evicts (PutM, MI_A). Home takes the
       PutM, writes v0 and sends PutAck, which is still in flight. Cache 2
       gets X, writes v1 and evicts, and cache 1's GetS is served from cache
       2's buffer, so the CopyBack writes v1 and the entry is coarse with
       both groups set. A miss on line Y takes X's way, and its Recall
       without ``owner`` reaches cache 0, still in MI_A.
     - In the faulty variant the buffer answers with dirty RecallData and
       memory goes back to v0. A Recall without ``owner`` never reads a
       writeback buffer.
   * - home_dead_tile_ack
     - Cache 2 (group 1 with dead node 3) and cache 0 share X, coarse with
       both groups set. Cache 1's GetM counts node 3 and waits for an InvAck
       that never comes.
     - The count and the Inv sequencer skip dead tiles. The variant
       deadlocks.
   * - agent_upgrade_after_silent_evict
     - With two pointers, cache 0 holds S, sends Upgrade and silently drops
       the line. Home still names cache 0 and sends Grant.
     - The L2 keeps an S line while its Upgrade is outstanding.
   * - agent_inv_keeps_upgrade_copy
     - With two pointers, caches 0 and 2 share X (S2) and both upgrade.
       Cache 0's Upgrade is served with Grant and Inv to cache 2, whose
       pending Upgrade in the faulty variant keeps its copy. Cache 0 fills
       M while cache 2 still holds S.
     - An Inv or Recall reaching a pending Upgrade invalidates the copy
       and turns the Upgrade into a GetM. The variant fails single writer.
   * - home_pute_waits_memack
     - Cache 0 evicts E with PutE, and home waits for a MemWriteAck that no
       MemWrite will produce.
     - PutE retires at once (design review 7). The variant deadlocks.
   * - home_put_miss_allocates
     - Cache 2 evicts X from E (PutE, EI_A). Before home takes the PutE, a
       miss on line Y takes X's way and the owner Recall is served from the
       buffer. The PutE then misses, and in the faulty variant it takes the
       way back from Y, whose owner is still waiting for its data, so the
       owner Recall for Y finds no copy.
     - Puts never take a way.
   * - home_copyback_unwaited
     - Home frees the line after Unblock without waiting for the CopyBack,
       which then reaches a tracker that no longer expects it.
     - A FwdGetS transaction waits for both Unblock and CopyBack.
   * - home_victim_same_cycle
     - Pipeline model. A tracker for line 1 retires at the start of a
       cycle. In that cycle a replayed GetS of line 0 takes line 1's way at
       cycle 4, reusing the released tracker as victim tracker, while a
       GetS of line 1 is matched at cycle 1 against the registered trackers
       and finds none. Without the cycle 4 match both trackers work on
       line 1.
     - The cycle 4 match (design review 4).
   * - home_held_row_replay
     - Pipeline model. A stuck bit makes every read of the set show a
       single-bit error. Without the held row the request replays forever.
     - The replay takes the held row instead of reading the RAM.
   * - home_intake_one_free
     - Pipeline model. With requests taken while one tracker is free, a
       GetS needing a victim sleeps while the other trackers sleep behind
       it, and nothing can retire.
     - Intake needs two free trackers (design review 3).
   * - home_match_retiring_tracker
     - Pipeline model. A request's cycle 1 match names a tracker that
       retires in the same cycle, so it sleeps behind a tracker that will
       never wake it.
     - The new tracker goes straight to replay.
   * - home_match_self_reuse
     - Pipeline model. A request's cycle 1 match names a tracker that
       retires in the same cycle, and that tracker is the one allocated to
       the request, which would then sleep behind itself.
     - Whether the matched tracker retired is decided before the new
       tracker is allocated, and the request then goes to replay.
   * - pipe_request_encoding (modelling slip)
     - Pipeline model, a modelling slip. The request choice ranged over
       twice the encodings, so a line number out of range was offered.
     - Range corrected.
   * - variant_slips (modelling slip)
     - Slips in the faulty variants themselves (an acknowledgement count
       range too narrow for the dead-tile variant, a PutE variant reading
       data a PutE does not carry, a coarse Grant variant reading the
       pointers of a coarse entry).
     - Each variant was corrected until it failed for the reason it was
       built to show.
   * - recall_undefined_req (modelling slip)
     - Message model, a modelling slip. The agent read the ``req`` field
       of every F message, and a Recall has none.
     - ``req`` is read only for forwards and Invs. In the RTL a Recall's
       ``req`` is zero and ignored.
   * - readonce_late_check (modelling slip)
     - Message model, a modelling slip. The I/O port compared its ReadOnce
       data with the line's last write when the data arrived, but an owner
       in M keeps storing after it has answered the forward.
     - The value is checked where it is read, at the owner or at home for
       a memory read.
   * - home_amo_dirty_owner
     - Faulty variant. Cache 0 gets X in M and stores v1. Cache 1 sends an
       AMO on X. Home recalls cache 0 with ``owner``, and in the variant it
       also reads memory and applies the AMO to the memory value v0.
     - The AMO takes the line from the owner's RecallData. The variant
       fails "AMO applied to a stale line". The test checks that cache 1's
       AmoResult holds v1 and that memory then holds the AMO applied to v1.
   * - home_partial_dirty_owner
     - Faulty variant. Cache 1 gets X in M and stores v1. The I/O port
       sends WritePartial on X. Home recalls cache 1, which answers with
       dirty RecallData, and in the variant home writes the new bytes over
       memory (v0) with the mask and drops the dirty data.
     - Dirty RecallData is merged under the mask and written as a full
       line. The variant fails "memory is current when no cache owns the
       line". The test checks that memory holds v1 with the new bytes.

Two-socket counterexamples
~~~~~~~~~~~~~~~~~~~~~~~~~~

The two-socket model found the counterexamples below. Each has a test on
the two-socket top-level testbench (``dv/sock/tests.list``), which sweeps
the start offsets of the sequence. Those that fail on the design as it
stands are listed in ``dv/known_issues.list``.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - test
     - sequence
     - fix
   * - sock_agent_tracker_per_line (modelling slip)
     - Two-socket model, a modelling slip. Socket 1's cache 0 gets X in M
       through the proxy home, fills and evicts at once. The RemotePutM
       reaches the proxy agent before the RemoteUnblock of the GetM, and
       the model's one tracker per line was still taken.
     - The proxy agent's wait for RemoteUnblock became a flag of its own.
       The RTL takes the give-up in a new tracker (see the decisions
       above).
   * - sock_snoop_meets_remote_wait
     - Faulty variant. Socket 1's cache 1 gets X in E remotely, and socket
       0's cache 0 loads it, which leaves socket 1 in S. Socket 1's cache 0
       loads X, and its RemoteGetS waits at the global home behind cache
       0's Upgrade, whose Inv snoop reaches the proxy home. In the variant
       the snoop waits behind the RemoteGetS.
     - A snoop is served at once against a transaction that waits on the
       link. The variant deadlocks. The test checks that the Upgrade
       completes and the RemoteGetS then gets data.
   * - sock_link_down_open_snoop
     - Faulty variant. Socket 1's cache 0 sends GetM for X, which the
       global home grants to the remote socket from memory. Socket 1
       resets, the proxy agent closes the tracker with Unblock, and socket
       0's cache 0 then loads X, so home sends FwdGetS to the remote
       socket while the link is down. In the variant the proxy agent does
       not answer it (design review 17).
     - The proxy agent answers open snoops with NoCopy, and home reads
       memory. The variant deadlocks. The test checks that the load
       completes with memory's value and that the line is logged.
   * - sock_restart_snoop_nocopy
     - Faulty variant. As above, but the link comes up again before the
       FwdGetS leaves, so it reaches the restarted proxy home, which has no
       entry for X. In the variant it treats the snoop as unexpected.
     - A proxy home answers NoCopy for a line it does not hold. The test
       checks the load's value, the log and that no unexpected-message
       error is raised.
   * - sock_restart_owner_request
     - Faulty variant. Socket 1 gets X in M and resets, the link comes up
       again, and socket 1's cache 0 sends GetS for X. The global home
       still names the remote socket as owner, and in the variant it
       rejects the request as one from the owner.
     - The request is served from memory and the line logged. The test
       checks that socket 1 then reads memory's value.
   * - sock_pute_snoop_cross
     - Faulty variant. Socket 1's cache 0 gets X in E remotely and evicts
       with PutE. In the variant the proxy home sends RemotePutE at once,
       holding no data. Socket 0's cache 0 loads X before the RemotePutE
       reaches home, and the FwdGetS snoop finds the give-up with no data.
     - The proxy home recalls the line from the agent's writeback buffer
       before RemotePutE. The variant fails "snoop for data the socket does
       not hold". The test holds the REQ class of the link so that the
       snoop crosses the RemotePutE.
   * - sock_local_gets_downgrade
     - Faulty variant. Socket 1's cache 0 gets X in M remotely, and cache
       1's GetS is served locally by FwdGetS, which leaves both in S. In
       the variant no Downgrade follows, so the global home still names
       the remote socket as owner, and socket 0's cache 0 load sends it a
       FwdGetS that finds an S entry and no data.
     - The CopyBack is passed on as a Downgrade. The variant fails "snoop
       for data the socket does not hold". The test checks that socket 0
       reads the value written in socket 1.

The proxy home pipeline model found the counterexamples below. Three faulty
variants were made by switching off one rule of a passing model with its
constant (``HOLD``, ``SNOOP_PASSES_REMOTE`` and ``SNOOP_CUTS_IN``), and they
are not part of ``make model``. The tests are planned in the same way as
those above.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - test
     - sequence
     - fix
   * - sock_downgrade_then_remote_gets
     - Faulty variant without the hold. Tile A's GetM for line 0 goes remote
       and gets M. Tile B's GetS is forwarded to A, and A's CopyBack turns
       into a Downgrade. Tile C's GetS then finds the entry S and goes
       remote at once, and the global home takes it before the Downgrade,
       from the socket that it still records as the owner.
     - Requests that would go remote are held until the give-up's RemoteAck
       (design review 14).
   * - sock_victim_then_remote_gets
     - The same fault, found by an earlier build of the model. A GetS for
       line 1 goes remote and gets E. A GetM for line 0 misses and takes
       line 1's way, and the owned victim's RecallData turns into a
       RemotePutM. A new GetS for line 1 misses and goes remote at once,
       ahead of the RemotePutM.
     - As above.
   * - sock_snoop_passes_remote
     - Faulty variant in which a snoop waits for every tracker of its line.
       Line 0 is shared in the socket, and a tile's GetS goes remote. The
       global home's Inv for line 0 then arrives and sleeps behind that
       GetS, while the global home answers the GetS only after the Inv. The
       variant deadlocks.
     - A snoop passes a tracker that waits for its remote response.
   * - sock_snoop_cuts_in
     - Faulty variant in which a waiting snoop goes to the tail of its line.
       A tile owns line 0, and another tile's GetS is forwarded locally while
       a third tile's GetS sleeps behind it. The global home's Inv for line
       0 sleeps behind the second GetS. The first GetS retires into a
       Downgrade, and the second finds the entry S, would go remote, and is
       held for the Downgrade's RemoteAck, which the global home sends only
       after the Inv's answer. The variant deadlocks.
     - A waiting snoop goes right behind the running transaction, ahead of
       its followers, and is served from the Downgrade's buffer.
   * - sock_snoop_behind_request_in_pipe
     - A GetS for line 0 is in the pipeline with a second GetS for line 0
       asleep behind it, and an Inv for line 0 issues right behind the
       first. At cycle 4 the first GetS counted the younger Inv as a running
       tracker and went to sleep behind the second GetS, which slept behind
       it, so neither woke.
     - A younger snoop does not count in a request's cycle 4 match, and a
       request that sleeps there never goes behind its own followers.
   * - sock_pipe_own_way (modelling slip)
     - A snoop left line 0's way invalid with its tag. When a GetS for line
       0 then replayed and missed, the model took the GetS asleep behind it
       as a tracker that held the way, and the GetS slept for a way forever.
     - An invalid way that carries the request's own tag is free to it. In
       the RTL a way is busy only when a tracker records it as held.
   * - sock_pipe_undefined_reads (modelling slip)
     - The model read the line of free trackers in two checks.
     - Each check looks at a tracker's line only when the tracker is busy.
