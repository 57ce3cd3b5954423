Carrizozo-DIR interface specification
=====================================

Carrizozo-DIR is the coherence fabric of a K by K tile die (K from 2 to 8,
8 in the product). Every tile has a private L2 cache with 64-byte lines, and
the fabric keeps those caches coherent with a sparse MESI directory whose
home slices are spread over the tiles. Memory sits behind four AXI4 masters
at bridge tiles on the west and east edges. Software configures the fabric
and reads its errors over APB3. This document describes everything that can
be seen at the ports of ``cz_fabric`` and in its registers. The coherence
messages inside the fabric are described in "Coherence protocol", and the
internal structure in "Carrizozo-DIR microarchitecture".

All struct types named here are in ``cz_pkg``. A "line" is a 42-bit line
address, which is physical address bits [47:6]. One clock (``i_clk``)
drives everything, and ``i_rst_n`` is a synchronous, active-low reset.

Nodes, tiles and addresses
--------------------------

A tile at column ``x`` and row ``y`` has the tile index ``t = y*K + x``,
which indexes the L2 port arrays of ``cz_fabric``. Column 0 is the west
edge and row 0 the north edge. Inside the fabric, and in every register,
header, table and mask, a tile is named by its node number ``n = 8*y + x``,
so node numbers are the same at every K and equal the tile index at K = 8.
At K = 7, for example, the tile in row 3 and column 3 has tile index 24 and
node number 27. Node numbers with ``x >= K`` or ``y >= K`` name no tile.
Their bits in every mask read as zero and cannot be set.

The home slice of a line is ``remap[cz_fold6(line)]``. ``cz_fold6`` XORs the
seven 6-bit groups of the line address, and ``remap`` is the 64-entry table
committed from the REMAP registers. After reset the table maps index ``i``
to the node of tile ``i mod (K*K)``, so every tile is home to some lines.

The memory bridge that serves a line is bridge ``b = cz_fold2(line)``, where
``cz_fold2`` XORs the 21 2-bit groups of the line address. Bridge ``b``
sits at node ``cz_bridge_node(K, b)``. Bit 0 of ``b`` selects the east
column (x = K-1) over the west column (x = 0), and bit 1 selects row
``(3*K)/4`` over row ``K/4``.

======  ==========================  =================  ==============
bridge  position                    node at K = 8      node at K = 2
======  ==========================  =================  ==============
0       x = 0, y = K/4              16                 0
1       x = K-1, y = K/4            23                 1
2       x = 0, y = (3*K)/4          48                 8
3       x = K-1, y = (3*K)/4        55                 9
======  ==========================  =================  ==============

The I/O port for DMA is placed at node 0. The routers of the four bridge
tiles and of node 0 must be alive in every bin.

Ports of cz_fabric
------------------

The fabric has four parameters. The shipped design uses the defaults, and
tests build smaller directories, for example a proxy directory of 4 sets
in which victims are frequent.

=================  ============  =====================================================
parameter          default       meaning
=================  ============  =====================================================
``K``              8             mesh size, 2 to 8
``DIR_SETS``       512           sets of each home slice's directory
``SOCK_DIR_SETS``  ``DIR_SETS``  sets of the bridge's proxy directory (see `Two
                                 sockets`_)
``LINK_DELAY``     8             the PHY's smallest one-way delay (see `Link port`_)
=================  ============  =====================================================

``DIR_SETS`` and ``SOCK_DIR_SETS`` must be powers of two of at least 4. The
port list is the same in every build. Arrays indexed by ``[K*K]`` are
indexed by tile index, and arrays indexed by ``[4]`` by bridge number.

L2 ports, one set per tile:

====================  ====  ===================  ==========================================
port                  dir   type                 meaning
====================  ====  ===================  ==========================================
i_l2_req_valid        in    logic                request beat valid
o_l2_req_ready        out   logic                request beat accepted
i_l2_req              in    cz_l2_req_t          request beat
o_l2_fill_valid       out   logic                fill beat valid
i_l2_fill_ready       in    logic                fill beat accepted
o_l2_fill             out   cz_l2_fill_t         fill beat
o_l2_probe_valid      out   logic                probe valid
i_l2_probe_ready      in    logic                probe accepted
o_l2_probe            out   cz_l2_probe_t        probe
i_l2_presp_valid      in    logic                probe response beat valid
o_l2_presp_ready      out   logic                probe response beat accepted
i_l2_presp            in    cz_l2_presp_t        probe response beat
====================  ====  ===================  ==========================================

Memory masters, one set per bridge (AXI4, 128-bit data):

=================================  ====  ============  ===========================
port                               dir   type          AXI channel
=================================  ====  ============  ===========================
o_mem_aw_valid, i_mem_aw_ready     o/i   logic         AW handshake
o_mem_aw                           out   cz_axi_ax_t   AWID, AWADDR, AWLEN, ...
o_mem_w_valid, i_mem_w_ready       o/i   logic         W handshake
o_mem_w                            out   cz_axi_w_t    WDATA, WSTRB, WLAST
i_mem_b_valid, o_mem_b_ready       i/o   logic         B handshake
i_mem_b                            in    cz_axi_b_t    BID, BRESP
o_mem_ar_valid, i_mem_ar_ready     o/i   logic         AR handshake
o_mem_ar                           out   cz_axi_ax_t   ARID, ARADDR, ARLEN, ...
i_mem_r_valid, o_mem_r_ready       i/o   logic         R handshake
i_mem_r                            in    cz_axi_r_t    RID, RDATA, RRESP, RLAST
=================================  ====  ============  ===========================

DMA slave (AXI4, 128-bit data): ``i_dma_aw_valid``, ``o_dma_aw_ready``,
``i_dma_aw``, ``i_dma_w_valid``, ``o_dma_w_ready``, ``i_dma_w``,
``o_dma_b_valid``, ``i_dma_b_ready``, ``o_dma_b``, ``i_dma_ar_valid``,
``o_dma_ar_ready``, ``i_dma_ar``, ``o_dma_r_valid``, ``i_dma_r_ready`` and
``o_dma_r``, with the same types as the memory masters.

Clock, reset, APB and interrupt:

=============  ====  ======  ===========================================
port           dir   width   meaning
=============  ====  ======  ===========================================
i_clk          in    1       the only clock, 2.5 ns target
i_rst_n        in    1       synchronous reset, active low
i_apb_psel     in    1       APB3 PSEL
i_apb_penable  in    1       APB3 PENABLE
i_apb_pwrite   in    1       APB3 PWRITE
i_apb_paddr    in    12      APB3 PADDR, byte address
i_apb_pwdata   in    32      APB3 PWDATA
o_apb_prdata   out   32      APB3 PRDATA
o_apb_pready   out   1       APB3 PREADY
o_apb_pslverr  out   1       APB3 PSLVERR
o_irq          out   1       interrupt, level, active high
=============  ====  ======  ===========================================

Handshakes
~~~~~~~~~~

Every channel is a valid/ready pair with AXI rules. A beat moves at a rising
edge where valid and ready are both high. Once a sender raises valid, it
keeps valid high and the payload unchanged until the beat moves. A receiver
may hold ready low as long as it likes and may raise ready before valid. The
fabric follows these rules on every output channel and relies on them on
every input channel. Beats of one multi-beat transfer (a PutM, a fill, a
probe response, an AXI burst) are contiguous on their channel. No other
transfer on that channel comes between its first and last beat, although
valid may drop between beats.

Reset and start-up
------------------

Reset is synchronous, and a single cycle with ``i_rst_n`` low is a complete
reset. While ``i_rst_n`` is low, every ready and every valid output of the
fabric (the L2 ports, the AXI ports and PREADY) is low, so no transfer is
accepted or offered in a reset cycle. The other outputs
take their reset values at the first rising edge with ``i_rst_n`` low. The
fabric has one reset domain. The L2s, the AXI slaves and masters and the
APB master are expected to be reset with it. A transfer that was in
progress when reset was asserted is lost, and the fabric keeps no memory
data, so nothing in memory is lost with it.

Reset clears all control state. The registers return to the values in the
register map, which describe a fault-free mesh with every tile alive. Two
things then hold traffic back:

* Every link of both networks is masked and message injection is held in
  every tile until software sets CONTROL.COMMIT. The commit delivers the
  registers to every tile and then releases injection.
* Each home slice writes every directory set as invalid after reset (the
  init sweep, at most 600 cycles at the default size) and takes no request
  until the sweep ends.

Neither drops anything. An L2 may send requests from the first cycle after
reset. The fabric accepts them while it has room (16 misses and 4
evictions in flight per tile, and two more requests of either kind queued
in front of them) and holds the rest with ready low. All of them complete after the commit. A
testbench or the boot firmware must therefore write any fault map it needs
and then CONTROL.COMMIT before it can expect a completion. With the reset
values, writing CONTROL.COMMIT = 1 alone is enough.

L2 port
-------

The fabric's coherence agent in each tile owns misses, probes and
writebacks, and the L2 owns lookups and its own array. The L2 sends requests
and probe responses, and the fabric sends fills and probes.

Requests
~~~~~~~~

======================  =================================  ======================================
request (op)            sent when the L2 holds the line    completion
======================  =================================  ======================================
L2_GETS                 not at all (I)                     FILL_E or FILL_S, four beats
L2_GETM                 not at all (I)                     FILL_M, four beats
L2_UPGRADE              in S                               FILL_UPGRADE (one beat) or FILL_M
L2_PUTE                 in E, evicting                     none
L2_PUTM                 in M, evicting                     none
L2_AMO                  in any state                       FILL_AMO, one beat
======================  =================================  ======================================

A request is one beat with ``last`` set, except PutE and PutM, which are
four beats with the same ``op`` and ``line`` and the line's data in order
(beat 0 holds bytes 0 to 15), with ``last`` set on the fourth beat only.
PutE carries the clean line because the agent keeps an evicted line until
home acknowledges the eviction, and serves any forward that reaches it in
the meantime from that copy. The ``data`` field is ignored for GetS, GetM
and Upgrade. An AMO carries
its operand in ``data[63:0]`` (the low word for a word AMO), its operation in
``amo_op``, its size in ``amo_dw`` (1 for a doubleword) and its byte offset
in the line in ``offset``, which must be aligned to the size. The other
fields are ignored when the op does not use them.

The L2 must follow these rules:

* It never has two requests outstanding for one line. A request is
  outstanding from its first beat until its completion is accepted. A PutE
  or PutM is outstanding until its last beat is accepted.
* It accepts fills and probes without waiting for any request of its own to
  be accepted or completed.
* It sends GetS and GetM only for a line it does not hold, and Upgrade only
  for a line it holds in S. It keeps that S line (no silent eviction) until
  the Upgrade completes or a probe invalidates the line. A line silently leaves S (no request). A line
  leaves E by PutE and M by PutM. A store to a line in E makes it M without
  any request.
* While a PutE or PutM waits to be accepted, the L2 keeps the line and
  answers probes for it. If a probe takes the line away (PROBE_INV), or
  downgrades it (PROBE_SHARE), the L2 still completes the Put unchanged.
  The agent forwards it, and home discards it as stale. Once the last beat of the Put is accepted, the
  L2 no longer holds the line and answers any probe for it with state I.

Fills
~~~~~

===============  =====  ===========================================================
kind             beats  meaning
===============  =====  ===========================================================
FILL_S           4      line data, install in S
FILL_E           4      line data, install in E (no other tile holds the line)
FILL_M           4      line data, install in M (the L2 may write it)
FILL_UPGRADE     1      the L2's S copy becomes M, data ignored
FILL_AMO         1      AMO completion, old value in ``data[63:0]``
===============  =====  ===========================================================

A fill carries the ``line`` of the request it completes, which identifies
that request because a line has at most one outstanding request. Four-beat
fills carry the line in order (beat 0 holds bytes 0 to 15) with ``last`` on
the fourth beat. ``err`` has the same value on every beat of a fill. A
four-beat fill with ``err`` is installed in its granted state like any other,
and its data is not to be trusted. ``err`` is set in four cases:

* the memory read behind the data ended with SLVERR or DECERR on some beat;
* an AMO that fails (see AMOs). ``data`` must then be ignored;
* a request that home cannot serve because its directory set holds a
  retired way (see Errors). GetS then completes with FILL_S, GetM and
  Upgrade with FILL_M, and the data is not defined;
* a request for a remote line that the link could not carry (see Reset of
  one socket), which completes as in the previous case.

An Upgrade can complete with FILL_M instead of FILL_UPGRADE, for instance
when a probe invalidated the L2's copy while the Upgrade waited, or when the
directory could not tell whether the L2 still held the line. The L2 must
accept FILL_M whether or not its copy is still present and replace the copy
with the fill data.

Probes
~~~~~~

=============  =============================  =====================================
kind           new L2 state                   probe response
=============  =============================  =====================================
PROBE_SHARE    S if the line was S, E or M    data when the line was E or M
PROBE_INV      I                              data when the line was E or M
PROBE_READ     unchanged                      data when the line was E or M
=============  =============================  =====================================

A probe names a line and an ``id`` (0 to 3). Up to four probes are in flight
at once, each with a different id, and an id is reused only after the full
response to its previous probe has been accepted. The L2 may answer probes
in any order. The response carries the probe's ``id`` and, in ``state``,
the L2's state of the line just before the probe. It is four beats with the
line data in order when that state was E or M, and one beat otherwise, with
``last`` on its final beat. A probe for a line the L2 does not hold is
answered with state I in one beat. That includes a line the L2 is waiting
to fill.

The fabric never presents a probe for a line while a fill of that line is
presented and not yet complete. A probe presented after the last beat of a
fill has moved sees the filled line. A probe may arrive for a line that has
an Upgrade, GetS or GetM outstanding, and the L2 answers it from its state
at that moment.

AMOs
~~~~

An L2 may send an AMO for a line in any state, I included. The agent
forwards it to the line's home, which serializes it with every other
request for the line. Home recalls every copy of the line, the requester's
own included, so while its AMO is outstanding the L2 may get a PROBE_INV for
the line and must answer it like any other probe, with the data when it
holds the line in E or M. Home then reads the line from that answer or from
memory, applies the operation, writes the line to memory and returns the
old value, and the agent completes the AMO with a one-beat FILL_AMO.
FILL_AMO installs nothing. The line stays in the state the probes left it
in, which after a successful AMO is I, so a later load or store of the line
misses as usual.

The operation is AMOSWAP, AMOADD, AMOXOR, AMOAND, AMOOR, AMOMIN, AMOMAX
(signed), AMOMINU or AMOMAXU (unsigned), added or compared at the size of
the operand. A word AMO reads and writes the 4 bytes at ``offset`` and a
doubleword AMO the 8 bytes there, and no other byte of the line changes.
The old value comes back in ``data[63:0]``, a word sign-extended to 64 bits.
The rest of ``data`` is not defined.

=================================================  ==========================  ===================
AMO                                                FILL_AMO                    memory
=================================================  ==========================  ===================
aligned, known ``amo_op``, memory read good        ``err`` 0, old value        new value written
``offset`` not a multiple of the size              ``err`` 1                   unchanged
(``offset[1:0]`` of a word, ``offset[2:0]`` of a
doubleword)
``amo_op`` not one of the nine operations          ``err`` 1                   unchanged
memory read behind the line ended with SLVERR or   ``err`` 1                   unchanged
DECERR
memory write of the new value ended with SLVERR    ``err`` 0, old value        what the slave kept
or DECERR
line whose directory set holds a retired way,      ``err`` 1                   unchanged
on a miss (see Errors)
any AMO in a build with ``CZ_NO_AMO``              ``err`` 1                   unchanged
=================================================  ==========================  ===================

A misaligned AMO and one with an unknown ``amo_op`` are rejected at home
before any copy of the line is touched, and home logs each as UNEXPECTED
with message type AMO and the line, which raises the interrupt when that
cause is enabled. A memory read or write error is logged by the bridge as
AXI. FILL_AMO does not wait for the memory write, so a failed write shows
only in that log.

``amo_dw`` is one bit, so every AMO has a known size. The L2 must be ready
for a PROBE_INV of the line while any AMO is outstanding, whatever its
outcome. In a build with ``CZ_NO_AMO`` the agent answers at once, sends no
message and leaves every copy of the line, the L2's own included, as it
is. Like any request, an AMO waits in the fabric while the tile's eviction
of its line has not been acknowledged by home, and the L2 must not send it
while it has another request outstanding for the line.

Memory masters
--------------

A bridge reads and writes whole 64-byte lines. Every AR and AW has ADDR =
``line << 6``, LEN 3, SIZE 4 (16 bytes), BURST INCR, LOCK 0, CACHE 0010
(normal, non-cacheable, non-bufferable) and PROT 000. Writes are
non-bufferable because home frees a line when the write response arrives,
so the response must mean that the data has reached memory. A bridge only
ever sends lines ``L`` with ``cz_fold2(L)`` equal to its own bridge number.

* Reads. Up to 32 reads are outstanding per bridge, each with an ARID that
  no other outstanding read of that bridge uses. The slave may return read
  data of different IDs in any order and may interleave their beats. The
  four beats of one read come in address order with RLAST on the fourth.
* Writes. Up to 16 writes are outstanding per bridge, each with an AWID
  that no other outstanding write of that bridge uses. W beats follow the
  order of the AWs, four per write with WLAST on the fourth. WSTRB is all
  ones for a full line and the line's byte mask for a partial write (only
  DMA writes through the I/O port give partial writes). The slave may accept W beats
  before or after their AW. B responses may come in any order.
* Order. At most one transaction (read or write) to a given line is
  outstanding on the memory masters at any time, because home serializes
  each line and frees it only after memory has answered. A slave may check
  this.
* Errors. A SLVERR or DECERR response is logged in the bridge tile's error
  record (code ERR_AXI, message type MemRead or MemWrite, and the line),
  once per read or write however many of its beats carry the error. Read
  data that came with an error still goes to the requester, and its fill
  has ``err`` set. A write that ends with an error is not retried, and no
  L2 is told of it. What the line holds afterwards is given under "Where
  requests meet".

``o_mem_r_ready`` and ``o_mem_b_ready`` may be low for any number of cycles.

DMA slave
---------

In the default build the DMA slave is the I/O port at node 0. It is an AXI4
slave with 128-bit data and 48-bit addresses, and its reads and writes are
coherent with every L2. A read returns the current value of each line, taken
from the cache that holds it in E or M (which keeps its copy and state) or
else from memory. A write takes every cached copy of its line away before
the new bytes reach memory.

The port cuts every burst into line runs. A run is a maximal sequence of
consecutive beats of the burst whose addresses fall in one 64-byte line.
The port reads every line that a read burst touches once, as a whole line,
and returns every run of that line from that copy. It writes every line
that a write burst touches once, as a whole line. The one exception is an
INCR burst that wraps at its 4 KB page (see Bursts). Up to 8 line reads and 8
line writes are in flight at once. The AR and AW channels each
hold two bursts that have not yet been cut, so the port can accept AR and
AW while all its line reads and writes are busy.

Bursts
~~~~~~

The port serves INCR and WRAP bursts with AxSIZE 0 to 4 (1 to 16 bytes a
beat). Beat addresses, the wrap boundary and the byte lanes of each beat are
those of the AXI specification. An INCR burst may have any AxLEN and may
start at an address that is not aligned to its size. A WRAP burst has 2, 4,
8 or 16 beats and starts at an address aligned to its size. An INCR burst
must not cross a 4 KB boundary, as AXI requires. If one does, the port wraps
it: the beat that would land on the next page goes to the start of the
burst's own page, and the later beats follow from there. The port neither
refuses nor logs such a burst, and answers it OKAY. Only a burst of 256
16-byte beats whose first beat lies past the first chunk of its line comes
back to that line. Its first and last runs then fall in one line and are
served as two line reads or two line writes, in burst order, so a read can
return two versions of that line.

Some examples with 16-byte beats:

* INCR at 0x1030 with ARLEN 4 reads 0x1030 (line 0x40) and 0x1040 to 0x1070
  (line 0x41), which is two runs.
* INCR at 0x1038 with ARLEN 0 reads the chunk at 0x1030, and the beat's
  byte lanes are 8 to 15.
* WRAP at 0x1020 with ARLEN 3 is one run (its 64-byte container is the
  line 0x40) with beats at 0x1020, 0x1030, 0x1000 and 0x1010.
* WRAP at 0x1050 with ARLEN 7 has a 128-byte container (lines 0x41 and
  0x40) and gives three runs: 0x1050 to 0x1070, then 0x1000 to 0x1030, then
  0x1040. A read reads line 0x41 once and returns both its runs from that
  copy. A write with the same AW writes line 0x41 once, with the bytes of
  both runs, after the last beat.
* INCR at 0x1FF8 with AWLEN 1 writes bytes 0x1FF8 to 0x1FFF (byte lanes 8
  to 15) and then 0x1000 to 0x100F. Line 0x80, on the next page, is not
  touched.
* INCR at 0x1010 with ARLEN 255 reads 0x1010 to 0x1FF0 and then 0x1000.
  Line 0x40 is read twice, first for the beats 0x1010 to 0x1030 and last for
  the beat 0x1000.

The port does not serve these bursts:

* FIXED bursts and the reserved burst type 0b11,
* AxSIZE above 4,
* WRAP bursts with another length, or with a start address that is not
  aligned to AxSIZE.

Such a burst sends nothing into the fabric and changes no memory. A read
gets ARLEN+1 beats with RRESP SLVERR, RDATA zero and RLAST on the last. A
write takes AWLEN+1 W beats and gets BRESP SLVERR. Either is logged with
code ERR_DMA, the message type ReadOnce for a read or WritePartial for a
write, and the line of AxADDR. It keeps its place in the order of its ID
like any other burst.

An exclusive access (AxLOCK 1) is performed as a normal access and answered
OKAY, never EXOKAY, which tells the master that the exclusive access
failed. AxCACHE and AxPROT are ignored.

Reads
~~~~~

The R beat of an address carries the whole 16-byte chunk of the line that
holds the address, on all 16 byte lanes, whatever the size of the beat.
Each line of a burst is read with one ReadOnce, so every beat that falls in
that line comes from one copy of the line, taken at one moment between the
acceptance of the AR and the first of those beats. The line that a burst
wrapping at 4 KB comes back to is read twice, once for each of its runs.

Bursts with one ARID return their beats in the order in which the bursts
were accepted. Bursts with different ARIDs may return in any order, and
their beats may interleave at run boundaries. The beats of one run are
never separated by other beats. The port may hold RVALID low between runs
and between beats.

Writes
~~~~~~

W beats follow the order of the AWs. A master may offer W beats before or
after their AW. The port takes the W beats of a run only once the AW of its
burst has been accepted and the run has an entry, so WREADY stays low until
then. The port counts AWLEN+1 beats per burst and does not check WLAST.

A byte is written when its WSTRB bit is set and it lies in the byte lanes of
its beat. Strobes outside the beat's lanes are ignored. A line whose 64
bytes the burst writes is sent as a full-line write, which invalidates
every cached copy and writes the line. Any other line is a partial write,
which recalls every copy and merges the written bytes into the latest data
of the line. A line with no strobe set is still performed as a partial
write that changes no byte.

Writes with one AWID are performed in order. The port sends a line write
to the line's home only after every earlier line write with its AWID has
been completed there. Line writes with different AWIDs overlap. BRESP
comes once every line write of the burst has been completed, so the whole
burst is visible to every access that starts after the B handshake.
Responses with one AWID come in the order of the AWs, and responses with
different AWIDs in any order.

Errors
~~~~~~

=====================================  ==============================================
event                                  at the port
=====================================  ==============================================
unsupported burst                      SLVERR on every beat or on B, logged (ERR_DMA)
a line read ends in error at home      RRESP SLVERR and RDATA zero on every beat of
(memory error, retired directory way)  the run, logged once per run (ERR_DMA, Data)
a line write ends in error at home     BRESP SLVERR for the burst, logged once per
                                       line (ERR_DMA, WriteDone)
=====================================  ==============================================

The other lines of a burst are performed normally, and whether a failed line
write reached memory is not defined. The port's errors go to the error
record of node 0. A message that reaches the port and that no run waits for
is dropped and logged with code ERR_UNEXPECTED, like any unexpected message.

Reset
~~~~~

While ``i_rst_n`` is low, AWREADY, WREADY and ARREADY are low and BVALID
and RVALID are low, so no transfer moves. Bursts in progress are lost
without a response, and a write burst may have been performed for some of
its lines and not for others. In the first cycle after reset AWREADY and
ARREADY are high, so an AW and an AR offered then are accepted at once.

Where DMA requests meet
~~~~~~~~~~~~~~~~~~~~~~~

=============================================  =================================================
case                                           outcome
=============================================  =================================================
DMA read and an L2 store or AMO to the line    every beat of the burst in that line returns
                                               the line before the store, or every one after
DMA read or write and a writeback of the line  the data of the PutE or PutM is the line's
                                               value until another access changes it. A read
                                               returns that data and a write's bytes end over
                                               it, whichever reaches home first
DMA write and an L2 access to the line         serialized at the home in arrival order, which
                                               is free
DMA read and DMA write to one line             no order unless the read is issued after the
                                               write's B, then the read sees the write
two DMA reads of one line                      each returns the line as it was at some moment
                                               after its own AR was accepted. Home takes them
                                               in either order, also on one ARID.
two DMA writes to one line, one AWID           performed in AW order
two DMA writes to one line, different AWIDs    performed in either order, each line whole, so
                                               every byte ends with one of the two values
lines of one burst                             each line read and each line write is atomic,
                                               the burst is not. Different lines can see
                                               different versions of memory
INCR burst that runs past its 4 KB page        wraps to the start of its page (see Bursts). A
                                               line it comes back to is read or written a
                                               second time, in burst order.
=============================================  =================================================

Builds without the I/O port
~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``CZ_NO_IOP`` the DMA slave answers every request with DECERR and has
no other effect:

* a write burst is accepted (AW first, then its W beats up to WLAST) and
  answered on B with BRESP DECERR and BID equal to AWID;
* a read burst is accepted and answered with ARLEN+1 R beats, each with
  RRESP DECERR, RDATA zero and RID equal to ARID, and RLAST on the last.

That port handles one write and one read at a time, answers each in the
order it was accepted and logs nothing.

APB3 and registers
------------------

The register block is an APB3 slave on the fabric clock. Registers are 32
bits wide and word aligned. PREADY is a registered output, so every access
has wait states:

====================================================  ==============================
access                                                wait states
====================================================  ==============================
read of a per-tile register (ERR_INFO to UNREACH_HI)  4
read of IRQ_STATUS                                    4
read of LINK_STATUS or LINK_ERR                       4
write while STATUS.BUSY is set                        held until BUSY clears, then 1
any other access                                      1
====================================================  ==============================

A read or write of an address that holds no register (including any address
that is not a multiple of 4) completes with PSLVERR set and has no effect.
A read then returns zero. Writes to read-only registers and read-only bits
are ignored without an error. Write-only bits read as zero.

Register map
~~~~~~~~~~~~

Reset values are given for K = 8 and the default build. Masks by node have
their LO word at the lower address, holding nodes 0 to 31, and their HI
word holding nodes 32 to 63.

======  ==================  ======  ==============================================  ===========
offset  name                access  contents                                        reset
======  ==================  ======  ==============================================  ===========
0x000   ID                  RO      part and version                                0x435A0100
0x004   CONFIG              RO      mesh size and build                             0x001F4008
0x008   CONTROL             WO      COMMIT, WAVE_START                              0x00000000
0x00C   STATUS              RO      commit and summary status                       0x00000004
0x010   IRQ_ENABLE          RW      interrupt enable by cause                       0x00000000
0x014   IRQ_STATUS          RW1C    interrupt status by cause                       0x00000000
0x018   ERR_CLEAR           WO      clear error records                             0x00000000
0x01C   RB_NODE             RW      node for the per-tile registers                 0x00000000
0x020   ERR_INFO            RO      selected tile: error record, code and count     0x00000000
0x024   ERR_LINE_LO         RO      selected tile: error line [31:0]                0x00000000
0x028   ERR_LINE_HI         RO      selected tile: error line [41:32]               0x00000000
0x02C   ERR_CAUSE           RO      selected tile: causes seen                      0x00000000
0x030   SBE_COUNT           RO      selected tile: corrected directory errors       0x00000000
0x034   UNREACH_LO          RO      selected tile: unreachable nodes 0-31           0x00000000
0x038   UNREACH_HI          RO      selected tile: unreachable nodes 32-63          0x00000000
0x040   ROUTER_ALIVE_LO     RW      router alive, by node                           0xFFFFFFFF
0x044   ROUTER_ALIVE_HI     RW                                                      0xFFFFFFFF
0x048   TILE_LIVE_LO        RW      core and home slice live, by node               0xFFFFFFFF
0x04C   TILE_LIVE_HI        RW                                                      0xFFFFFFFF
0x050   LINK_FAULT_H_LO     RW      east link of the node failed                    0x00000000
0x054   LINK_FAULT_H_HI     RW                                                      0x00000000
0x058   LINK_FAULT_V_LO     RW      south link of the node failed                   0x00000000
0x05C   LINK_FAULT_V_HI     RW                                                      0x00000000
0x060   ERR_PENDING_LO      RO      tile has an enabled cause pending, by node      0x00000000
0x064   ERR_PENDING_HI      RO                                                      0x00000000
0x068   UNREACH_PENDING_LO  RO      tile reports unreachable nodes, by node         0x00000000
0x06C   UNREACH_PENDING_HI  RO                                                      0x00000000
0x078   ERR_LOST_LO         RO      tile counted errors its record does not hold    0x00000000
0x07C   ERR_LOST_HI         RO                                                      0x00000000
0x080   SOCKET              RW      socket count, SOCK_BIT, socket number (bridge)  0x00002F01
0x084   LINK_CTRL           RW      link enable (bridge)                            0x00000000
0x088   LINK_STATUS         RO      link state and credits (bridge)                 0x00000000
0x08C   LINK_ERR            RW      link error counters (bridge)                    0x00000000
0x100   REMAP[i]            RW      home node of remap index i, at 0x100 + 4*i      see below
======  ==================  ======  ==============================================  ===========

The four registers marked "bridge" belong to the multi-socket bridge (see
`Two sockets`_). They exist in every build. In a build without the bridge
SOCKETS stays 1, LINK_CTRL keeps its value and acts on nothing, and
LINK_STATUS and LINK_ERR read 0.

Reset values that depend on K: CONFIG holds K, and the node masks have a
bit set for every real node only. At K = 7, ROUTER_ALIVE_LO and
TILE_LIVE_LO reset to 0x7F7F7F7F and the HI words to 0x007F7F7F. At K = 2
the LO words reset to 0x00000303 and the HI words to 0.

ID (0x000):

=======  ========  ===================================
bits     field     value
=======  ========  ===================================
31:16    PART      0x435A
15:8     MAJOR     1
7:0      MINOR     0
=======  ========  ===================================

CONFIG (0x004):

=======  ========  =====================================================
bits     field     value
=======  ========  =====================================================
3:0      MESH_K    K
14:8     TILES     K*K
16       FT        1 unless the build has ``CZ_NO_FT``
17       AMO       1 unless the build has ``CZ_NO_AMO``
18       IOP       1 unless the build has ``CZ_NO_IOP``
19       WAVE      1 when the reachability wave is built (as FT)
20       SOCK      1 unless the build has ``CZ_NO_SOCK``
=======  ========  =====================================================

CONTROL (0x008), write-only, reads as zero:

=====  ==========  ==================================================================
bit    field       effect of writing 1
=====  ==========  ==================================================================
0      COMMIT      deliver the registers to every tile, then enable injection
1      WAVE_START  with COMMIT: start the reachability wave after the delivery
=====  ==========  ==================================================================

A commit holds injection in every tile, delivers each node's link record
(computed from ROUTER_ALIVE and the LINK_FAULT masks, see below), then the
remap table and TILE_LIVE, and finally enables injection. It takes
``K*K + 67`` cycles. STATUS.BUSY reads 1 from the cycle in which the
write completes until the commit ends. Writes wait with PREADY low while BUSY is
set, so a second COMMIT starts a new commit after the first ends. The
registers take effect in the tiles only at a commit, except IRQ_ENABLE,
IRQ_STATUS and ERR_CLEAR, which act at once.

WAVE_START is carried to every tile with the final step of the commit, and
every tile starts its reachability wave in the same cycle. The wave takes
``2(K-1)`` rounds of one cycle, during which every tile holds injection
(nothing is dropped). Afterwards each tile routes only through ports from
which a fault-free minimal path continues, and drops and logs messages to
destinations it cannot reach. Without a wave the tiles keep the fault-free
table that reset gives. Builds with ``CZ_NO_FT`` ignore the bit.

STATUS (0x00C):

=====  ============  ===========================================================
bit    field         meaning
=====  ============  ===========================================================
0      COMMITTED     a commit has ended since reset
1      BUSY          a commit is running
2      WAVE_DONE     every alive tile reports its reachability wave done
3      IRQ           value of ``o_irq``
4      UNREACH       some alive tile reports unreachable live nodes
5      ERR_LOST      some alive tile has counted an error that its record does
                     not hold (ERR_LOST is not zero)
6      SOCK_CFG_ERR  the last commit had SOCKETS = 2 and a remap entry naming
                     node K-1 (see `Bridge errors`_)
=====  ============  ===========================================================

WAVE_DONE resets to 1 and reads 0 while any alive tile runs a wave.

IRQ_ENABLE (0x010), IRQ_STATUS (0x014) and ERR_CAUSE (0x02C) share one
layout, a bit per error cause. Bit ``c`` stands for error code ``c+1`` of
``cz_err_e``:

=====  ===============  ==========================================
bit    cause            logged by
=====  ===============  ==========================================
0      DIR_SBE          home, corrected directory error
1      DIR_DBE          home, uncorrectable directory error
2      UNEXPECTED       agent or home, unexpected message, or an AMO
                        that home rejects (misaligned, unknown operation)
3      UNREACHABLE      network interface, message dropped
4      AXI              memory bridge, error response
5      DMA              I/O port, burst it does not support
6      LINK             multi-socket bridge, link down or mismatch
7      LINE_LOST        home or proxy home, a line may have lost data
8      CONFIG           node K-1, remap entry naming it with two sockets
=====  ===============  ==========================================

IRQ_STATUS bit ``c`` reads 1 when some alive tile has cause ``c`` set.
Writing 1 to a bit clears that cause in every tile. A cause that a tile
logs in the same cycle as the clear stays set. ``o_irq`` is high while some
alive tile has a cause set whose IRQ_ENABLE bit is 1. It follows a change
within five cycles of the write that made it, so it can still be high in
the first cycles after a write that clears the last pending cause.
While IRQ_ENABLE is zero, ``o_irq`` and ERR_PENDING stay low whatever the
tiles drive. A router that is dead but still set in ROUTER_ALIVE can drive
its summary wire at random, so firmware writes ROUTER_ALIVE before it sets
any IRQ_ENABLE bit.

ERR_CLEAR (0x018), write-only:

=====  ========  =============================================================
bits   field     effect
=====  ========  =============================================================
5:0    NODE      node whose error record, count and SBE_COUNT are cleared
8      ALL       when 1, clear every tile's record and ignore NODE
=====  ========  =============================================================

After a clear the record reads as zero (VALID, CODE, MSG, COUNT and both
line words) until the next error. An error that the tile logs in the same
cycle as the clear is kept and becomes the first record. ERR_CLEAR leaves
the cause bits alone, so they are cleared through IRQ_STATUS.

RB_NODE (0x01C) bits 5:0 select the node that the per-tile registers at
0x020 to 0x038 read from. A per-tile register of a node that is not alive,
or that names no tile, reads as zero.

ERR_INFO (0x020):

=======  ========  ===============================================================
bits     field     meaning
=======  ========  ===============================================================
0        VALID     the tile holds an error record
1        LOST      COUNT is 2 or more, so an error was counted but not recorded
7:4      CODE      ``cz_err_e`` code of the first error since the last clear
12:8     MSG       type of the message that was being handled (codes below)
31:16    COUNT     errors reported since the last clear, first included, saturating
=======  ========  ===============================================================

MSG codes are GetS 0, GetM 1, Upgrade 2, PutE 3, PutM 4, AMO 5, ReadOnce 6,
WriteLine 7, WritePartial 8, FwdGetS 9, FwdGetM 10, FwdReadOnce 11, Inv 12,
Recall 13, MemRead 14, MemWrite 15, Data 16, Grant 17, InvAck 18,
RecallAck 19, RecallData 20, CopyBack 21, PutAck 22, Unblock 23,
MemWriteAck 24, AmoResult 25, WriteDone 26, Downgrade 27 and NoCopy 28.
ERR_LINK uses the field for its reason instead (see Bridge errors).

ERR_LINE_LO (0x024) holds bits [31:0] of the recorded line (address bits
[37:6]) and ERR_LINE_HI (0x028) bits [41:32] in its bits 9:0. SBE_COUNT
(0x030) holds in bits 15:0 the number of corrected directory errors since
the last clear, saturating at 0xFFFF. These do not take the record, so a
stream of corrected errors cannot hide the first real one.

UNREACH_LO and UNREACH_HI (0x034, 0x038) hold the live destinations by node
that the selected tile cannot reach on a minimal fault-free path, as found
by the last wave. They read as zero before the first wave and in builds
with ``CZ_NO_FT``. Boot firmware reads them after a wave and fuses off
further tiles where a live pair has no minimal path.

ROUTER_ALIVE (0x040, 0x044) has a bit per node whose routers work.
TILE_LIVE (0x048, 0x04C) has a bit per node whose core, L2 and home slice
work. A live tile must be alive. The register block also uses its own
ROUTER_ALIVE value at once (without a commit) to gate every tile's
readback word and summary bits, so a dead tile cannot disturb a register
read or the interrupt, whatever it drives.

LINK_FAULT_H (0x050, 0x054) bit ``n`` marks the link between node ``n`` and
its east neighbour ``n+1`` as failed, and exists for ``x < K-1``.
LINK_FAULT_V (0x058, 0x05C) bit ``n`` marks the link between node ``n`` and
its south neighbour ``n+8`` as failed, and exists for ``y < K-1``. A failed
link is removed from both networks.

ERR_PENDING (0x060, 0x064) bit ``n`` is set while node ``n`` is alive and has
a cause set whose IRQ_ENABLE bit is 1. UNREACH_PENDING (0x068, 0x06C) bit
``n`` is set while node ``n`` is alive and reports unreachable live nodes
(always zero in builds with ``CZ_NO_FT``). ERR_LOST (0x078, 0x07C) bit ``n``
is set while node ``n`` is alive and its ERR_INFO.LOST is set. It follows
the tile within three cycles and is cleared by ERR_CLEAR of that node.

REMAP[i] (0x100 + 4*i, i = 0 to 63) holds in bits 5:0 the home node of remap
index ``i``. Its reset value is the node of tile ``j = i mod (K*K)``, which
is ``8*(j div K) + (j mod K)``. At K = 8 that is ``i``. At K = 7, index 7
maps to node 8 (tile 7 is row 1, column 0) and index 49 to node 0.

Link records
~~~~~~~~~~~~

At a commit each node gets a record of its own links. Node ``n``'s link in
direction ``d`` is good when node ``n`` and its neighbour in ``d`` both
exist and are alive and the link is not marked failed. A node is
potentially faulty (PF) when it is alive and at least one link to an
existing neighbour is not good. Each node also receives the PF bits of its
four neighbours (zero off the mesh edge). A router accepts nothing from a
link that is not good. For example, at K = 7 with node 27 dead, node 26 has
its east link not good and is PF, and node 28's west neighbour is node 27,
which is not alive and therefore not PF.

Interrupt and error log
-----------------------

Each tile keeps its own error record and cause bits:

* the first error since the last ERR_CLEAR of that tile (code, message type
  and line), and a count of all errors since then;
* a count of corrected directory errors (SBE_COUNT);
* one cause bit per error code, cleared through IRQ_STATUS.

Several units of a tile can report an error in the same cycle. Every
report is counted in ERR_INFO.COUNT and sets its own cause bit. When the
tile holds no record, the report of the first source in the table below
becomes the record. Every other report of that cycle, and every report
while a record is held, is counted only, and ERR_INFO.LOST and the tile's
bit in ERR_LOST are set. For example, an unexpected message at the agent in
the same cycle as an unreachable drop at the network interface of a tile
with no record leaves the agent's record, COUNT 2, LOST 1 and cause bits 2
and 3 set.

======  ================================  =====================================
source  unit                              reports
======  ================================  =====================================
0       home (``cz_home``)                DIR_DBE, UNEXPECTED
1       agent, class F intake             UNEXPECTED
2       agent, answers to class F         UNEXPECTED
3       agent, miss trackers              UNEXPECTED
4       agent, writeback acknowledgement  UNEXPECTED
5       network interface                 UNREACHABLE
6       memory bridge                     AXI, UNEXPECTED (bridge tiles only)
7       I/O port                          DMA, UNEXPECTED (node 0 only)
======  ================================  =====================================

Each source reports at most one error a cycle. Corrected directory errors
are counted in SBE_COUNT and set cause DIR_SBE, and never take the record
or count in COUNT.

=========================================  ==============================================
error                                      what the fabric does
=========================================  ==============================================
directory single-bit error                 corrected, counted in SBE_COUNT, cause DIR_SBE
directory double-bit error                 way retired until reset, logged, cause DIR_DBE
message the receiving state does not       logged with type and line, message dropped,
expect                                     cause UNEXPECTED
destination unreachable at injection       logged, message dropped, cause UNREACHABLE
AXI error response at a bridge             logged, cause AXI, read data delivered with
                                           ``err``, a failed write not retried
APB access to an undefined address         PSLVERR, not logged
DMA burst the port does not support        SLVERR, logged, cause DMA
=========================================  ==============================================

A retired way is never used again until reset. Until then a request whose
line misses in a set that holds a retired way is answered with an error
fill (see Fills), because the retired way may have held that line. The
directory does not record the requester, so coherence of that line is no
longer guaranteed. A request that hits a valid way in that set is served
normally.

A dropped message leaves its transaction unfinished, so the L2 request it
belongs to may never complete. Firmware avoids this by fusing off tiles
until every pair of live tiles is reachable.

Firmware sequence for an error: read IRQ_STATUS to see the causes, read
ERR_PENDING to find the tiles, select each in RB_NODE and read its ERR_INFO
and ERR_LINE words, clear the records with ERR_CLEAR and the causes with
IRQ_STATUS.

Where requests meet
-------------------

=========================================  =============================================================
case                                       outcome
=========================================  =============================================================
two L2s request one line                   home serves them one at a time in the order they reach it,
                                           which is free. Each gets a correct completion.
requests of one L2 to different lines      completions come in any order
more requests from one L2 than its agent   held at the L2 port with ready low until a miss tracker or
has room for                               writeback buffer frees, never refused
more requests at one home than it has      wait inside the fabric and are served in turn. Only their
trackers, or for a set whose ways all      latency changes.
have trackers
fills to one L2                            in any order, each contiguous
probes to one L2                           up to four in flight, answered in any order
probe and fill for one line at one L2      never presented together. A probe after the fill sees it.
probe for a line whose Put waits           L2 answers from the line it kept, the Put is then discarded
probe for a line with a request pending    answered from the L2's present state (I for a GetS or GetM)
PutM crossing another tile's GetM          the other tile gets the PutM's data, the PutM is discarded
PutE crossing another tile's GetS or GetM  the other tile gets the PutE's data, the PutE is discarded
Put crossing a recall of its line (a       the recall takes the Put's data. A victim writes M data to
directory victim, an AMO, a DMA write)     memory, an AMO works on it, a partial DMA write merges into
                                           it and a full-line write replaces it. The Put is then
                                           discarded.
request for a line after its own Put       waits in the fabric until home acknowledges the Put, then
                                           is served as usual
Upgrade whose S copy was invalidated       completes with FILL_M and current data
AMO and other requests to one line         serialized at home in arrival order, which is free. The AMO
                                           reads the value the earlier requests left.
AMO from an L2 that holds the line         PROBE_INV for the line before FILL_AMO
DMA and L2 on one line                     serialized at home in arrival order, which is free
directory victim of a line L2s hold        PROBE_INV to every copy, and M data is written to memory.
                                           A later request for the line misses as usual
directory victim of a line with an         PROBE_INV to the sharer, whose Upgrade then completes with
Upgrade outstanding                        FILL_M and the line's data from memory
two writes or a read and a write to one    never outstanding together on the memory masters
line in memory
memory write behind a PutM, a dirty        logged at the bridge (AXI, MemWrite and the line) and not
copy-back or a victim recall ends with     retried. No L2 is told. The directory ends as if the write
SLVERR or DECERR                           had worked, with no copy after a PutM or a victim recall
                                           and both sharers after a copy-back. Memory holds what the
                                           slave kept, and the next read of the line from memory
                                           returns that, with ``err`` clear unless that read fails
                                           too. The sharers of a failed copy-back keep the newer data,
                                           so a later GetS can get S with memory's older data beside
                                           them.
request to a set with a retired way        hit: served. Miss: error fill, see Fills. A PutM whose
                                           entry was in the retired way is acknowledged and its data
                                           dropped, so memory keeps an older value.
unreachable destination                    message dropped and logged, its transaction does not finish
=========================================  =============================================================

Register accesses and reset meet traffic as follows. APB3 has one master,
so two accesses never overlap, and each one sees every write completed
before it except where the table says otherwise.

=========================================  =============================================================
case                                       outcome
=========================================  =============================================================
write to the fault map or the remap table  kept in the register block. The tiles keep the tables of the
during traffic                             last commit, so traffic does not notice. ROUTER_ALIVE also
                                           gates the readback and the summaries at once.
COMMIT during traffic, with the tables of  every tile holds its new packets while the commit runs
the last commit and without WAVE_START     (about K*K+67 cycles). Packets already in the networks are
                                           delivered, and every transaction completes.
COMMIT during traffic that changes a       not supported (see Firmware rules), and the outcome is not
table, or WAVE_START during traffic        defined. A changed remap entry gives a line a second home, a
                                           link that turns bad strands the flits on it, and a head that
                                           reaches a router during a wave is routed without its table,
                                           so data can be lost and requests can hang.
APB write during a commit                  held with PREADY low until the commit ends
error logged while firmware reads the      the record keeps the first error since its last clear, so
tile's record                              CODE, MSG and both line words belong to one error unless an
                                           ERR_CLEAR comes between the reads. COUNT and LOST can grow
                                           between reads.
read of a summary (ERR_PENDING, ERR_LOST,  can still show the value from before the write. ERR_LOST
UNREACH_PENDING, STATUS bits 2 to 5) just  follows within three cycles and the others within five, like
after a write that changes it              ``o_irq``. IRQ_STATUS, ERR_CAUSE and the other per-tile
                                           registers already show the write.
STATUS read as a commit with WAVE_START    the read that first shows BUSY clear can still show
ends                                       WAVE_DONE 1 from before the wave. Every later read shows the
                                           wave's progress.
reset during traffic                       every transfer in progress is lost without a response (see
                                           Reset and start-up). A writeback or DMA write that the
                                           fabric had taken may or may not have reached memory, so its
                                           line holds the old or the new value, as far as memory took
                                           it.
=========================================  =============================================================

Latency figures
---------------

These figures hold at zero load and can be measured inside the fabric:

* A directory hit emits the first flit of home's first message at most 8
  cycles after the request's head flit is in the home router's local
  output (ejection) register. Cycle 0 is the cycle the head flit is there,
  and the first flit is valid at that router's local input by cycle 8.
* A head flit advances one hop every 3 cycles, and a single-flit packet one
  hop every 2 cycles, link traversal included.
* On a fault-free 8 by 8 response network under uniform random single-flit
  traffic, accepted throughput reaches 0.30 flits per node per cycle.

Firmware rules
--------------

* Write the fault map (ROUTER_ALIVE, TILE_LIVE, LINK_FAULT_H and
  LINK_FAULT_V) and the remap table, then COMMIT. Nothing moves until the
  first commit.
* Map every remap index to a live tile. Keep the routers of node 0 and of
  the four bridge nodes alive, and make every live tile alive.
* Change the tables and commit again, or start a wave, only while the
  fabric is idle, with no request outstanding at any L2 port and no DMA
  transfer in progress. A commit that leaves every table as it was and does
  not set WAVE_START may come at any time, and only pauses traffic.
  Requests accepted before the first commit are sent with the remap table's
  reset value, so a boot that changes the remap table must do so before any
  L2 sends a request.
* Fuse off tiles until every pair of live tiles has a minimal path of good
  links, and every live tile has one to and from each memory bridge node
  and node 0, whose routers carry memory and DMA traffic even when their
  own tiles are fused off.

Two sockets
-----------

This section says what two joined sockets show at their ports and
registers. The bridge is built in the default build, and ``CZ_NO_SOCK``
leaves it out. The two-socket tests that still fail are listed as known
issues in the README.
The bridge's inside is described in "Multi-socket bridge
microarchitecture" and its messages in "Coherence protocol".

Two Carrizozo-DIR fabrics, each called a socket, can share one 48-bit
physical address space over a chip-to-chip link. Each socket is a whole
``cz_fabric`` with its own L2s, memory, DMA port and registers, and the
two are joined port to port through a PHY that lies outside the fabric.
Every line has one home socket, given by address bit ``A[SOCK_BIT]``.
Socket 0 homes the lines with that bit clear and socket 1 the lines with it
set, and inside its home socket a line keeps the home slice
``remap[cz_fold6(line)]``. A line homed in the other socket is a remote
line. An L2 or the DMA port requests a remote line exactly like a local
one, and it sees one coherent memory across both sockets. Only the
latency and the error cases differ.

The bridge (``cz_sock``) is placed in the tile at node K-1, the north-east
corner (node 7 at K = 8, node 2 at K = 3 and node 1 at K = 2). With one
socket, which is the reset state (SOCKETS = 1), every line is local, the
link stays down, and the fabric behaves as the rest of this document
describes.

Sockets and addresses
~~~~~~~~~~~~~~~~~~~~~

The strap ``i_socket`` gives the socket number. The two joined sockets
must have different numbers, and the strap must not change while
``i_rst_n`` is high. SOCKETS, SOCK_BIT and the socket number are in the
SOCKET register. SOCKETS and SOCK_BIT take effect in the tiles at a
commit, like the remap table.

While the committed SOCKETS is 2, a line is remote when
``A[SOCK_BIT]`` differs from ``i_socket``. SOCK_BIT lies between 15 and 47
and resets to 47, so by default each socket homes one half of the address
space. For example, with SOCK_BIT = 40, socket 0 homes the addresses
0x0000_0000_0000 to 0x00FF_FFFF_FFFF, socket 1 the next 1 TiB, socket 0
the next, and so on.

With two sockets the slice of node K-1 is no home. The remap table must
not name node K-1, and a commit that leaves such an entry while SOCKETS
is 2 is a configuration error (see `Bridge errors`_). The router of node
K-1 must be alive in every bin, like the routers of the memory bridge
tiles. The core and L2 of node K-1 may be live and use the fabric as any
other tile does.

Link port
~~~~~~~~~

The link port is a pair of one-way channels, all on ``i_clk``. The PHY
carries every output of the port to the matching input of the other
socket, so ``o_sock_tx_*`` of one socket drives ``i_sock_rx_*`` of the
other, and ``o_sock_rx_credit`` drives the other socket's
``i_sock_tx_credit``. What one socket sends in one cycle, its flit, its
credits or both, is a beat. Every beat arrives unchanged and in the order
sent, at least ``LINK_DELAY`` cycles later. The PHY may hold a whole
direction back for up to 32 cycles at a time, for its own clock
compensation for example, and after each hold it passes at least one
waiting beat before it holds that direction again. It never drops,
duplicates or reorders anything. A direction with beats waiting therefore
delivers one at least every 33 cycles. The parameter ``LINK_DELAY``
(default 8, at least 1) is the PHY's smallest one-way delay and must be
the same in both sockets. The buffers are sized for it, so a longer delay
lowers the link's throughput but never breaks it. There is no ready
signal, and credits alone say when a flit may be sent.

==================  ====  =====================  =============================================
port                dir   type                   meaning
==================  ====  =====================  =============================================
i_socket            in    logic                  socket number strap
o_sock_tx_valid     out   logic                  a flit is sent this cycle
o_sock_tx_class     out   ``cz_sock_class_e``    its link class
o_sock_tx_flit      out   ``cz_flit_t``          head, tail and 128-bit payload
i_sock_tx_credit    in    logic [3]              one credit returned per class (REQ, SNP, RSP
                                                 in bits 0, 1, 2)
i_sock_rx_valid     in    logic                  a flit arrives this cycle
i_sock_rx_class     in    ``cz_sock_class_e``    its link class
i_sock_rx_flit      in    ``cz_flit_t``          head, tail and 128-bit payload
o_sock_rx_credit    out   logic [3]              one credit returned per class to the sender
==================  ====  =====================  =============================================

Every output of the port comes from a register, and every input goes into
one. While ``i_rst_n`` is low, ``o_sock_tx_valid`` and ``o_sock_rx_credit``
are low from the first clock edge of the reset, and the inputs are
ignored. A flit or credit that leaves in the cycle in which reset is first
asserted was computed before it and is valid. The two sockets may be reset
at different times.

The port list is the same in every build. A build without the bridge
(define ``CZ_NO_SOCK``) holds ``o_sock_tx_valid`` and
``o_sock_rx_credit`` low and ignores the link inputs. Its SOCKETS field
stays 1, a write that sets it to 2 completes with PSLVERR, and
LINK_STATUS reads 0.

The link has three credited classes and one class for link control. A
class never waits on another, and the receiver keeps a separate path for
each.

=====  ====  ==========================================  ========================================  ======================
class  code  carries                                     one credit stands for                     credits after link-up
=====  ====  ==========================================  ========================================  ======================
REQ    0     requests and give-ups from the proxy home   a request tracker of the far proxy agent  48
SNP    1     snoops from the homes of the socket         a snoop tracker of the far proxy home     4
RSP    2     responses, snoop answers, RemoteUnblock     a flit slot of the far RSP buffer         2*LINK_DELAY + 5
                                                                                                   (21 at the default)
CTRL   3     link-up, idle and link-down flits           nothing, always taken                     none
=====  ====  ==========================================  ========================================  ======================

These rules hold on the link:

* A packet is a header flit followed by 0, 1, 4 or 5 data flits, with the
  head bit on the first flit and the tail bit on the last. All flits of a
  packet have one class. Packets of different classes may interleave flit
  by flit, and packets of one class never interleave.
* A REQ or SNP packet spends one credit of its class with its head flit,
  and its data flits spend none. In addition, the proxy home keeps at most
  4 REQ packets with data open at once, one for each line buffer of the
  far proxy agent. Such a packet is open from its head until its answer on
  RSP arrives.
* Every RSP flit spends one RSP credit.
* CTRL packets are single flits and spend no credit.
* A receiver returns at most one credit per class in a cycle, and a
  sender may spend a credit in the cycle after it arrives.

The REQ and SNP credits reserve the far side's trackers (and line
buffers) end to end, so a receiver always takes a REQ or SNP flit in the
cycle after it arrives. RSP never waits on an earlier class either,
because every RSP message goes into storage that was reserved before its
cause was sent, or on into the response network, which always sinks.
Each RSP credit is one slot of the receive buffer, which is sized to
the credit loop so that RSP alone can carry one flit every cycle. How the
figures follow from the loop is shown in "Multi-socket bridge
microarchitecture".

Link packets
~~~~~~~~~~~~

The header flit of a REQ, SNP or RSP packet holds a ``cz_sock_hdr_t``.
Fields a message does not use are sent as zero and ignored.

=======  ============  ==================================================================
bits     field         meaning
=======  ============  ==================================================================
3:0      kind          message type within the class (tables below)
45:4     line          line address
51:46    home_trk      the requesting proxy home tracker, echoed in its answer
57:52    agent_trk     the proxy agent tracker that serves a request
63:58    slot          the node of the home that sent a snoop, echoed in its answer
65:64    grant         ``cz_grant_e`` of RemoteData
66       err           error completion
67       dirty         the data differs from memory
68       owner         a Recall to the owner
72:69    amo_op        ``cz_amo_e`` of a RemoteAMO
73       amo_dw        doubleword AMO
79:74    offset        byte offset of a RemoteAMO in the line
127:80   reserved      zero
=======  ============  ==================================================================

Data flits carry the line in order, the first line flit holding bytes 0
to 15. The
operand of a RemoteAMO and the old value of a RemoteAmoResult sit in
``payload[63:0]`` of their one data flit. The first data flit of a
RemoteWritePartial holds the byte mask in ``payload[63:0]`` (bit i is byte
i), and the four line flits follow.

REQ messages (sent by the proxy home of the requesting socket, taken by
the proxy agent of the home socket):

====  ==================  ==========  =========================================  ======================================
kind  message             data flits  fields                                     sent for
====  ==================  ==========  =========================================  ======================================
0     RemoteGetS          0           line, home_trk                             a GetS that the socket cannot serve
1     RemoteGetM          0           line, home_trk                             a GetM, or an Upgrade handled as GetM
2     RemoteUpgrade       0           line, home_trk                             an Upgrade while the socket holds S
3     RemoteReadOnce      0           line, home_trk                             a ReadOnce with no owner in the socket
4     RemoteAMO           1           line, home_trk, amo_op, amo_dw, offset     an AMO
5     RemoteWriteLine     4           line, home_trk                             a WriteLine
6     RemoteWritePartial  5           line, home_trk                             a WritePartial
7     RemotePutE          0           line, home_trk                             the socket gives up E
8     RemotePutM          4           line, home_trk                             the socket gives up M
9     Downgrade           0, or 4     line, home_trk, dirty                      the socket goes from E or M to S
                          with dirty
====  ==================  ==========  =========================================  ======================================

SNP messages (sent by the proxy agent of the home socket on behalf of one
of its homes, taken by the proxy home of the other socket):

====  ===========  ==========  =====================  ==========================================
kind  message      data flits  fields                 meaning
====  ===========  ==========  =====================  ==========================================
0     FwdGetS      0           line, slot             the socket must go to S and send the data
1     FwdGetM      0           line, slot             the socket must give up the line and its data
2     FwdReadOnce  0           line, slot             the socket must send the data and keep its state
3     Inv          0           line, slot             the socket must drop its S copies
4     Recall       0           line, slot, owner      the socket must drop every copy, with the
                                                      data when ``owner`` is set
====  ===========  ==========  =====================  ==========================================

RSP messages (answers to REQ go to the proxy home, answers to SNP and
RemoteUnblock go to the proxy agent):

====  ===============  ==========  ===============================  ===================================================
kind  message          data flits  fields                           meaning
====  ===============  ==========  ===============================  ===================================================
0     RemoteData       4           line, home_trk, agent_trk,       the combined response with data and the grant
                                   grant, err
1     RemoteGrant      0           line, home_trk, agent_trk        an Upgrade granted without data
2     RemoteAck        0           line, home_trk, err              a give-up acknowledged
3     RemoteAmoResult  1           line, home_trk, err              the AMO's old value
4     RemoteWriteDone  0           line, home_trk, err              a DMA write performed
5     InvAck           0           line, slot                       S copies dropped
6     RecallAck        0           line, slot                       every copy dropped, no data
7     RecallData       4           line, slot, dirty                every copy dropped, with the data
8     CopyBack         4           line, slot, dirty                answer to FwdGetS, the data goes both to the
                                                                    requester (grant S) and back to the home
9     Data             4           line, slot                       answer to FwdGetM or FwdReadOnce, the data goes
                                                                    to the requester
10    NoCopy           0           line, slot                       answer to FwdGetS, FwdGetM, FwdReadOnce or an
                                                                    owner Recall, the socket holds no copy and no
                                                                    data
11    RemoteUnblock    0           line, agent_trk                  the requester in the socket has its fill
====  ===============  ==========  ===============================  ===================================================

RemoteData and RemoteGrant are followed by RemoteUnblock once the L2 or
DMA port that asked has its fill. RemoteAck, RemoteAmoResult and
RemoteWriteDone close their request without one. An error completion is
the answer with ``err`` set, and its data flits are not defined.

CTRL messages have no header fields beyond these:

=======  ========  ==========================================================
bits     field     meaning
=======  ========  ==========================================================
3:0      kind      0 LinkInit, 1 LinkIdle, 2 LinkDown
4        ack       (LinkInit) the sender has received a LinkInit
5        socket    (LinkInit) the sender's ``i_socket``
11:6     sock_bit  (LinkInit) the sender's committed SOCK_BIT
19:12    round     (LinkInit) the sender's training round, one more each time it enters
                   TRAINING
27:20    echo      (LinkInit with ``ack``) the round of the good LinkInit that it answers
127:28   reserved  zero
=======  ========  ==========================================================

Link-up and link-down
~~~~~~~~~~~~~~~~~~~~~

Each socket's end of the link is in one of four states. LINK_STATUS.STATE
shows the end's state, except that it reads TRAINING while the end is UP
and its proxy home is not yet settled. The proxy home is settled when no
error completion of the link is open there or being decided (see `Reset
of one socket`_).

========  ====  ===========================================================================
state     code  meaning
========  ====  ===========================================================================
DOWN      0     after reset, while LINK_CTRL.ENABLE is 0 or the committed SOCKETS is 1, and
                after TRAINING or UP until the other end has shown that it left them too
CLOSING   1     the link has gone down, and the bridge is closing the transactions that
                waited on it
TRAINING  2     enabled and exchanging LinkInit
UP        3     traffic flows
========  ====  ===========================================================================

An end moves from DOWN to TRAINING when ENABLE is 1, the committed SOCKETS
is 2, no configuration error is pending (STATUS.SOCK_CFG_ERR is 0), the
directory sweep of its proxy home has ended, and, after TRAINING or UP,
the other end has shown that it left them too (see below). In TRAINING it
sends a LinkInit at once and then every 16 cycles. Its ``ack`` bit is set
once the end has received a good LinkInit, one whose socket differs from
its own and whose SOCK_BIT equals its own, and its ``echo`` names the
round of the last good LinkInit received. A LinkInit that fails either
check is ignored, and it sets LINK_STATUS.MISMATCH and logs ERR_LINK once
per training. A LinkInit that passes both checks is still ignored, and
is no mismatch, when it arrives before the end has sent its first LinkInit
of the training (that is, in the first cycle of TRAINING), or when its
``ack`` is set and its ``echo`` is not the end's own round. Both kinds
belong to an earlier session, possibly one from before a reset of the end,
and the rounds count again from 1 after a reset, so the round alone cannot
tell them apart. When an end receives a good LinkInit of a round it has
not answered yet, it sends a LinkInit with ``ack`` set and that round in
``echo`` in the same cycle, without waiting for the 16 cycles. An end that
leaves TRAINING because ENABLE or one of the other conditions has dropped
moves to DOWN and sends nothing. If the other end went UP on its ``ack``,
that end times out, restarts on the next LinkInit or goes down on a
LinkDown (see below). A LinkDown received in TRAINING also ends the
training. The end moves to DOWN without sending anything and, because the
LinkDown shows that the other end has left, trains again in the next
cycle with a new round.

An end goes UP in the cycle in which it sends a LinkInit with ``ack`` set
after it has received one with ``ack`` set, or in the cycle in which it
receives a LinkInit with ``ack`` set after it has sent one, in both cases
only on a LinkInit whose ``echo`` is the end's own round. The round keeps
an answer to an earlier training of the end from bringing up a later one.
The end remembers the round of that LinkInit as the one it went UP with.
In the first cycle after it goes UP it starts to return its credits for
every class, one per cycle per class, until it has returned the full count
of the class table. Each end is UP before the other's first credit or
packet reaches it.

In these rules an end sends a flit in the cycle in which the flit enters
its transmit register, one cycle before it is on ``o_sock_tx_flit``, and
receives a flit in the cycle in which the flit is in its receive register,
one cycle after it was on ``i_sock_rx_flit``. A flit sent in cycle t is
therefore received in cycle t + LINK_DELAY + 2 at the earliest, and the
new state shows in LINK_STATUS from the cycle after the one named. For
UP, a request that the proxy home decides in the cycle in which the end
goes UP delays STATE by one cycle, and one that it completes with an
error delays it until that completion is over.

For example, with LINK_DELAY = 8, end A sends LinkInit (ack 0) in cycle
0, while end B, enabled later, sends LinkInit (ack 0) in cycle 3. B
receives A's LinkInit in cycle 10 and sends one with ``ack`` set in the
same cycle. A receives B's first LinkInit in cycle 13 and sends one with
``ack`` set. A goes UP in cycle 20, when B's LinkInit with ``ack`` set
reaches it, and B goes UP in cycle 23, when A's reaches B. The first
credits leave A on ``o_sock_rx_credit`` in cycle 22 and are on B's
``i_sock_tx_credit`` in cycle 30, so B can spend one in cycle 31. With
both proxy homes idle, STATE reads UP at A from cycle 21 and at B from
cycle 24. An end
that is UP ignores a LinkInit with ``ack`` set of the round it went UP
with, which the other end may still have sent before it went UP.

While UP, an end sends a LinkIdle in every cycle that follows 15 cycles
in which it sent nothing, so some flit leaves at least every 16 cycles.
The link goes down at an end that is UP when

* it receives nothing for 64 cycles, neither a flit nor a credit (the
  other end stopped, for example because its socket was reset),
* it receives a LinkInit with ``ack`` clear or of another round (the
  other end restarted),
* it receives a LinkDown (the other end was disabled, or it has left the
  training that this end paired with),
* it receives a flit that breaks a rule of `Link port`_ or `Link
  packets`_ (a head without a credit, a data flit outside a packet, an
  unknown kind or a wrong flit count), or
* software writes LINK_CTRL.ENABLE = 0.

In every case the end sends one LinkDown as it leaves UP, so that the
other end learns of it at once, and in every case but the last it logs
ERR_LINK and counts the event in LINK_ERR. It then moves to CLOSING,
closes every transaction that waited on the link (see `Reset of one
socket`_ for what the ports show), and moves to DOWN, from which it trains
again while ENABLE is 1. An end that has left TRAINING or UP trains again
only once it has also received a LinkDown or a LinkInit with ``ack`` clear
from the other end since it left, the flit of that cycle included. Every
LinkInit with ``ack`` set that the other end sent before has then arrived,
so a late one cannot bring the next training UP against an end that is in
another session or has left the training it answered. An end that is not
UP drops every REQ, SNP and RSP flit it receives, returns no credit for
them, and logs nothing, because such flits belong to an earlier session of
the link. It ignores LinkIdle, and a LinkDown counts only as described
here.

A beat that carries credits alone counts as something received, because
a held PHY can deliver a run of such beats 33 cycles apart, each after a
hold of 32 cycles, and two of them in a row would otherwise leave the end
66 cycles without a flit. With credits counted, an end that is UP waits
at most about 48 cycles for a beat (up to 16 cycles until the other end
sends its LinkIdle, then a hold of 32), so the time-out never fires while
the PHY keeps its hold limit.

Recovery
~~~~~~~~

The LinkDown that an end sends as it leaves UP can be lost, in a cut of
the PHY for example, and an end that leaves TRAINING sends none. So an
end that waits in DOWN for the other end (ENABLE is 1, the other
conditions for training hold, and no LinkDown or LinkInit with ``ack``
clear has come since it left TRAINING or UP) sends a LinkDown after
every 64 cycles of waiting. The count starts at 0 when the end enters
DOWN or starts to wait, and it starts again after each LinkDown. The
LinkDown reaches the other end after every flit that the waiting end sent
in its last session and before every LinkInit of its next one, so it is
always true there:

* an end in DOWN or CLOSING takes it as the sign that the other end has
  left and trains once it may,
* an end in TRAINING ends that training and trains again at once, and
* an end that is UP goes down with ERR_LINK reason 2, because the training
  it paired with has been left.

Once both ends are enabled and the PHY passes beats again, the link
therefore comes up. For example, after a cut of the PHY in which both ends
timed out, both wait in DOWN and their LinkDowns are lost. When the PHY is
joined, the next LinkDown of either end leaves within 64 cycles and
reaches the other end LINK_DELAY + 2 cycles later at the earliest. That
end trains and sends a LinkInit with ``ack`` clear, which lets the first
end train too, and the link comes up as in the link-up example. With
LINK_DELAY = 8 and no holds this takes at most about 100 cycles from the
join. When the PHY holds, a later LinkDown of the second end can still be
on its way and restart the first end's training once, which costs one
more exchange of LinkInits.

The same rule ends the wait after an end leaves two trainings in a row
before it has heard the other end. The other end is then left in TRAINING
with ``ack`` set in every LinkInit, and the first end waits in DOWN once
it is enabled again. Its LinkDown restarts the other end's training, whose
next LinkInit has ``ack`` clear.

An end that waits while the other end stays disabled keeps sending a
LinkDown every 64 cycles. The other end only notes it.

Bridge registers
~~~~~~~~~~~~~~~~

SOCKET (0x080). SOCKETS and SOCK_BIT are written here and delivered to the
tiles by the next commit.

=======  ==========  ======  =================================================================
bits     field       access  meaning
=======  ==========  ======  =================================================================
1:0      SOCKETS     RW      number of sockets, 1 or 2, reset 1
13:8     SOCK_BIT    RW      address bit that names a line's home socket, 15 to 47, reset 47
16       ID          RO      the ``i_socket`` strap
=======  ==========  ======  =================================================================

The reset value is 0x00002F01 in socket 0 and 0x00012F01 in socket 1. A
write completes with PSLVERR and changes nothing when SOCKETS would be 0
or 3, when SOCK_BIT would lie outside 15 to 47, or while LINK_CTRL.ENABLE
is 1.

LINK_CTRL (0x084):

=====  ========  ======  =====================================================================
bit    field     access  meaning
=====  ========  ======  =====================================================================
0      ENABLE    RW      1 lets the link train and come up, 0 takes it down, reset 0
=====  ========  ======  =====================================================================

LINK_STATUS (0x088), read with 4 wait states:

=======  ===========  ===========================================================================
bits     field        meaning
=======  ===========  ===========================================================================
1:0      STATE        the end's state, DOWN 0, CLOSING 1, TRAINING 2, UP 3, and TRAINING while
                      the end is UP and its proxy home is not yet settled
2        MISMATCH     a LinkInit with the same socket number or another SOCK_BIT arrived in
                      this training, cleared when the end leaves TRAINING
15:8     REQ_CREDITS  REQ credits the end holds now
23:16    SNP_CREDITS  SNP credits the end holds now
31:24    RSP_CREDITS  RSP credits the end holds now
=======  ===========  ===========================================================================

The credit fields read zero unless STATE reads UP. An idle link that reads
UP shows 48, 4 and 21 at the defaults once every credit has come back.

LINK_ERR (0x08C), read with 4 wait states. Each counter saturates at 255,
and any write clears all four. The write reaches node K-1 two cycles
after it completes, and an event counted in the cycle of the clear is
kept, so the counter then reads 1.

=======  ===========  ===========================================================================
bits     field        counts
=======  ===========  ===========================================================================
7:0      DOWNS        times the link went down from UP for any reason but a local ENABLE = 0
15:8     LINK_ERRS    link rule violations and LinkInit mismatches
23:16    ERR_COMPL    error completions the proxy home gave because the end was not UP
31:24    LOST         lines whose dirty data the proxy home dropped because the link was down
=======  ===========  ===========================================================================

CONFIG bit 20 (SOCK) reads 1 in builds with the bridge, and STATUS bit 6
(SOCK_CFG_ERR) reads 1 while the last commit had SOCKETS = 2 and left a
remap entry that names node K-1. A commit with SOCKETS = 1 clears it.

A SOCKET write ignores ID and the bits outside the fields. The checks
apply to the whole write, so a write that fails one of them changes
neither field. A write of LINK_CTRL reaches node K-1 within two cycles,
without a commit.

Bridge errors
~~~~~~~~~~~~~

The bridge adds three error codes with their cause bits, and four error
sources at node K-1, all numbered after the existing ones.

=====  ==============  =====  ================================================================
code   name            cause  logged when
=====  ==============  =====  ================================================================
7      ERR_LINK        6      the link goes down for any reason but a local ENABLE = 0, or a
                              LinkInit does not match
8      ERR_LINE_LOST   7      a line may have lost data. A home got NoCopy for a line that
                              the other socket owned, a home got a request from the other
                              socket while naming that socket as owner, or the proxy home
                              dropped dirty data of a remote line because the link was down.
9      ERR_CONFIG      8      a commit with SOCKETS = 2 carried a remap entry naming node K-1
=====  ==============  =====  ================================================================

For ERR_LINK the MSG field of ERR_INFO holds the reason (0 time-out, 1
LinkInit with ``ack`` clear, 2 LinkDown, 3 rule violation, 4 mismatch) and the
line words hold zero. ERR_LINE_LOST is logged at the tile that found the loss,
with the line and MSG NoCopy or the request's message at a home, or MSG PutM
at the proxy home. ERR_CONFIG holds the remap index in the low
line word and MSG 0. The configuration check at node K-1 logs every offending
entry of a commit, one a cycle as the table arrives, so ERR_INFO.COUNT gives
their number and the record holds the lowest index.

======  ===============================  =============================================
source  unit                             reports
======  ===============================  =============================================
8       proxy home                       UNEXPECTED, LINE_LOST, DIR_DBE
9       proxy agent                      UNEXPECTED
10      link layer                       LINK
11      configuration check              CONFIG
======  ===============================  =============================================

IRQ_ENABLE, IRQ_STATUS and ERR_CAUSE gain bits 6 to 8 for the new
causes. Corrected errors of the proxy home's directory are counted in
SBE_COUNT of node K-1, like those of a slice. A message that a bridge
state does not expect is logged as ERR_UNEXPECTED and dropped, like any
unexpected message.

Reset of one socket
~~~~~~~~~~~~~~~~~~~

A reset of one socket behaves inside that socket as described in `Reset
and start-up`_, and its link port sends and accepts nothing while
``i_rst_n`` is low. The other socket sees its link go down, either after
64 silent cycles or when the restarted end sends its first LinkInit,
whichever comes first. Taking the link down with ENABLE = 0 has the same
effect on both sockets, without the reset. In the socket that stays up,
the closing has these effects at the ports:

* A request of an L2 or the DMA port for a remote line that was waiting
  on the link completes with an error. GetS completes with FILL_S, GetM
  and Upgrade with FILL_M, each with ``err`` set and data not defined, an
  AMO with FILL_AMO and ``err``, a DMA read with RRESP SLVERR and a DMA
  write with BRESP SLVERR. Every new request for a remote line completes
  in the same way until the end is UP again.
* Every copy of a remote line in the socket is invalidated (PROBE_INV).
  Dirty data that comes back is dropped, counted in LINK_ERR.LOST and
  logged as ERR_LINE_LOST. A PutM of a remote line is acknowledged and its
  data dropped in the same way. The link trains again only after this
  flush has ended, so no copy from the old session survives into the new
  one.
* An L2 installs the line of an error completion as it would any fill.
  Once the L2 has taken the fill, the bridge invalidates that copy
  (PROBE_INV) before it serves any other request or snoop for the line.
  The probe response, which carries the line after FILL_M, is dropped and
  a PutM of such a line is only acknowledged. Neither is counted or
  logged, because the data is not defined. Every copy that an error
  completion gives out during the closing is gone before the closing ends.
  A copy given while the end is DOWN or TRAINING goes in the same way.
* A line homed in this socket that the other socket held is taken back
  when it is next needed. A home that must snoop the other socket gets
  its answer at once from the bridge, as an acknowledgement where no data
  is asked for and as NoCopy where it is. On NoCopy the home reads memory
  for the requester where data was asked for, and it logs ERR_LINE_LOST
  with the line, because memory may hold an older value than the lost
  socket wrote. A shared entry keeps the other socket as a stale sharer,
  which a later invalidation clears at no cost.
* Transactions of the other socket that were running at this socket's
  homes finish without it, and the homes keep the lines coherent for the
  local L2s. A line that such a transaction was granted in E or M after
  the link went down is handed back to its home with its data, so a value
  that a local L2 wrote before the grant is kept and nothing is logged. A
  line whose grant reached the other socket before the link went down is
  taken back as in the previous item.

The end goes UP on the LinkInit exchange, and a copy that an error
completion gave while the end was DOWN or TRAINING can still be out then.
Such a copy belongs to a request that reached the proxy home after the
closing, or that waited there behind another request for its line until
the closing had ended. LINK_STATUS.STATE goes on reading TRAINING until
every such copy is back and its transaction has ended. No error
completion starts while the end is UP, so the wait is bounded by those
open when it went UP. Each of them needs the L2 to take the fill and to
answer the PROBE_INV that follows, and an L2 that holds either ready low
makes the wait longer.

During that wait the end is UP and packets flow. A request for a remote
line that reaches the proxy home then is sent over the link and served
without ``err``, and a snoop from the other socket is served, behind the
open error completion if it is for that line. So a request issued while
STATE reads TRAINING can complete with or without ``err``. Once STATE
reads UP, no L2 of the socket holds a copy from an error completion and
none is on its way to one, whenever its request was issued.

A restarted socket has an empty proxy directory. When the link is UP again,
its proxy home answers NoCopy to every forward and owner Recall for a line
that it holds no copy or data of, so entries of the other socket that still
name it are cleared as they are used. A request from the restarted socket that
finds the home still naming that socket as owner is served from memory, and
the home logs ERR_LINE_LOST with the line. Apart from the lines logged as
ERR_LINE_LOST, every line homed in the socket that stayed up keeps its value,
and no request for such a line waits on the link.

First cycle after a reset
~~~~~~~~~~~~~~~~~~~~~~~~~

In the first cycle after its reset ends, a socket's end of the link is
DOWN. It sends nothing, drops any REQ, SNP or RSP flit from the other
socket (which may not have noticed the reset yet) without returning a
credit, and ignores every CTRL flit, LinkInit included. The L2 ports and
the DMA port accept requests in that cycle as after any reset, and they
are sent with the reset values SOCKETS = 1 and SOCK_BIT = 47, so every
line is local until the first commit. Boot firmware must therefore set
SOCKET and commit before any L2 or DMA master of a two-socket system
issues a request (see `Firmware rules for two sockets`_). An APB read of
LINK_STATUS in that cycle returns 0, and a write of SOCKET is accepted,
because ENABLE is 0.

After the link comes up, the first packet of each class, sent with the
first credit that the other end received, is taken like any later packet.
No packet of the new session is dropped.

Where requests meet across sockets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The other socket appears to a line's home as one more requester. Its
requests reach the home through the bridge at node K-1 of the home
socket, and the home serializes them with its own requests as usual.
Inside a socket, the bridge's proxy home serializes the socket's own
requests for each remote line in the same way.

=========================================  =============================================================
case                                       outcome
=========================================  =============================================================
L2s in both sockets request one line       served one at a time at the line's home in the order they
                                           reach it, which is free. Each gets a correct completion.
L2s of one socket request one remote line  served one at a time at the socket's proxy home. The socket
                                           has at most one request of its own open for the line at the
                                           home.
remote request and local request on one    as two L2s in one socket. A request that the requesting
line                                       socket can serve with the permission it holds (a GetS that
                                           finds a local owner, for example) is served inside that
                                           socket and never reaches the home.
snoop against a request of the snooped     the snoop is served at once. The socket's copies are
socket that waits on the link              invalidated or downgraded, and the waiting request completes
                                           afterwards with what the home grants then. An Upgrade whose
                                           S copy was invalidated this way completes with FILL_M and
                                           current data.
snoop against a transaction that stays     the snoop waits until that transaction completes and is
inside the snooped socket                  served next, ahead of the socket's other requests for the
                                           line, including those that arrived before it.
give-up against a snoop (the socket        the snoop is served from the data of the give-up, and the
evicts a remote line while the home        home discards the late give-up as stale. Until the home
snoops it)                                 acknowledges the give-up, the socket's requests for the line
                                           that need the home wait in the fabric.
local GetS to a remote line that a tile    served inside the socket. The owner gets PROBE_SHARE, the
of the same socket owns                    requester FILL_S, and the socket's permission drops to S at
                                           the home, which writes dirty data to memory.
DMA read of a remote line                  from an owner in the DMA port's socket if there is one (which
                                           keeps its state), else from the home socket. Either way it
                                           returns the latest value.
DMA write to a remote line                 every copy in both sockets is removed before the write is
                                           performed at the home socket. BRESP comes after that.
DMA write or read at the home socket to    the home snoops the other socket first, then proceeds as for
a line the other socket holds              a local line.
AMO on a remote line                       performed at the home socket after every copy in both
                                           sockets is recalled, the requester's own included. FILL_AMO
                                           carries the old value, and no L2 holds the line afterwards.
AMO, DMA and L2 requests from both         serialized at the line's home in arrival order, which is
sockets on one line                        free
request for a remote line while STATE      error completion if it reaches the proxy home before the end
does not read UP                           is UP, else served over the link, so a request while STATE
                                           reads TRAINING can complete either way (see `Reset of one
                                           socket`_). Local lines are served as usual.
write of SOCKET while LINK_CTRL.ENABLE     PSLVERR, nothing changes
is 1
LINK_CTRL.ENABLE = 0 during traffic        the link goes down at both ends, with the outcomes of `Reset
                                           of one socket`_ in both sockets. LINK_ERR.DOWNS counts it
                                           only at the other end. Remote lines are not kept coherent
                                           unless their traffic was stopped first (see `Firmware rules
                                           for two sockets`_).
COMMIT, fault map or remap change while    as in one socket. Only a commit of unchanged tables without
the link is UP                             WAVE_START may come during traffic.
reset of one socket during traffic         see `Reset of one socket`_. Transfers in progress in the reset
                                           socket are lost as in one socket.
=========================================  =============================================================

Firmware rules for two sockets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Strap the two sockets with different ``i_socket`` values and build both
  with the same ``LINK_DELAY``.
* In each socket, before any L2 or DMA master issues a request, write
  SOCKET with SOCKETS = 2 and the SOCK_BIT that both sockets use, write a
  remap table that does not name node K-1, write COMMIT, and then write
  LINK_CTRL.ENABLE = 1.
* Wait until LINK_STATUS.STATE reads UP before a remote line is used.
  A request for a remote line before then can complete with an error.
* Change SOCKET only with ENABLE at 0 in both sockets and both fabrics
  idle, then commit and enable again.
* Use lines homed in the other socket only while LINK_STATUS.STATE reads
  UP. Before ENABLE = 0 is written in either socket while both run, stop
  every use of such lines in both sockets, loads that hit in an L2
  included, and resume only once STATE reads UP again. The bridge flushes
  the copies in between, and dirty ones are dropped and logged as
  ERR_LINE_LOST.
* After a reset of a socket, let no master of that socket use a line it
  homes that the other socket may have cached until its STATE reads UP.
  STATE reads UP only after the other socket's bridge has dropped its
  copies. The wait can be skipped where the other socket is known to hold
  no copy, for example because it was reset too or its own STATE reads
  DOWN or TRAINING.
* An end whose STATE reads DOWN or TRAINING holds no copy of a line homed
  in the other socket from before the link went down, because it leaves
  CLOSING only after its proxy home has flushed them. In CLOSING, DOWN
  and TRAINING it can hold copies of error completions of requests made
  since the link went down. Each of them lasts only until its transaction
  takes it back, as soon as the L2 has taken the fill, and none is left
  when STATE reads UP (see `Reset of one socket`_). A store that an L2
  makes to a line it holds after STATE reads UP therefore reaches the next
  reader. Without these rules a tile could read a stale S copy of a line
  that its home socket has granted afresh in M (see "Coherence protocol",
  Link down and reset).

Latency and throughput with two sockets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* A request for a remote line that the proxy home serves with the
  socket's own permission emits its first message within 8 cycles, as a
  directory hit does at a home slice.
* The link carries one flit per cycle in each direction.
* When every tile of one socket streams reads of lines homed in the other
  socket, the RSP class of the link out of the home socket carries a flit
  in at least 90% of the cycles.

Build options
-------------

======================  ================================================================
define                  effect at the ports
======================  ================================================================
(none)                  default build
CZ_NO_AMO               every AMO completes with FILL_AMO and ``err`` set
CZ_NO_IOP               the DMA slave answers every request with DECERR
CZ_NO_FT                routers use plain minimal adaptive routing, CONFIG.FT reads 0
CZ_NO_SOCK              the link port stays quiet, SOCKETS stays 1, CONFIG.SOCK reads 0
======================  ================================================================

The port list is the same in every build.
