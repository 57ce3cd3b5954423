Multi-socket bridge microarchitecture
=====================================

``cz_sock`` joins two sockets, each a whole Carrizozo-DIR fabric, over the chip-to-chip link
described under "Two sockets" in "Carrizozo-DIR interface specification".
It sits in the tile at node K-1 and has three parts. The link layer
moves flits and credits. The proxy agent stands for the other socket at
this socket's homes. The proxy home is the home of every remote line used
in this socket. The messages and the two-level protocol are in "Coherence
protocol". This document shows how the parts are built and how big they
are. ``cz_sock``, its place in the tile, the changes to other units and
all three parts are built. The figures below that span both sockets are
planned ones unless a test is named for them (see `Verification`_).

::

                                 cz_sock (node K-1)
   +--------------------------------------------------------------------+
   |  proxy home (UNIT_SOCK_HOME)         proxy agent (UNIT_SOCK_AGENT) |
   |  cz_home + cz_dir in proxy mode      48 request trackers           |
   |  56 trackers (4 for snoops)          4 line buffers, data RAM      |
   |  52 fill lines, 8 line buffers       64-entry snoop queue          |
   |     ^ Q      | F, R    ^ R              | Q     ^ F     | R   ^ R  |
   |     |        v         |                v       |       v     |    |
   |  ============== network interface of node K-1 ===================  |
   |                                                                    |
   |  REQ out, SNP in, RSP in,             REQ in, SNP out, RSP out,    |
   |  RSP out (snoop answers,              RSP in (snoop answers)       |
   |  RemoteUnblock)                                                    |
   |            \                                   /                   |
   |             +----------- cz_sock_link --------+                    |
   +-------------------------------|------------------------------------+
                      o_sock_tx_*, i_sock_rx_*, credits

Every transaction on a remote line passes both bridges. A tile's GetS for a
remote line goes to its own socket's proxy home, which sends RemoteGetS over
REQ. The proxy agent of the home socket issues a GetS there as requester
(node K-1, its own unit, its own tracker), collects the Data and any
acknowledgements like an agent, and returns one RemoteData over RSP. The
proxy home then fills the requester in a second pass and sends
RemoteUnblock once the requester's Unblock is in. The home socket's homes
see the other socket as one more requester, and they snoop it through the
proxy agent, whose snoops reach the other socket's proxy home over SNP.

Modules
-------

=====================  =====================================================================
module                 job
=====================  =====================================================================
``cz_sock``            wiring of the three parts, LINK_STATUS and LINK_ERR, error ports,
                       assertions
``cz_sock_link``       link states and CTRL flits, transmit choice, credit counters, receive
                       checks, class demultiplexer, RSP receive buffer
``cz_sock_agent``      REQ intake, line buffers, data RAM, class R intake, class R
                       multiplexer (the agent's ``cz_agent_tx``), REQ credit returns
                       (built)
``cz_sock_agent_trk``  the 48 request trackers, acknowledgement counts, closing and
                       hand-back of late grants (built)
``cz_sock_agent_tx``   request register toward the network, RSP sender, Unblock register
                       (built)
``cz_sock_snoop``      snoop queue, SNP sender, relay of snoop answers to the network,
                       answers from handed-back lines while the link is down (built)
``cz_sock_rr``         round-robin pick of the proxy agent's 48-way choices, in prefix ORs
                       (built)
``cz_sock_home``       ``cz_home`` and ``cz_dir`` in proxy mode, fill RAM, snoop intake, REQ
                       sender, RSP intake, directory flush
``cz_sock_pkg``        link header, classes, message kinds, counts
``cz_sock_agent_pkg``  tracker states, snoop entry and helpers of the proxy agent
=====================  =====================================================================

Link layer
----------

``cz_sock_link`` owns the port pair. Its outputs come from one transmit
register and one credit register, and its inputs go into one receive
register, so the PHY sees only registered signals. The link layer is
built, and its files are these:

=============================  ==============================================================
file                           contents
=============================  ==============================================================
``cz_sock_link.sv``            wiring of the parts below
``cz_sock_link_ctrl.sv``       link states, CTRL flits, spacing and silence counters, error
                               reports
``cz_sock_link_tx.sv``         transmit choice, RSP source grant, line credits, transmit
                               register
``cz_sock_link_credit.sv``     send credits of one class, with the registered credit input
``cz_sock_link_rx.sv``         receive register, rule checks, class demultiplexer
``cz_sock_link_rsp_buf.sv``    RSP receive buffer
``cz_sock_link_ret.sv``        owed and given-out credits of one class, credit register
=============================  ==============================================================

Its ports are the following. Streams are valid/ready/flit triples of
``cz_flit_t`` (the flit port is named like its valid), and the push
streams have no ready, so the part must take the flit.

===================================================  ===  ===================  ==========================================
port                                                 dir  type                 meaning
===================================================  ===  ===================  ==========================================
``LINK_DELAY``                                       par  int                  the PHY's smallest one-way delay, 8
``i_clk``, ``i_rst_n``                               in   logic                clock and synchronous reset
``i_socket``                                         in   logic                socket number strap
``i_sock_bit``                                       in   logic [6]            committed SOCK_BIT
``i_enable``                                         in   logic                LINK_CTRL.ENABLE
``i_train_ok``                                       in   logic                SOCKETS is 2, no SOCK_CFG_ERR, sweep ended
``o_sock_tx_valid``, ``_class``, ``_flit``           out  as the port table    transmit register
``i_sock_tx_credit``                                 in   logic [3]            credits from the far end
``i_sock_rx_valid``, ``_class``, ``_flit``           in   as the port table    into the receive register
``o_sock_rx_credit``                                 out  logic [3]            credit register
``i_req_valid``, ``o_req_ready``, ``_flit``          i/o  stream               REQ from the proxy home
``i_snp_valid``, ``o_snp_ready``, ``_flit``          i/o  stream               SNP from the proxy agent
``i_rsph_valid``, ``o_rsph_ready``, ``_flit``        i/o  stream               RSP from the proxy home
``i_rspa_valid``, ``o_rspa_ready``, ``_flit``        i/o  stream               RSP from the proxy agent
``i_line_credit``                                    in   logic                pulse, the answer of a REQ with data came
``o_req_rx_valid``, ``o_req_rx_flit``                out  push                 REQ to the proxy agent
``o_snp_rx_valid``, ``o_snp_rx_flit``                out  push                 SNP to the proxy home
``o_rsph_rx_valid``, ``i_rsph_rx_ready``, ``_flit``  i/o  stream               RSP kinds 0 to 4 to the proxy home
``o_rspa_rx_valid``, ``i_rspa_rx_ready``, ``_flit``  i/o  stream               RSP kinds 5 to 11 to the proxy agent
``i_req_credit_ret``                                 in   logic                pulse, a request tracker freed
``i_snp_credit_ret``                                 in   logic                pulse, a snoop tracker retired
``o_state``                                          out  ``cz_link_state_e``  DOWN, CLOSING, TRAINING or UP
``i_agent_closed``, ``i_home_closed``                in   logic                that part has nothing open on the link
``o_mismatch``                                       out  logic                LINK_STATUS.MISMATCH
``o_req_credits``, ``_snp_``, ``_rsp_``              out  logic [8]            send credits held, zero outside UP
``o_downs_inc``, ``o_link_err_inc``                  out  logic                pulses for LINK_ERR.DOWNS and LINK_ERRS
``o_err_valid``, ``o_err``                           out  ``cz_err_rec_t``     ERR_LINK, reason in MSG, line 0
===================================================  ===  ===================  ==========================================

Each cycle the transmit side picks one flit. A CTRL flit (LinkInit,
LinkIdle or LinkDown) goes first. Otherwise the three classes take turns
in a rotating order among those that have a flit ready and, for a head,
the credit it needs. Packets of one class are contiguous, but the classes
interleave flit by flit, as F and R do at the network interface. RSP has
two sources, the proxy agent (combined responses) and the proxy home
(snoop answers and RemoteUnblock), which share the class at packet
boundaries under a round-robin grant. A class whose next head has no
credit never holds up another class. When the link leaves UP the proxy
agent withdraws its RSP and SNP offers at once, even in the middle of a
packet, so the transmit side must drop a packet of those streams that it
has started and not finished.

The sender keeps four counters: REQ credits (up to 48), SNP credits (up
to 4), RSP credits (up to 21 at the default delay) and line credits (up
to 4). A REQ head with data (RemoteAMO, RemoteWriteLine,
RemoteWritePartial, RemotePutM, and Downgrade with ``dirty``) needs both a
REQ credit and a line credit. The proxy home gets the line credit back
when the packet's answer arrives on RSP, which is always after the far
proxy agent has emptied the line buffer into its own network.

The receive side checks every flit against the rules of the link port
(credits that this end has given out, head and tail order per class, the
flit count of each kind) and takes the link down on a violation. It then
sends each class its own way:

=====  ==============================================================  ===========================
class  goes to                                                         credit returned when
=====  ==============================================================  ===========================
REQ    a request tracker of the proxy agent, data into a line buffer   the tracker is freed
SNP    a snoop tracker of the proxy home                               the snoop tracker retires
RSP    the RSP receive buffer, then by kind to the proxy home (kinds   the flit leaves the buffer
       0 to 4) or the proxy agent (kinds 5 to 11)
CTRL   the link state machine                                          no credit
=====  ==============================================================  ===========================

Several trackers can free in one cycle, so each class keeps a count of
owed credits and returns one per cycle, as the network interface does.
The same count, loaded with the full figure of the class, returns the
initial credits after the link comes up.

The link state machine holds the states of the interface specification
with three small counters and three 8-bit training rounds: its own, the
far end's round that it answered last, and the far round it went UP
with. A 4-bit counter spaces the LinkInit flits of training and the
LinkIdle flits of an idle link, both every 16 cycles, and a 6-bit counter
of silent cycles takes the link down after 64. A cycle is silent when the
receive register holds no flit and no credit arrives, and the credit
modules pass their registered credit bits up for that. The state machine
waits in CLOSING until the proxy agent and the proxy home
both report that they have closed every transaction that waited on the
link, and the proxy home has flushed its directory (see `Link down`_). It
reads their closed signals from the second cycle of CLOSING on, so that
each part has seen the state before its answer counts. After TRAINING or
UP it trains again only after the far end's LinkDown or LinkInit with
``ack`` clear, as the interface specification requires, and one flag
remembers that. The flag is set after reset, so a restarted end trains at
once. While the flag is clear and the end is enabled and cleared to
train, the silence counter counts in DOWN, and each time it wraps the
end sends a LinkDown, so a LinkDown leaves after every 64 cycles of
waiting. A LinkDown that arrives in TRAINING sends the end to DOWN with
the flag set, and it trains again in the next cycle with a new round. A
second flag says that the end has sent a LinkInit in this training. A LinkInit counts only once it is set, and one with ``ack`` set
only when it echoes the end's own round.

Note that this flag stops a late LinkInit only until the end's first
LinkInit of the training, so the restarted end's first LinkInit always has
``ack`` clear. A late answer to the same round number from before a reset
that arrives after it still counts. It can bring the restarted end UP
alone. If the other end was UP, it has left UP on that first LinkInit,
whose ``ack`` is clear, and ignores the restarted end's answer as late, so
its next LinkInit, again with ``ack`` clear, takes the restarted end down
with ERR_LINK. No session pairs the ends across the reset.

A few rules at the parts' ports are ours, because the interface
specification does not reach inside the bridge:

* Outside UP the transmit streams are always ready, and what they offer
  is dropped. A part that was in the middle of a packet when the link went
  down can so finish it without waiting. A part starts a packet only while
  the link is UP, and it reports closed only between packets, so every
  stream is at a packet boundary when the link comes up again.
* A flit that breaks a rule of the link is dropped, and the link goes
  down in the next cycle.
* When the link leaves UP, the REQ and SNP pushes stop at once and the
  RSP buffer is emptied. A packet cut off this way reaches its part without
  its tail, and the part drops what it has of it when it sees the state
  leave UP.
* Credit returns and line credits that come outside UP are ignored. The
  line credits are set back to 4 when the link comes up, because the far
  proxy agent has emptied its line buffers before it trains.
* Each RSP buffer slot holds one bit more than the flit, the part that its
  packet goes to, so the buffer's head needs no header decode.

Synthesized alone at the slow corner with the project's constraints
(``syn/cz_sock_link.f``), the link layer at the default delay has 3,146
flip-flops, 2,751 of them in the RSP buffer, and meets the 2.5 ns clock
with 286 ps to spare by the layout estimate (263 ps with ideal clocks).
Its longest path runs from the receive register through the rule checks
and the LinkDown that they cause to the transmit streams' ready. The
recovery rule added no register of its own, because the silence counter
also paces the repeated LinkDown.

A few cases are settled here because the interface specification does
not reach them:

* A pulse on ``i_req_credit_ret``, ``i_snp_credit_ret`` or
  ``i_line_credit`` while the end is not UP is ignored. The proxy agent
  and the proxy home still pulse them while they close, and every count
  is loaded with its full figure at the next link-up, the line credits
  with 4.
* When an end leaves UP in the middle of a packet on one of its transmit
  streams, the link takes the rest of that packet and drops it, so every
  stream starts the next session at a packet boundary.
* A flit that breaks a rule of the link is not passed on. Flits of a
  packet with a wrong flit count that came before the count was found
  wrong may have been passed on already, and the part that took them drops
  them when the link closes.

Credit loop and buffer depths
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An RSP credit is one slot of the RSP receive buffer. The loop of one slot
at zero load, with D = ``LINK_DELAY``, is:

=========  ==================================================================
cycle      event
=========  ==================================================================
0          the sender spends the credit and loads its transmit register
1          the flit is on ``o_sock_tx_flit``
D + 1      the flit is on the far ``i_sock_rx_flit`` and enters the receive register
D + 2      the flit is written into the RSP buffer
D + 3      the consumer takes it and the slot is free
D + 4      the credit is on ``o_sock_rx_credit``
2D + 4     the credit is on the sender's ``i_sock_tx_credit`` and is registered
2D + 5     the sender can spend it
=========  ==================================================================

So one RSP slot can carry a flit every 2D + 5 cycles, and the RSP buffer
has 2·``LINK_DELAY`` + 5 slots (21 at the default) so that RSP alone can
send a flit every cycle. A PHY that adds delay beyond ``LINK_DELAY`` costs
throughput and nothing else.

REQ and SNP credits reserve trackers at the far end, so their flits never
wait at the receiver, and the receive register is all the buffering they
need. The loop sets a floor on their counts instead. A REQ credit comes
back only when the far tracker frees, which is far longer than the 21-cycle
loop, so the 48 REQ credits are set by the trackers' own lifetime (see
`Sizing`_). The 4 SNP credits cover 4 snoops per snoop lifetime, about 80
cycles at zero load for a snoop that probes one tile, which is 0.05 snoops
a cycle across the link. The interface specification sets no snoop rate,
so 4 is the count that the deadlock argument needs and no more.

Proxy agent
-----------

The proxy agent (``cz_sock_agent`` and ``cz_sock_snoop``) is the
requester for every request that the other socket makes in this one, and
the path of every snoop that this socket's homes send to the other
socket.

Ports
~~~~~

All streams carry ``cz_flit_t``. A push stream has no ready, and the proxy
agent takes every flit of it. The class R and class F inputs from the
network interface are always ready after reset.

======================  ====  ====================  ===================================================
port                    dir   type                  meaning
======================  ====  ====================  ===================================================
i_clk, i_rst_n          in    logic                 clock, synchronous active-low reset
i_node                  in    ``cz_node_t``         node K-1 (the network interface fills ``src``)
i_remap                 in    logic [64][6]         remap table, for the home of each request
i_link_up               in    logic                 link state is UP
i_closing               in    logic                 link state is CLOSING
o_closed                out   logic                 no tracker, snoop entry or owed REQ credit is left
i_req_rx_valid, _flit   in                          REQ from the link (push)
o_req_credit_ret        out   logic                 one REQ credit owed, one pulse per freed tracker
o_rspa_valid, _flit     out                         RemoteData, RemoteGrant, RemoteAck,
i_rspa_ready            in                          RemoteAmoResult and RemoteWriteDone to the link
o_snp_valid, _flit      out                         SNP to the link
i_snp_ready             in
i_rspa_rx_valid, _flit  in                          RSP kinds 5 to 11 from the link
o_rspa_rx_ready         out
o_q_valid, _flit        out                         class Q requests, the NI's own queue on VC 1
i_q_ready               in
o_r_valid, _flit        out                         class R: Unblock and the snoop answers passed on
i_r_ready               in
i_f_valid, _flit        in                          class F with ``dunit`` ``UNIT_SOCK_AGENT``
o_f_ready               out
i_r_valid_in, _flit_in  in                          class R with ``dunit`` ``UNIT_SOCK_AGENT``
o_r_ready_in            out
o_err_valid, o_err      out   ``cz_err_rec_t``      ERR_UNEXPECTED with the message type and line
======================  ====  ====================  ===================================================

Request trackers
~~~~~~~~~~~~~~~~

A REQ head takes the lowest free of the 48 request trackers, which always
exists because the far proxy home spent a REQ credit for it. A
data-carrying request also takes the lowest free of the 4 line buffers
(512 data bits and a 64-bit side field for a byte mask or an AMO operand),
and its data flits go straight into it. The tracker then issues the
request on the request network:

==================  =======================================================  ==========================
REQ                 request on this socket's network                         the tracker then waits for
==================  =======================================================  ==========================
RemoteGetS          GetS                                                     Data, RemoteUnblock
RemoteGetM          GetM                                                     Data and acks, RemoteUnblock
RemoteUpgrade       Upgrade                                                  Grant or Data and acks,
                                                                             RemoteUnblock
RemoteReadOnce      ReadOnce                                                 Data, RemoteUnblock
RemoteAMO           AMO, operand from the line buffer                        AmoResult
RemoteWriteLine     WriteLine, data from the line buffer                     WriteDone
RemoteWritePartial  WritePartial, mask and data from the line buffer         WriteDone
RemotePutE          PutE                                                     PutAck
RemotePutM          PutM, data from the line buffer                          PutAck
Downgrade           Downgrade, with data from the line buffer when dirty     PutAck
==================  =======================================================  ==========================

The header names node K-1 as source, ``UNIT_SOCK_AGENT`` as the unit, and
the tracker number in ``txn``. As at every unit, the proxy agent leaves
``src`` zero and the network interface fills it. Data flits for a tracker go into the data
RAM at that tracker's line, and the acknowledgement count works as in the
agent (a signed count that may go negative). Once the tracker has its
data and every acknowledgement, it sends the combined response over RSP
(RemoteData with the grant, or RemoteGrant) and waits for RemoteUnblock.
The RemoteUnblock names the tracker in ``agent_trk``, and the tracker
answers it with Unblock to the home and frees itself. The other requests
end with their RSP answer (RemoteAck, RemoteAmoResult or
RemoteWriteDone), and the tracker frees as that answer leaves. A line
buffer frees when the last flit of its request has gone into the network.

The home's answers are taken as the agent takes them, by ``txn``. A Data
must carry grant S or E for a GetS and grant M for a GetM or an Upgrade,
and a ReadOnce takes its Data with any grant and passes the grant on. A
Grant is taken only by an Upgrade, and InvAcks only by a GetM or an
Upgrade that is not yet complete. Any other message for the proxy agent,
and a RemoteUnblock for a tracker that does not wait for one, is logged as
ERR_UNEXPECTED with its type and line and dropped with its flits, as at
the agent. RemoteGrant is sent with ``err`` clear, and the other answers
copy ``err`` from the home's answer. The Unblock goes to the home that the
remap table named when the REQ arrived, with ``trk`` from the Data or
Grant.

ERR_UNEXPECTED has four sources in the proxy agent: the class R intake,
RemoteUnblock, the class F intake and the snoop answers. The error log
counts every error (see "Interrupt and error log" in the interface
specification), so every report leaves on ``o_err`` as a report of its own,
one a cycle, with the sources taking turns. Each source counts the reports
it still owes and keeps the record of the first report of that run. The
later reports of the run leave with the same record, because they come
after it and the log only counts them. For example, three unexpected
InvAcks in three cycles, while the F intake reports a MemRead, leave as
four reports, and the log gets COUNT 4 and LOST set whichever record it
keeps. The count of owed reports is 16 bits wide and saturates, as
ERR_INFO.COUNT does.

A request without data leaves in the cycle after its REQ head when the
request register is free and no other tracker waits to send. Otherwise the
waiting trackers are picked round robin. A request with data leaves only
once all its data flits are in its line buffer, because the network must
see its packet whole while the link may space the flits out. An AMO's
operation fields are kept beside its line buffer, 11 bits per buffer.

REQ credits go back one a cycle. Several trackers can free in one cycle,
so the proxy agent counts the credits it owes and returns them with one
pulse each, and it reports itself closed only once that count is zero.

The request and response paths of the proxy agent are short pipelines.
A REQ head is in the link receive register in cycle 0:

=====  ========================================================================
cycle  request path
=====  ========================================================================
1      tracker allocated, the request header in the proxy agent's Q output
       register
2      header in the network interface's input register of that stream
3      header at the request router's local input, on VC 1
=====  ========================================================================

The last data flit of a Data for the tracker is offered by the network
interface in cycle 0:

=====  ========================================================================
cycle  response path
=====  ========================================================================
1      flit written into the data RAM, acknowledgement count checked, tracker
       complete
2      tracker picked, its RemoteData header into the answer register
3      header offered to the link layer, RAM read of beat 0
4      header loaded into the link transmit register, beat 0 at the RAM output
5      header on ``o_sock_tx_flit``, followed by the four data flits in
       cycles 6 to 9 when RSP has the credits and wins the link
=====  ========================================================================

The pick among the 48 trackers and the header multiplexer take most of a
cycle, so the header is registered before it is offered, and the link port
sees only the answer register or the data RAM's output. This costs one
cycle of the response path. A waiting answer is loaded while the last flit
of the one before it leaves, so answers that queue for the link still leave
back to back. The three 48-way picks of the proxy agent (request register,
answer register and Unblock register) find the first tracker at or after
their pointer with prefix ORs, as every arbiter of the fabric does, and
keep the pointer as a mask of the trackers at or after it, so no compare
with the pointer comes before the pick.

The proxy agent injects its requests from a queue of its own at the
network interface, on VC 1 of the request router's local input, which
nothing else at node K-1 uses. Its requests therefore never wait behind
the requests that tile K-1's own agent sends, nor behind the requests for
the proxy home that may fill the ejection buffers of node K-1.

Snoop queue
~~~~~~~~~~~

Every F message that one of this socket's homes sends to the other socket
is addressed to ``UNIT_SOCK_AGENT`` at node K-1. A home keeps at most one
such message unanswered, so the snoop queue has one entry per home node,
64 in all, and always sinks F. An entry holds the fields that the answer
needs: the kind, the line, ``req`` and its unit, ``txn``, ``trk`` and the
``owner`` bit, 67 bits in all. The entries sit in a RAM indexed by the
home's node, and a 64-deep queue of node numbers keeps their arrival
order. The head of that queue goes out over SNP when an SNP credit is
free, with the home's node in ``slot``.

The answer comes back on RSP with the same ``slot``. The proxy agent takes
the whole answer into a capture buffer (the header and up to four data
flits, in flops), reads the entry and sends the answer on the response
network, then frees the entry:

=============  ===================================================================================
RSP answer     messages sent on this socket's network
=============  ===================================================================================
InvAck         InvAck to ``req``
RecallAck      RecallAck to the home
RecallData     RecallData to the home, with ``dirty``
CopyBack       Data (grant S) to ``req`` and CopyBack to the home, both from the one copy of data
Data           Data to ``req`` (grant M for FwdGetM, grant S with unit ``UNIT_IOP`` for FwdReadOnce)
NoCopy         NoCopy to the home
=============  ===================================================================================

Nothing of an answer goes into the network before its last flit is in the
capture buffer, so a link that goes down in the middle of an answer never
leaves half a packet on class R. A CopyBack is sent twice from the capture
buffer, first the Data to ``req`` and then the CopyBack to the home, and
its flits leave the RSP buffer as they are captured. The response network
always sinks R, so the capture buffer and the RSP buffer never wait on
anything earlier in the class order. The answers carry ``txn`` and ``trk``
from the entry, and the Data to ``req`` also carries ``req``, with
``acks`` zero.

One RAM read serves a snoop a cycle. The SNP sender reads the entry of the
node at the head of the arrival queue and loads its SNP register in the
next cycle, so it can send a snoop every other cycle, which is far above
the 4 SNP credits' rate. The answer engine has the read port first. An F
message that is not a snoop (MemRead or MemWrite), a second F message from
a home whose entry is open, and an answer for a slot without a forwarded
entry or of a kind its snoop cannot have are logged as ERR_UNEXPECTED and
dropped. A second F message of an open home breaks the protocol, so the
log gets its type and line, and its home's entry and the snoop in flight
are left as they were. A dropped answer leaves its entry open until the
link goes down.

Link-down at the proxy agent
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In CLOSING the proxy agent finishes what it has started in this socket
and drops what it owed the other one. A tracker whose request has not
left frees at once without sending it. Every other tracker sends its
Unblock, where the home waits for one, as soon as the home's responses
are in, drops its combined response and frees. Every snoop queue entry,
forwarded or not, is answered in this socket as if the other socket held
nothing, and the RSP buffer is emptied without delivering anything. An
Inv gets InvAck to ``req`` and a Recall without ``owner`` gets RecallAck,
which ask for no data. A forward or an owner Recall gets NoCopy to its
home. While the link is not UP, a new F message for the other socket is
answered in the same way at once, so no home waits on the link.

A tracker that closes with its responses in and a grant of E or M (a
Data with grant E or M and ``err`` clear, or a Grant) hands the line back,
because its combined response never left and the home may have taken the
line from a local owner for it. A ReadOnce never does, and neither does a
tracker that waited for RemoteUnblock, since the other socket may have
written the line it received. After its Unblock the tracker becomes a
give-up of its own, PutM for a Data with grant M and PutE otherwise, and
the request register sends it with ``txn`` the tracker while the link is
down. The data of a PutM comes from the tracker's line of the data RAM,
whose read port the RSP sender leaves free while the link is down. The
tracker then waits for the PutAck and frees like any give-up, so the proxy
agent reports itself closed only after that.

Until then a tracker granted data keeps its line for snoops. When the
answer engine reads a forward or an owner Recall while the link is not
UP, it compares the entry's line with every such tracker. On a match it
reads the tracker's four beats into the capture buffer, one a cycle
whenever the request register leaves the data RAM's read port free, and
answers as the other socket would have: Data (S) to ``req`` and CopyBack
for FwdGetS, Data (M) for FwdGetM, Data (S) for FwdReadOnce and
RecallData for an owner Recall, with ``dirty`` set for grant M. Every
match but FwdReadOnce ends the tracker's claim, and its PutE or PutM then
reaches a home entry that no longer names the socket, which drops it as
stale.

The trackers close one a cycle. A request counts as sent once its header
is in the request register, because the network interface must see a
whole packet once it has seen a header. RSP and SNP flits are offered only
while the link is UP, and an offer is withdrawn when the link leaves UP,
even in the middle of a packet, since the link drops what it has not sent
by then. REQ flits that arrive while the link is not UP are ignored. An
answer that is already whole in the capture buffer is still passed on,
because it is the other socket's real answer.

Proxy home
----------

The proxy home (``cz_sock_home``) is a second ``cz_home`` and ``cz_dir``
pair in a proxy mode, with the parts that face the link around it. Agents
and the I/O port send every request for a remote line to it, at node K-1
with unit ``UNIT_SOCK_HOME``. Its directory has the slice's geometry (16
ways by 512 sets) and entry format. An entry tracks the local copies of a
remote line, and its state also gives the socket's permission at the
line's global home:

==================  ==================================================
proxy entry         what the socket holds at the global home
==================  ==================================================
O (a local owner)   E or M
S1 to S4, C         S
I, or no entry      nothing, since S copies are dropped silently
==================  ==================================================

A request that the socket can serve with its own permission is handled as
at a slice, for example a GetM that finds a local owner. A request that
needs more goes over REQ where a slice would read memory, and it takes two
passes through the pipeline. The first sends the REQ and holds the line
with no local action in flight. The second runs when the answer has
arrived, reads the entry again and only then sends the local
invalidations, fills and grants.

Proxy home pipeline
~~~~~~~~~~~~~~~~~~~

The pipeline is the slice pipeline of "Directory and home
microarchitecture" with the same six cycles, the same two banks, row
patches, bit-error replay and victim choice. We change only what the proxy
needs. Intake gains a snoop stream from the link's SNP class and a wake for
the remote response, cycle 4 decides whether the socket can serve a request
with its own permission, and the outputs gain the link's REQ and RSP
registers beside class F and class R. Everything not named here works as at
a slice.

The proxy mode touches these modules of the slice, and the others are
reused as they are:

==========================  ==================================================================
module                      change in proxy mode (``PROXY`` = 1)
==========================  ==================================================================
``cz_home``                 issue of snoops and flush sets, link streams, LOST count
``cz_home_pipe``            hold check from the line buffer compare in cycles 3 and 4, the
                            flush way
``cz_home_proxy_action``    the proxy step in cycle 4 (local, first pass, second pass, snoop,
                            flush), in place of ``cz_home_action``
``cz_home_resp``            the owner's RecallData of a PutE or a snoop, the owner's Data of a
                            snoop
``cz_home_trk``             the remote, held and snoop states, snoop cut-in, snoop trackers,
                            the close's error completions and the recall of their copies
``cz_home_lbuf``            the intake tier of 3 free buffers, two link read ports
``cz_home_tx``              Data from the fill RAM
``cz_home_proxy_link``      RSP intake, fill RAM, link REQ and RSP output registers
``cz_home_proxy_giveup``    give-up bit, line and kind per buffer, RemoteAck and drops
``cz_home_proxy_ctl``       snoop queue, directory flush walk, SNP credit and error completion
                            counts, the closed report and the settled register
==========================  ==================================================================

With ``PROXY`` = 0 every hook folds to the slice's own logic, and the link
ports of ``cz_home`` are tied off (``i_link`` zero, ``o_link`` open).

Cycles
^^^^^^

=====  ==============================================================================
cycle  work
=====  ==============================================================================
1      issue choice among a fix replay, a ready tracker, the SNP head and the request
       head, tracker match and allocation for a request, snoop tracker for a snoop,
       RAM address
2      RAM read
3      tag compare, SECDED syndromes, recall target counts, busy ways, and the line
       compared with every bound line buffer
4      hit or victim, then the proxy step: local, remote (first pass), second pass or
       snoop, and the hold check
5      SECDED encode, ack count, message headers into the class F, class R, link REQ
       and link RSP output registers
6      row write
=====  ==============================================================================

The issue order in cycle 1 is a fix replay, then a ready tracker, then the
SNP head, then the request head. A ready tracker is a woken sleeper or a
tracker whose remote response has arrived. A snoop always finds a snoop
tracker free, because the far side sends a snoop only against an SNP credit
and there is one credit per snoop tracker. A snoop is not matched against
the trackers in cycle 1. Its match is made in cycle 4, where it sees every
older request's outcome.

The hold check in cycle 4 must see every give-up that has started by then,
including one started in the cycle before. A line buffer's line is written
when the buffer is bound, long before it becomes a give-up, so cycle 3
compares the request's line with every bound buffer and cycle 4 combines
that match with the buffers' give-up bits as they are at the start of cycle
4. The only binding the cycle 3 compare can miss is one made by the request
just ahead in cycle 4, and that request's tracker is then running on the
line, so the younger request sleeps behind it anyway.

Two passes
^^^^^^^^^^

The first pass sends the remote request and holds the line with no local
action in flight. On a hit the entry is not written. On a miss a GetS,
GetM or Upgrade takes a way at once, with the slice's victim choice, and
writes it invalid with its own tag. Its tracker holds that way, so no other
request can take it as a victim, and a snoop that reads it finds no copy.
The tracker then waits in the remote state.

A ReadOnce, AMO, WriteLine or WritePartial never takes a proxy way on a
miss, since its second pass writes no entry, and it takes no local action
in its first pass, even on a hit. On a hit it keeps the line's way as a
GetS does, so that no victim starts on the line while it waits. For an AMO or a DMA write the global home recalls
every copy, the socket's included, and that recall reaches the proxy home
as a snoop that is served at once.

The second pass runs when the response header arrives on the link's RSP
class. The header names the proxy home's tracker, which becomes ready and
replays through cycles 1 to 6 without a new intake. It reads its row again
and finds its way by the tag. It then applies the grant of the response to
the entry as it is now, and only then sends the local invalidations, the
data and the grant. The entry can have changed since the first pass,
because a snoop may have been served while the tracker waited. The tracker
then waits for its requester's Unblock as at a slice, sends RemoteUnblock
on RSP and retires.

=============================  ======================  =================================
request                        entry                   first pass
=============================  ======================  =================================
GetS                           owned by another tile   FwdGetS (local, one pass), then a
                                                       Downgrade
GetS                           miss, S1 to S4 or C     RemoteGetS
GetM, or Upgrade not named     owned by another tile   FwdGetM (local, one pass)
GetM, or Upgrade not named     miss, S1 to S4 or C     RemoteGetM
Upgrade named by a pointer     S1 to S4                RemoteUpgrade
PutM from the owner            owned by requester      PutAck, entry invalid, then
                                                       RemotePutM
PutE from the owner            owned by requester      owner Recall, entry invalid, then
                                                       PutAck and RemotePutE
PutE or PutM from others       anything or miss        PutAck (local, one pass)
ReadOnce                       owned                   FwdReadOnce (local, one pass)
ReadOnce                       miss, S1 to S4 or C     RemoteReadOnce
AMO                            anything or miss        RemoteAMO
Misaligned or unknown AMO      anything or miss        AmoResult with ``err``, logged as
                                                       unexpected (local, one pass)
WriteLine or WritePartial      anything or miss        RemoteWriteLine or
                                                       RemoteWritePartial
=============================  ======================  =================================

=============================  ==================  =============================================
response                       entry now           second pass
=============================  ==================  =============================================
RemoteData, grant E            miss                O (requester), Data from the fill line
RemoteData, grant S            miss, S1 to S4, C   requester added, Data from the fill line
RemoteData, grant M            miss, S1 to S4, C   O (requester), Data with acks, Invs to the
                                                   other local sharers
RemoteGrant                    S1 to S4            O (requester), Grant with acks, Invs to the
                                                   other local sharers
RemoteData for ReadOnce        any                 unchanged, Data from the fill line to the
                                                   I/O port
RemoteAmoResult                any                 unchanged, AmoResult from the fill line
RemoteWriteDone                any                 unchanged, WriteDone
RemoteData with ``err``        as for its grant    as for its grant, and the Data keeps ``err``
the close's error completion   any                 unchanged, the error answer of a slice's
                                                   retired-way miss, then the recall of the
                                                   requester's copy (see `Link down`_)
=============================  ==================  =============================================

An Upgrade that a snoop overtook finds its entry invalid in the second pass.
The global home cleared the socket from its entry while serving that snoop,
so it answers the RemoteUpgrade with RemoteData, and the tile gets Data as
it would from a slice. A RemoteGrant on an entry without the requester's
copy cannot happen and is logged as unexpected. An owned entry cannot be
found by a second pass, because owning needs a remote grant and the line is
held until that grant is applied.

DMA requests and AMOs
^^^^^^^^^^^^^^^^^^^^^

A ReadOnce, AMO, WriteLine or WritePartial runs through the same two
passes as a GetS, but it never touches the entry. Only a ReadOnce that
finds a local owner is served in this socket, by a FwdReadOnce to the
owner as at a slice. Every other one sends its REQ in the first pass,
with no local message even on a hit. For example, tile
3's AMO on a line that tile 5 holds in M goes out as RemoteAMO at once.
The global home then recalls the socket, the Recall reaches us as a snoop,
tile 5 gives the line up through it, and only then does the global home
run the AMO and answer.

The AMO, WriteLine and WritePartial bind a line buffer at intake, like a
PutM, and keep it until they retire. Their REQ carries the buffer's flits:
the operand or the byte mask first, in ``payload[63:0]``, then the four
line flits of a write. A first pass whose buffer is not yet full leaves its
REQ pending in the tracker, which sends it through the round-robin choice
once the last Q flit is in, so the link never waits on the request
network inside a packet. Like every REQ with data, it also needs a line
credit, and the proxy home returns that credit with the pulse on
``o_line_credit`` as the RemoteAmoResult or RemoteWriteDone arrives.

The answer wakes the second pass as for the other kinds. A RemoteData for
a ReadOnce and the one beat of a RemoteAmoResult land in the tracker's
fill line, and the second pass sends Data to the I/O port or AmoResult to
the agent from there, or WriteDone with the answer's ``err``. A hit keeps
the line's way from the first pass until the tracker retires, which for a
ReadOnce is at the I/O port's Unblock, so that no victim or flush starts
on the line while the request runs. The ReadOnce then sends
RemoteUnblock, and the AMO and the writes retire without one. An answer whose kind does not fit its
tracker's request (for example a RemoteWriteDone for a RemoteAMO) is
logged as unexpected and dropped like any other stray RSP packet.

A first pass that would go remote while the line has a give-up pending is
held as a GetS is. While the link is not UP, or on a miss in a set with a
retired way, the first pass answers at once with the slice's error answer
(Data with ``err`` and Unblock for a ReadOnce, AmoResult or WriteDone with
``err``), and a close completes an open one in the same way without a
RemoteUnblock.

An AMO that a slice would refuse is refused here too, so the global home
never sees it. That is an AMO whose ``offset`` is not a multiple of its
size (``offset[1:0]`` of a word, ``offset[2:0]`` of a doubleword) or whose
``amo_op`` is not one of the nine operations. Both action steps use the
same check (``cz_amo_bad`` in ``cz_home_pkg``), and here it comes ahead of
the give-up hold and the link state. The AMO gets AmoResult with ``err`` in
one pass, no cache or memory is touched, and no REQ or line credit is
used. The pass is marked unexpected, so the proxy home reports
ERR_UNEXPECTED with message type AMO and the line, and node K-1 records,
counts and flags it in ERR_CAUSE bit 2 as it does any error of its home.
For example, two such AMOs from one tile for lines of the other socket end
with FILL_AMO ``err`` each, and node K-1 holds the first one's record with
COUNT 2.

Fill RAM
^^^^^^^^

Each of the 52 request trackers has its own fill line, addressed by the
tracker number, so a remote request binds its fill line in the first pass
that sends its REQ, without any search or wait. The snoop trackers,
numbered 52 to 55, have none. The data beats of RemoteData and the one beat of
RemoteAmoResult go straight from the link's RSP receive buffer into that
line, so RSP always drains. The fill RAM is one SRAM with one read and one
write port, four 128-bit rows per tracker. The second pass builds the Data
header in cycle 5, and the class R output reads the four beats once the
last beat has been written, in the same way a slice's MemWrite waits for a
full line buffer. The fill line is free again when the tracker retires.

Little's law asks for only 34.2 fill lines at the throughput target (see
`Sizing`_), so one line per tracker is more than the rate needs. We take it
anyway, because it needs no allocator and no sleep on a full pool, and its
208 words fit the same four macros as a pool of 36 lines would.

Snoops
^^^^^^

A snoop (FwdGetS, FwdGetM, FwdReadOnce, Inv or Recall from the global home)
takes one of the four snoop trackers at intake and enters the pipeline. In
cycle 4 it looks at the other trackers of its line.

* A tracker that waits only on the link does not stop the snoop. This is a
  first pass waiting for its remote response, a give-up waiting for
  RemoteAck, and a request held for that give-up. None of them can finish
  before the snoop does, because the global home serves the line's next
  step only after the snoop's answer.
* A transaction that is running locally makes the snoop sleep right behind
  it. This is a local forward, a victim or PutE recall, a second pass or an
  error completion. Any trackers that were asleep behind that transaction
  now sleep behind the snoop, so the snoop goes first when the transaction
  retires.
* Requests that arrive after the snoop sleep behind it in the usual way.

A snoop does not meet a second pass in practice, since the global home keeps
the line busy from its response until the RemoteUnblock and sends no snoop
for the line in that time. The rule above still covers it.

For example, tile 3 of socket B owns X and tile 5 sends GetS, so the proxy
home of B forwards it locally. Tile 6's GetS for X is asleep behind it, and
the global home's FwdGetM for X arrives. The snoop goes behind tile 5's
GetS and ahead of tile 6's. When tile 5's GetS retires, the snoop is served
from the Downgrade's buffer, and tile 6's GetS then goes remote after the
global home has acknowledged that Downgrade. Had the snoop queued behind
tile 6's GetS, that GetS would have been held for the Downgrade's
acknowledgement, which the global home sends only after the snoop's answer.

=========================  ============================  ==========================================
snoop                      entry                         local step
=========================  ============================  ==========================================
FwdGetM, or Recall with    owned                         owner Recall, RecallData into a line
``owner``                                                buffer, entry invalid
FwdGetS                    owned                         FwdGetS to the owner with ``req`` the proxy
                                                         home, its Data and CopyBack into one line
                                                         buffer, entry S1 (owner)
FwdReadOnce                owned                         the owner keeps its state and its data
                                                         comes into a line buffer
Inv, Recall or FwdGetM     S1 to S4 or C                 Recall to every live sharer, entry invalid
FwdGetS or FwdReadOnce     S1 to S4 or C                 answered at once from the Downgrade's
                                                         buffer, entry unchanged
any                        miss                          answered at once, from the give-up
                                                         buffer's data when one is pending
=========================  ============================  ==========================================

A forward or an owner Recall finds a shared entry only while a Downgrade is
pending, because the socket's E or M is then held by that buffer alone. An
Inv, Recall or FwdGetM that finds a shared entry beside a pending Downgrade
recalls the sharers as in the fourth row, and its answer takes the data
from the buffer. A snoop that finds neither an entry nor a give-up gets the
answer of a socket that holds nothing: InvAck for an Inv, RecallAck for a
Recall without ``owner``, and NoCopy for a forward or an owner Recall. The
cases in which NoCopy is expected are in "Coherence protocol", Snoops.

A snoop that needs local messages keeps its tracker until the last answer is
in and then sends its answer on RSP. An owned entry is never found beside a
give-up of its line, since owning needs a remote grant and remote requests
are held while the give-up is pending.

Give-ups and held requests
^^^^^^^^^^^^^^^^^^^^^^^^^^

A give-up (RemotePutE, RemotePutM or Downgrade) is a line buffer that holds
the line's tag and data and waits for the global home's RemoteAck. It
starts in three ways:

* an owner's PutE or PutM, whose line buffer was bound at intake,
* a local GetS on an owned line, whose CopyBack buffer turns into a
  Downgrade when the tracker retires, which is after both the CopyBack and
  the Unblock are in,
* an owned victim, whose RecallData buffer turns into a RemotePutM, or a
  RemotePutE when the data is clean.

A PutE carries no data, but a snoop that crosses the RemotePutE must be
answered with the line. So the tracker of an owner's PutE first sends an
owner Recall to the tile, which answers RecallData from its writeback
buffer into the bound line buffer, and only then sends PutAck and the
RemotePutE. The RemotePutE itself carries no data on the link, because the
global home granted E from memory, which is still current.

Give-ups of Puts can hold only 6 of the 8 buffers (see `Line buffers`_),
so they set the rate of a flush. In ``sock_stream_read_k8`` a PutE's buffer
is held about 120 cycles, about 50 from the intake to the RemotePutE and 65
more to the RemoteAck at the link port, which is 0.047 PutEs a cycle. The
proxy home takes a PutE from the network only when it can bind a buffer,
so the test's flush of 2,560 E lines, 1,024 of them in flight, waits in the
request network toward node K-1, and the routers decide which tile is
served next.

The flush misses the testbench's limit of 20,000 cycles a request for two
reasons. The first is the rate. With 1,024 PutEs in flight at 0.047 a
cycle, a PutE takes 1,024 / 0.047, or about 21,800 cycles, on average, so
even a perfectly fair network would miss the limit. More than 0.051 PutEs a
cycle are needed, and more to leave room for unfair service. The second is
the order of service at the hot spot. The router's entry count used to
restart whenever a local head could not bid, so the tiles whose routers
carry the most traffic toward node K-1 (columns 4 to 7 of rows 0 to 3)
could inject only when the traffic behind them paused. With the
count kept (see "Router microarchitecture", Entry into the mesh), those
tiles are served, and the PutEs that time out now come from the far ends
of row 0 and of column K-1. Their requests share the output of every
router on the way with the traffic that joins there, so their share
shrinks with each hop. Sending the RemotePutE beside the Recall cut the
hold to about 80 cycles and raised the rate to 0.071 in a trial on the old
entry count. That rate would do for fair service, but not for this order
of service. A give-up of a PutE that holds no line buffer, for example one
that leaves the data in the tile's writeback buffer until the RemoteAck,
would raise the rate further.

The tracker that started a give-up retires as at a slice, so the give-up is
not part of its line's chain. A line has at most one give-up. A shared
victim gives up the socket's S silently.

A request whose cycle 4 step would go remote, and whose line has a give-up
pending, is held. It keeps its tracker and sleeps until RemoteAck for that
line releases the buffer, and it then replays. The global home cannot tell
an old give-up from a new request of the same socket, so the new request
must not overtake it. Requests for the line that the socket can serve
locally, such as a stale Put, go ahead.

Line buffers
^^^^^^^^^^^^

The proxy home has the slice's eight line buffers, bound as at a slice with
one more tier. A buffer bound by a give-up is freed by the global home, not
by local F and R progress, and the global home may be waiting for a snoop
of this socket. The last free buffer is therefore kept for snoops, which
need only local F and R and link RSP progress to free it.

==============================================  ===================================
binding                                         buffers that must be free
==============================================  ===================================
intake of PutE, PutM, AMO, WriteLine and        3
WritePartial
cycle 4 CopyBack of a local GetS, owned victim  2
cycle 4 snoop that needs data from a tile       1
==============================================  ===================================

A request or snoop that finds too few free sleeps for a resource, as at a
slice, and wakes on any release, including a RemoteAck. Every binding
but a snoop's leaves a buffer free, so a snoop that finds none free waits
only for another snoop.

Trackers
^^^^^^^^

The proxy home has 56 trackers. Four are snoop trackers, one per SNP
credit, a separate pool that requests and victims never use. The other 52
take requests under the slice's intake rule (at least two free), so one is
always left for a victim. They have the slice's states and three more:

=============  ==========================================================================
state          meaning
=============  ==========================================================================
remote         first pass done, waiting on RSP for the response to its remote request
held           would go remote while a give-up of its line is pending, woken by RemoteAck
snoop          a snoop waiting for the answers to its local messages
=============  ==========================================================================

Link down
^^^^^^^^^

When the link leaves UP, the global home no longer counts on this socket's
copies, so every local copy of a remote line must go before the link trains
again. The proxy home closes in three steps while the link layer is in
CLOSING.

#. Every tracker in the remote state is woken as if an error completion had
   arrived. Its second pass answers the requester with the slice's
   retired-way error answer (Data with ``err`` and four zero flits,
   AmoResult with ``err`` or WriteDone with ``err``) and leaves the entry
   as it is. A GetS, GetM or Upgrade then recalls the copy that this
   answer gave, as described below.
#. Every give-up buffer is freed as if acknowledged, which wakes the held
   requests. The data of a RemotePutM or a dirty Downgrade is dropped,
   counted in LINK_ERR.LOST and logged as ERR_LINE_LOST, since the global
   home may never have taken it.
#. The directory is flushed. It is walked one set per cycle, alternating
   banks, and every valid entry goes through the victim path. The Recalls
   invalidate the local copies, and dirty data that comes back is dropped,
   counted and logged in the same way. The walk takes at least
   ``DIR_SETS`` cycles (512) plus the last recalls, as `Flush walk`_
   describes.

The proxy home reports itself closed when the walk has ended, every victim
it made has retired, no tracker waits on the link and every tracker that
the link completed with an error has retired. Waiting for the victims
keeps a give-up of a recalled owner from starting after the close, when
the link may already be training again, and waiting for the error
completions keeps their copies from outliving the old session. Until the
link is UP again, a first pass that would go remote gets its error
completion at once, takes no way and sends no REQ, and an owner's PutM is
acknowledged with its data dropped and logged. The flush alone does not
keep the other socket coherent after a reset of the home socket or a
disable while both sockets run. The firmware rules that cover those cases
are in "Coherence protocol", Link down and reset.

The close waits only for the error completions that it gives itself. A
request asleep behind another transaction of its line wakes when that one
retires, which can be after the close, and one can arrive after the close.
Both get their error completions while the link is DOWN or TRAINING, and
the LinkInit exchange can bring the link UP before such a copy is back.
Software must not see UP until then, so ``cz_home_proxy_ctl`` keeps a
settled register, out on ``o_settled``, which is set in a cycle when all
of the following held in the cycle before:

=====================================================  ===========================================
term                                                   what it excludes
=====================================================  ===========================================
no tracker with ``nolink`` (``i_revoke_busy`` low)     an error completion that has not yet
                                                       recalled its copy and retired
no close wake (``i_close_wake`` low)                   a remote tracker that the close is
                                                       completing in this cycle
no pass in cycle 5 with ``link_err``                   a first pass that gives the link's error
                                                       answer, whose tracker is marked ``nolink``
                                                       only in the next cycle
no pass in cycle 4 while the link is not UP            a first pass that will reach cycle 5 with
(``o_s4_valid`` of ``cz_home_pipe``)                   ``link_err``
=====================================================  ===========================================

The cycle 4 term is there because the register lags its terms by a cycle.
Without it, a request decided against the link in the last cycle before UP
would be in cycle 5 in the first cycle of UP, while the register still
showed the cycle before, and LINK_STATUS would read UP for that one cycle
and then TRAINING again. The term takes every pass in cycle 4, so a pass
that needs no error completion delays UP by at most one cycle. The
register resets to 0. While the link is UP no error completion starts, so
the register can only rise until the link goes down again, and with
nothing open and no pass in cycle 4 in the last cycle before UP it is
already set when the link comes up.

``cz_sock`` builds LINK_STATUS from the link layer's state, MISMATCH and
credit counts and from ``o_settled``. STATE shows the link state, except
TRAINING while the link is UP and the proxy home is not settled, and the
credit fields are zero unless STATE shows UP. Nothing else in the bridge
looks at the settled register. Inside the bridge the link is UP from the
exchange on, so packets flow, first passes go remote and snoops are
served while STATE still reads TRAINING.

Error completions
^^^^^^^^^^^^^^^^^

The agent installs the Data of an error completion as it would any fill,
GetS in S and GetM or Upgrade in M, but the entry does not name that copy.
Left alone, the walk would miss it, or meet an L2 in M with a plain Recall
because the entry still names it as a sharer. So a GetS, GetM or Upgrade
that the link completes with an error does not retire at the requester's
Unblock but replays. The close marks its trackers with ``nolink`` and
``err``, and a first pass while the link is not UP marks its own in the
same way. At the Unblock the tracker sets ``pass2`` and clears ``err``,
and ``nolink`` without ``err`` is the mark of this replay, which no other
pass carries. We use these fields rather than a new one because a new bit
would widen the request registers of the pipeline, which a slice carries
too. The Unblock means the L2 has taken the fill, so a probe sent after it
sees the line. The replay does not touch the entry. It hands the sequencer
a record that names only the requester, S1 for a GetS and O for a GetM or
Upgrade, so the requester gets a plain Recall for its S copy or an owner
Recall for its M copy. The answer (RecallAck, or RecallData from the L2 or
its writeback buffer) lands in the tracker as a recall answer, its data is
dropped, and nothing is counted or logged. The tracker then retires.

The tracker stays on its line the whole time, and the replay counts as a
running second pass, so later requests and snoops for the line sleep
behind it. A hit keeps its way until the recall is in, which keeps the walk
off the entry's own copies meanwhile. The walk's Recalls come afterwards
and find the requester invalid.

Take two tiles A and B that share X, so the entry is S2 (A, B), and A's
Upgrade waits at the far home when the link goes down. The close answers A
with Data (grant M, ``err``), and A installs X in M. At A's Unblock the
tracker replays and sends A an owner Recall, which A answers with
RecallData. The data is dropped and the tracker retires. The walk then
reaches X's set and sends plain Recalls to A, which answers RecallAck from
I, and to B, which answers from S. Nothing is logged. If A evicts X before
the owner Recall arrives, its PutM sleeps behind the tracker, the Recall
takes the line from A's writeback buffer, and the PutM then finds an
entry that does not name A as owner, so it gets PutAck and its data is
dropped without a count or a log.

The same holds while the link is DOWN or TRAINING, when the directory is
already empty. A copy given then is gone before its tracker retires, and
so before the proxy home serves anything else for the line, but it can
still be on its way out when the link reaches UP. LINK_STATUS then reads
TRAINING until the tracker has retired (see `Link down`_). A snoop of the
new session for that line waits behind the tracker like any request.

Flush walk
^^^^^^^^^^

The walk is part of ``cz_home_proxy_ctl`` and feeds the pipeline like any
other issue source. It has the slot after a fix replay and a ready
tracker, ahead of snoops and requests, and it keeps the same set rules: a
set is not issued while its bank is written in cycle 6, while the same set
is in cycle 2, or while its row is being corrected. Consecutive sets sit in
different banks, so at zero load the walk issues set 0, 1, 2 and so on in
consecutive cycles and no rule stops it. A flush pass carries its set
number in the line field. In cycle 4 it takes the lowest valid way that no
tracker holds and hands it to the victim path, which writes the way
invalid and starts a victim tracker. Its line is not a real line, so it
never sleeps behind a victim.

A set can need more than one pass, when it has a second valid way, a way
that a tracker holds, or no victim tracker or line buffer for the way it
found. Cycle 5 then puts the set into the again queue, which holds 8 sets
and issues ahead of the walk. The walk stops while the queued sets and the
flush passes in flight could fill the queue, so the queue never
overflows. The walk ends when it has issued the last set and the queue
and the pipeline hold no flush pass.

A request or snoop that a flush pass kept out of the issue slot gets the
next slot, so under load the walk takes every other cycle. The walk does
not start while a second pass with the answer's grant has yet to run,
since that pass writes an entry that a walk already past its set would
miss. RSP answers are dropped from the first cycle of CLOSING on, so no
such pass can appear once the walk runs.

At zero load an empty directory closes ``DIR_SETS + 6`` cycles after the
first cycle of CLOSING (518 at 512 sets): one cycle per set, four more
until the last set's cycle 5, and two to end the walk and report closed.
Every further pass of a set costs the walk one cycle, and the recalls of
the last victims come on top. With 48 lines held in the first 16 sets,
for example, the unit testbench measures 624 cycles at 512 sets.

Latency
^^^^^^^

These figures hold at zero load, with the cycles counted as for a slice
(cycle 0 is the cycle the head flit is in the ejection link register or
the link receive register). The unit testbench measures them at the ports
of ``cz_sock_home`` (``sock_home_latency``), and every one is met: 5 cycles
from the head at the input to a hit's FwdGetS or to a first pass's REQ, 6
from the SNP flit to the answer of a snoop that finds no copy, and 11 from
the RemoteData head to the second pass's Data. The proxy
agent's own two pipelines are measured by ``sock_agent_latency``, which
finds the request in the request register in cycle 1 and the RemoteData
header offered in cycle 2, with its four data flits right behind it.

===============================  =========================  ======================================
event                            pipeline                   budget
===============================  =========================  ======================================
proxy home hit (FwdGetS,         first message in the F or  first flit at the router's injection
FwdGetM, FwdReadOnce, PutAck)    R output register in       input by cycle 8, as at a slice
                                 cycle 6
first pass of a remote request   REQ header in the link     REQ head on ``o_sock_tx_flit`` by
                                 REQ output register in     cycle 8
                                 cycle 6
snoop that finds no local copy   answer in the link RSP     answer head on ``o_sock_tx_flit`` by
                                 output register in         cycle 9
                                 cycle 6 of its pass
snoop that needs local messages  first F message in         not budgeted
                                 cycle 6 of its pass
RemoteData to the second pass    first message in cycle 6   first local message at the router's
                                 of the second pass         injection input by cycle 16
===============================  =========================  ======================================

For example, a GetM for a line that another tile of the socket holds in M
sends FwdGetM in cycle 6 and reaches the router's injection input in cycle
8. The second pass starts 6 cycles later than a request would, because the
four data flits must be in the fill RAM before it can send them, and the
budget keeps 2 cycles for the pass to win the issue choice.

Proxy home ports
~~~~~~~~~~~~~~~~

``cz_sock_home`` has two parameters, ``K`` and ``DIR_SETS_P``. The fabric
sets ``DIR_SETS_P`` from its ``SOCK_DIR_SETS`` (512 by default, and 4 in the
small testbenches). Every stream is a valid, ready and flit triple of
``cz_flit_t``, except the SNP push, which has no ready.

=================================  =========  ==============================================
port                               direction  meaning
=================================  =========  ==============================================
``i_clk``, ``i_rst_n``             in         clock, synchronous active-low reset
``i_node``, ``i_live``             in         node K-1, live nodes as ``cz_home`` takes them
``i_link_up``                      in         link state UP
``i_closing``                      in         link state CLOSING
``o_closed``                       out        closing and nothing open on the link
``o_settled``                      out        no error completion of the link open or being
                                              decided
``o_sweep_done``                   out        the init sweep has ended
``o_req_*``                        out        REQ to the link
``o_rsph_*``                       out        RSP to the link (snoop answers, RemoteUnblock)
``o_line_credit``                  out        pulse with the RemoteAck of a give-up with data
``i_snp_rx_*``                     in         SNP push from the link
``o_snp_credit_ret``               out        pulse per retired snoop tracker
``i_rsph_rx_*``                    in         RSP kinds 0 to 4 from the link
``i_q_*``                          in         class Q with dunit ``UNIT_SOCK_HOME``
``o_f_*``, ``o_r_*``               out        class F and class R
``i_rin_*``                        in         class R with dunit ``UNIT_SOCK_HOME``
``o_err_valid``, ``o_err``         out        UNEXPECTED, LINE_LOST, DIR_DBE
``o_sbe``                          out        corrected directory error pulse
``o_err_compl_inc``                out        pulse per error completion of a closed link
``o_lost_inc``                     out        pulse per line dropped with its data
=================================  =========  ==============================================

Decisions
~~~~~~~~~

These points are not fixed above, and this is how the proxy home settles
them.

* A RemoteAck names its give-up by ``home_trk`` = 56 plus the buffer
  number, and the line must match. The 56 tracker numbers come first.
* A ReadOnce, AMO, WriteLine or WritePartial takes no way on a miss, but
  on a hit it keeps the line's way from its first pass, through its error
  completion or second pass, until the tracker retires. Otherwise a victim
  could start on the line while the request waits on the link and still
  be recalling when the second pass runs, and the line would have two
  transactions at once.
* An RSP answer is taken only by a tracker whose REQ kind can get it:
  RemoteData by a RemoteGetS, RemoteGetM, RemoteUpgrade or RemoteReadOnce,
  RemoteGrant by the first three, RemoteAmoResult by a RemoteAMO and
  RemoteWriteDone by a DMA write.
* The second pass is woken by the tail of the RSP packet, not its head, so
  the fill line is whole when the pass reads it. This costs no budget, as
  the latency figures show.
* A RemoteData or RemoteGrant with ``err`` set is still followed by
  RemoteUnblock, because the far tracker waits for one. Only the error
  completions that a close makes send none.
* A RemoteData with ``err`` is applied as the grant it carries. The global
  home sends that grant with ``err`` after a failed memory read, and it
  records the socket, so the local copy must be in the entry for its
  snoops to find it. The global home sends the same header, with the grant
  asked for, for a miss in a set with a retired way, where it records
  nothing, and the link format has no field that tells the two apart. The
  proxy entry then claims a permission the socket does not have at the
  global home. That costs nothing, because the global home grants the line
  to no one until its reset, and a give-up of it reaches the global home as
  a stale one.
* A held request sleeps like a request that waits for a buffer, and wakes
  on any release. A RemoteAck that lands in cycle 4 or 5 of a hold check
  makes the request replay at once, because no later release may come.
* A snoop joins its line's chain as the tail only when the line has no
  tracker at intake. When it sleeps behind a running transaction that is
  the tail, it takes the tail over. A request that finds a snoop running
  on its line in cycle 4 sleeps behind it.
* A snoop that needs no local message answers from cycle 5, so its answer
  is in the RSP output register in cycle 6. Others answer through a
  round-robin choice among the snoop trackers, ahead of RemoteUnblocks.
* An error completion on a hit keeps the way until the Unblock, so that
  the flush cannot take the line as a victim meanwhile.
* The flush walk's again queue holds 8 sets. A set that waits for a
  victim tracker or a line buffer passes again as soon as the issue rules
  let it, so with many owned entries the walk goes at the pace of their
  RecallData.
* While the link is not UP, the link output registers drain without
  sending, RSP flits are dropped, and every give-up is freed one a cycle.
  The home reports itself closed only when its snoop trackers and snoop
  queue are empty as well, so that no answer of the old link reaches the
  new one.

Status
~~~~~~

The proxy home is built and passes its unit testbench with both
simulators. Its tracker index is 6 bits wide in the home package, which
the slice shares, so a slice carries one constant-zero bit in it and uses
its first 32 trackers.

Sizing
------

The counts come from Little's law, N = λ·W, at the rate that the
throughput target needs. The RSP class must be 90% busy with RemoteData,
which is five flits a line, so λ = 0.9 / 5 = 0.18 lines per cycle. We
assume a memory latency t\ :sub:`mem` of 40 cycles from MemRead to the
first read beat at the bridge.

The zero-load path of one remote GetS at K = 8 is counted below from the
hop and directory figures of the interface specification. Distances are
averages (7 hops between node K-1 and a tile, 6 from a home to its
bridge, 7.5 from a bridge to node K-1).

============================================================================  ======
step                                                                          cycles
============================================================================  ======
REQ across the link into the far receive register                             10
proxy agent intake to the request router's local input                        3
request network to the home, 7 hops of a single-flit packet                   14
directory miss to MemRead at the home's router                                8
response network to the bridge, 6 hops of a single-flit packet                12
bridge, MemRead in to AR out and last R beat to the Data head at its router   10
memory                                                                        40
Data to node K-1, 7.5 hops at 3 cycles and 4 more flits                       27
proxy agent, last data flit to the RemoteData head on the link port           4
RemoteData across the link with its 4 data flits                              14
second pass, and the 4 data flits read out of the fill line                   12
**fill line held, REQ sent to the line read out**                             **154**
local Data to the requester, fill to the L2, Unblock back to node K-1         45
RemoteUnblock across the link and the proxy agent's Unblock                   15
============================================================================  ======

That is about 115 cycles plus t\ :sub:`mem` for a fill line at zero load.
Under the stream, the RSP link and the response ports of node K-1 run
about 90% busy, and packets queue there. We allow 35 cycles for that
queueing, which is an estimate and not a measurement, so we size with
W = 150 + 40 = 190 cycles for a fill line. A proxy agent tracker is held
from the REQ's arrival until its own Unblock has left, which adds the
last two rows and takes off the first, about 50 cycles more, so W = 240
cycles for it. A proxy home tracker of a remote read is held about as
long, from intake until the requester's Unblock. Each request tracker owns
its fill line and holds a tracker longer than the line, so the tracker
count is the bound and the fill lines never are.

=============================  ======================  =========  ==========================================
item                           N = λ·W                 count      note
=============================  ======================  =========  ==========================================
fill lines                     0.18 × 190 = 34.2       52         one per request tracker
proxy agent request trackers   0.18 × 240 = 43.2       48         44 for reads, and 4 more for the requests
                                                                  that hold the 4 line buffers
proxy home trackers            0.18 × 240 = 43.2       56         44 for reads, 4 reserved for snoops, 8 for
                                                                  local transactions, give-ups and victims
proxy agent line buffers                               4          writes and AMOs are not in the rate target
RSP receive buffer             loop of 2D + 5          21         at D = 8
REQ credits                    one per far tracker     48
SNP credits                    one per snoop tracker   4
=============================  ======================  =========  ==========================================

The streaming test (``sock_stream_read_k8``) measures 81% (1,616 of 2,000
cycles), and the counts are not what holds it back. About 45 of the 48
proxy agent trackers are busy at any time, and each is held 270 to 300
cycles instead of 240, so they bring in only 0.15 to 0.16 lines a cycle. A
tracker spends 105 to 115 of those cycles from the REQ to its Data and 160
to 190 waiting for the RemoteUnblock, which is far more than the 86 that
the table above gives for the RemoteData, the far socket's second pass,
its local Data and Unblock, and the RemoteUnblock. That loop runs through
the far socket's proxy home and response network. There node K-1 sends the
local Data at 0.83 flits a cycle, and the proxy home's class R stream is
held back at the network interface in 17% of cycles, but we have not yet
measured where in the loop the extra 70 to 100 cycles go. Reaching 90%
needs the trackers back sooner there, or more trackers and REQ credits if
that wait does not grow with them.

The Data packets used to queue in the home socket's response network as
well. The figures here were counted at the routers over 500-cycle spans of
the stream. Node K-1 is at the north end of column K-1, which also holds
two of the four memory bridges. Every north or south hop must use the VC
of the packet's ``ybit``, and ``ybit`` is 0 for every packet bound along a
column, so all the Data that came up that column shared one VC. A stream
of five-flit packets on one path carries 0.76 to 0.79 flits a cycle
("Network interface microarchitecture", Results). The link into node K-1
from the south carried 0.64 flits a cycle, with its VC held in 83% of
cycles, the VCs further down the column were held in 52% to 95%, and the
two bridges in column K-1 held their next Data back in 38% to 76% of
cycles. The NI now gives that Data ``txn[0]`` as its ``ybit`` ("Network
interface microarchitecture", Injection), so it climbs on both R VCs. The
VCs below row 2 are then held in 7% to 18% of cycles and the bridges hold
their Data back in 4% to 24%, but the rate into node K-1 is the same 0.75
to 0.82 flits a cycle, set by the trackers as above. We keep the change
because the column carries about three quarters of the Data and would
limit the stream again short of 90% on one VC.

Header fields
~~~~~~~~~~~~~

The network header grew for the bridge, in four fields taken from its
reserved bits (20 before, 14 now), so a header still fits one flit. The
fields are in the shared package already, and with one socket the new
unit codes and the upper ``txn`` and ``trk`` bits are never used.

===========  ==========  ==========  ====================================================
field        release 1   now         why
===========  ==========  ==========  ====================================================
``dunit``    2 bits      3 bits      ``UNIT_SOCK_AGENT`` (4) and ``UNIT_SOCK_HOME`` (5)
``runit``    none        3 bits      the requester's unit, see below
``txn``      5 bits      6 bits      the proxy agent's 48 request trackers
``trk``      5 bits      6 bits      the proxy home's 56 trackers
===========  ==========  ==========  ====================================================

A home must tell the proxy agent from tile K-1's own agent by the unit
field, but ``dunit`` names the consumer, which for a request is always the
home. So every class Q message now carries
``runit``, the unit that sent it (``UNIT_AGENT``, ``UNIT_IOP`` or
``UNIT_SOCK_AGENT``), and a home copies it into every forward and Inv it
sends for that request. The owner or sharer then sends its Data or InvAck
to ``req`` with ``dunit`` equal to ``runit``. In one socket this is the
rule the agent already follows (``UNIT_IOP`` for FwdReadOnce and
``UNIT_AGENT`` otherwise), and with two sockets it also lets a forward
that the proxy home sends for itself (``UNIT_SOCK_HOME``) and one sent
for the proxy agent reach the right unit at node K-1.

RAMs
----

Arrays over 4,096 bits go to the PDK's macros through the usual wrappers,
as in "Carrizozo-DIR microarchitecture", section RAM mapping.

=============================  ============  ==============  ======================================  =========
array                          words x bits  wrapper         macros per instance                     at K-1
=============================  ============  ==============  ======================================  =========
proxy directory bank (2)       256 x 1,088   cz_ram_sp       4 fakeram7_256x256, 1 fakeram_256x64    10
fill RAM                       208 x 128     cz_ram_1r1w     4 fakeregfile_128x64 (two rows)         4
proxy agent data RAM           192 x 128     cz_ram_1r1w     4 fakeregfile_128x64 (two rows)         4
snoop queue entries            64 x 67       cz_ram_1r1w     2 fakeregfile_64x64                     2
=============================  ============  ==============  ======================================  =========

The proxy directory reuses the slice's mapping unchanged, since its rows
have the same width. The fill RAM holds one beat per word, 52 lines of 4
beats, and it is written from RSP and read by the second pass in the same
cycle. The bridge adds 20 macros to node K-1, which then holds 32 at
K = 8 and 34 at K = 2, where node 1 is also a memory bridge tile.

Buffers and flops
-----------------

=================================  ===================  ==============  ==============================================
buffer                             entries x bits       storage         what sets the size
=================================  ===================  ==============  ==============================================
proxy agent request register       1 x 130              flip-flops      one registered Q output
proxy agent snoop answer capture   1 x 640              flip-flops      one answer whole before it is passed on
link transmit register             1 x 133              flip-flops      one registered output
link receive register              1 x 133              flip-flops      one registered input
RSP receive buffer                 21 x 131             flip-flops      the RSP credit loop at ``LINK_DELAY`` = 8
proxy agent request trackers       48                   flip-flops      Little's law (see `Sizing`_)
proxy agent line buffers           4 x 587              flip-flops      4 data-carrying requests in flight, with the
                                                                        AMO fields
snoop arrival order                64 x 6               flip-flops      one entry per home node
proxy home trackers                56                   flip-flops      Little's law, plus 4 snoop trackers
proxy home line buffers            8 x 576              flip-flops      as in a slice, the last kept for snoops
=================================  ===================  ==============  ==============================================

The line buffers are two separate arrays, each within 4,096 data bits,
so they stay in flops like the slice's own.

Changes to other units
----------------------

The bridge touches the rest of the fabric in a few places. "Coherence
protocol" gives the rules, and this is where they land.

* Agents and the I/O port compare ``A[SOCK_BIT]`` with ``i_socket`` when
  the committed SOCKETS is 2, and send a request for a remote line to node
  K-1 with unit ``UNIT_SOCK_HOME``.
* A home records the other socket in the entry's tag bit at SOCK_BIT,
  which every line of its own directory has equal to its own socket, and
  its tag compare ignores that bit while SOCKETS is 2. The entry stays 68
  bits. The bit sits inside the tag for every SOCK_BIT from 15, since the
  tag starts at address bit 15 with 512 sets (and at bit 12 with the 64
  sets of the 1,024-entry layout build).
* A home tells the proxy agent from tile K-1's own agent by the unit
  field. It keeps at most one F message to the other socket unanswered,
  and a second tracker that needs one sleeps until the first is answered.
* A home takes NoCopy, the answer to a forward or an owner Recall from a
  socket that holds nothing. It reads memory for the requester where data
  was asked for and logs ERR_LINE_LOST, and a shared entry keeps the other
  socket's bit as a stale sharer. A request from the proxy agent that finds the entry
  naming the other socket as owner is also logged and served from memory,
  because that socket must have lost the line in a reset.
* With two sockets the slice of node K-1 takes no request, and node K-1's
  request ejection buffers serve the proxy home alone. The network
  interface of node K-1 gains the streams of both bridge parts, sends F
  and R with unit ``UNIT_SOCK_AGENT`` or ``UNIT_SOCK_HOME`` to them, and
  keeps VC 1 of the request router's local input for the proxy agent.
  Each of its class R VCs has a spill buffer of one Data packet (see
  "Network interface microarchitecture", The bridge's node).
* The network interface of every node gives a class R head for the proxy
  agent that stays in its column the low bit of its ``txn`` as ``ybit``,
  so the Data from the memory bridges of column K-1 climb that column on
  both R VCs ("Network interface microarchitecture", Injection).
* The register block holds SOCKET and LINK_CTRL. A commit sends SOCKETS
  and SOCK_BIT to every tile ahead of the remap table, and LINK_CTRL goes
  to node K-1 at once. LINK_STATUS and LINK_ERR come back over the
  readback bus from node K-1. The error receiver of node K-1 has four more
  sources (proxy home, proxy agent, link layer and the configuration
  check), and the check logs ERR_CONFIG when a remap entry of a commit
  with SOCKETS = 2 names its own node.

All of these are built, and the tile drives the home's socket inputs from
the committed SOCKETS and SOCK_BIT and the strap. The points below are
left open by the protocol and the interface specification, and we settled
them as follows.

* SOCKETS and SOCK_BIT ride in the upper data bits of each node's link
  record message (bit 32 for two sockets, bits 38:33 for SOCK_BIT), which
  every tile takes before the remap table. This adds no cycle, so a commit
  still takes ``K*K + 67`` cycles. LINK_CTRL and the clear of LINK_ERR
  are a fourth command of the control message, which only node K-1 takes.
* The configuration receiver of each tile decodes SOCK_BIT into a one-hot
  mask over the line address, zero with one socket. An agent or the I/O
  port then finds a remote line with an AND, an XOR with ``i_socket`` and
  an OR, with no index mux on the request path. The test picks the home
  node K-1 and unit ``UNIT_SOCK_HOME`` for the request and keeps the unit
  with the tracker, so the Unblock or the Put follows the request.
* A forward for a remote line can only come from the proxy home, so an
  agent sends the answers that go back to the forward's home (CopyBack,
  RecallAck, RecallData) with unit ``UNIT_SOCK_HOME`` for a remote line.
  Data and InvAck go to the forward's ``runit``, as the homes copy it.
* The configuration check runs in the configuration receiver of node
  K-1, which logs one ERR_CONFIG per offending entry and keeps the flag
  that holds the link out of training. The register block computes the
  same flag for STATUS.SOCK_CFG_ERR from its own table.
* The proxy home's corrected directory errors are ORed with the slice's
  into the one-a-cycle SBE count of node K-1. Only one of the two takes
  requests at a time, and an assertion checks that they never meet.

Reset
-----

Reset clears all control state. The link starts DOWN, every credit
counter at zero, and the proxy directory runs its init sweep (256 cycles
at 512 sets), during which the proxy home takes no request and the link
does not train. The RAM contents are not reset. The fill RAM, the data
RAM and the snoop queue entries are always written before they are read,
and the directory is covered by the sweep.

Verification
------------

Each part has tests of its own. The link layer has a testbench of two
link ends joined by a PHY model (``dv/sock_link``), a proof
(``formal/sock_link``) that joins two link ends through a PHY model with
stalls and proves the credit counts and the passage of every flit for all
time over one session, and a checker, ``cz_sock_link_sva``, bound into
every ``cz_sock_link`` (see "Carrizozo-DIR verification plan", Formal
proofs). A second proof (``formal/sock_snoop``) shows that the proxy
agent's snoop queue always sinks. The proxy agent and the proxy home have
unit testbenches (``dv/sock_agent`` and ``dv/sock_home``), and the global home's side is
tested in the home testbench (``home_sock_*``). The register block, the
network interface of node K-1, the agents and the I/O port have
two-socket cases in their own testbenches.

The two-socket testbench (``dv/sock``) joins two fabrics at K = 2, 3 and 8
through a PHY model with ``LINK_DELAY`` and random stalls of a whole
direction of up to 32 cycles, and one reference model spans both sockets
with one golden memory. Its tests are listed in ``dv/sock/tests.list``
and in "Carrizozo-DIR verification plan", section Two sockets. Those that
fail on the design as it stands are listed in ``dv/known_issues.list``
with what each shows. The largest gap is the 90% RSP target, which
``sock_stream_read_k8`` measures at 81% (see `Sizing`_).

Proxy home testbench
~~~~~~~~~~~~~~~~~~~~

``dv/sock_home`` tests ``cz_sock_home`` alone, at 64 sets
(``tb_sock_home``), at 4 (``tb_sock_home_small``), at 512
(``tb_sock_home_big``), and at 64 with 56 agents (``tb_sock_home_many``).
A transaction-level model written from this
document plays both sides. On the network side the agents keep an L2 state and the data of each line, issue GetS, GetM,
Upgrade, PutE and PutM, and answer forwards, Invs and Recalls as the agent
does, from the writeback buffer too. On the link side the far global home
answers each REQ after a random delay with RemoteData, RemoteGrant or
RemoteAck, keeps the socket's permission per line, holds a line busy until
its RemoteUnblock, and sends snoops against the 4 SNP credits. One golden
copy per line checks every fill, give-up and snoop answer. Ready signals
stall at random, a watchdog stops a hung run, and the checks at the end
cover the single-writer rule, credits, RemoteUnblocks and line credits.

The agents install an error fill as the interface specification says, and
mark the copy. Such a copy must get exactly one Recall, plain from S and
with ``owner`` from M, and no earlier copy of that kind may be left when
the next error fill of the line arrives, nor any at the close or at the
end. A plain Recall that finds an agent in E or M fails the test, since
the agent would log it. ``RECALL_HOLD`` makes an agent hold its answer to
such a Recall for that many cycles, ``ERR_PUT`` makes it evict an M line
from an error fill at once so that the PutM crosses the Recall,
``NO_LOSS`` fails a test on any error log or LOST pulse, and
``DATA_ERR_PCT`` makes the far home set ``err`` on that share of its
grants with data, which the agents then install as normal copies.

With ``AMO_PCT`` and ``DMA_PCT`` set, the agents also send AMOs on lines
they do not hold, and an I/O port at agent 0's node sends ReadOnce,
WriteLine and WritePartial with random data and byte masks. The far home
recalls the socket before it runs an AMO or a write, and it runs the AMO
on the golden copy with the testbench's own reference of the nine
operations. So the RemoteAMO's fields and operand, each DMA write's data
and mask, the old value that reaches the agent and the line that reaches
the I/O port are all checked against the model. ``KIND_COVER`` makes a
test fail unless each of the four kinds met a line with no local copy, a
shared line and an owned line.

=============================  ===============================================================
test                           case
=============================  ===============================================================
``sock_home_remote``           two passes of GetS, GetM and Upgrade, local forwards, Downgrades
``sock_home_remote_bp``        the same with outputs and link ready 40 to 50% of cycles
``sock_home_remote_lines``     24 lines over 4 sets
``sock_home_link_not_up``      error completions while the link is not up, no REQ sent
``sock_home_puts``,            owner PutE and PutM turned into RemotePutE and RemotePutM, stale
``sock_home_puts_bp``          Puts, held requests, with and without stalls
``sock_home_snoops``,          all five snoops against owned, shared, missing and given-up lines
``sock_home_snoops_bp``
``sock_home_mix_bp``           Puts and snoops on 5 lines with stalls
``sock_home_victims``,         directory victims with 64 lines in 2 of 4 sets, with snoops
``sock_home_victims_snoops``
``sock_home_link_down``,       a link down in mid-traffic, the close, the check that no copy is
``sock_home_link_down_dir4``   left, and traffic again after the link is back up
``sock_home_latency``          the zero-load latencies of `Latency`_, and NoCopy for a line the
                               socket does not hold
``sock_home_flush``,           the close of an empty directory in ``DIR_SETS + 6`` cycles, then
``sock_home_flush_dir4``       of one with GetS and GetM lines in the first sets, in at most 8
                               more cycles per line, at 512 and at 4 sets
``sock_home_trackers``         56 agents with long remote delays, so that 49 or more requests are
                               in the proxy home at once
``sock_home_kinds``            ReadOnce, AMO, WriteLine and WritePartial, each on a line with no
                               local copy, one shared by two tiles and one owned by a tile
``sock_home_kinds_random``,    the four kinds in random traffic with Puts and snoops, with and
``sock_home_kinds_bp``         without stalls, each kind seen on all three kinds of entry
``sock_home_kinds_victims``    the four kinds with directory victims at 4 sets
``sock_home_kinds_down``       each kind open at the far home when the link goes down, answered
                               with the close's error completion
``sock_home_kinds_link_down``  the four kinds in traffic across a link down and back up
``sock_home_kinds_not_up``     error answers of the four kinds while the link is not up
``sock_home_amo_reject``       a doubleword AMOADD at offset 4 and an AMO with operation 13,
                               each refused with AmoResult ``err``, an UNEXPECTED record with
                               message type AMO and the line, and no REQ. An aligned AMO and a
                               GetS then find both lines free.
``sock_home_err_copies``,      error fills at four link downs: a GetS and a GetM open at the far
``sock_home_err_copies_bp``,   home with their Recall answers held 300 cycles, which the close
``sock_home_err_copies_dir4``  must outlast, a GetM and a GetS of one line while the link is
                               down, an Upgrade of a named sharer, a PutM that crosses its
                               Recall, and an Upgrade that arrives while the link closes, with
                               7 error copies and one crossing PutM, at 64 sets, with stalls
                               and at 4 sets
``sock_home_link_down_err``    ``sock_home_link_down`` traffic with error copies evicted at once
                               and their Recall answers held 40 cycles
``sock_home_remote_err``       grants with ``err`` on 20% of RemoteData, then snoops and Puts
``sock_home_settled_open``     ``o_settled`` low while one or several error copies are open,
                               also with the link up, and rising once the last is back
``sock_home_settled_pipe``,    requests taken in each of the 8 cycles before the link comes up,
``sock_home_settled_pipe_bp``  so that one is in cycle 4 or 5 as it does, with and without
                               stalls
``sock_home_settled_sleeper``  a request asleep behind a GetM whose Recall answer outlasts the
                               close gets its error fill in DOWN, and the link comes up with
                               that copy open
``sock_home_settled_big``      the same at 512 sets
``sock_home_settled_hold``     an error fill whose R ready is held 500 cycles, with the link up
``sock_home_settled_kinds``,   the four kinds and random traffic across link downs, with every
``sock_home_settled_random``   test's check of ``o_settled``
=============================  ===============================================================

Every test of the testbench checks ``o_settled``: it must be low while an
error copy is open, in any link state, it must not fall while the link
stays up, and it must rise within 32 cycles once nothing can still fail.
