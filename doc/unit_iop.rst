I/O port microarchitecture
==========================

The I/O port (``cz_iop``) is the AXI4 slave through which DMA masters read
and write coherent memory. It sits in the tile at node 0 beside the agent
and the home slice, and it talks to the homes of the lines it touches
through the tile's NI, like an agent that has no cache. Each read or write
burst is cut into line runs, and each run becomes one ReadOnce, WriteLine or
WritePartial. Reads and writes have their own entries, buffers and AXI
channels, and share only the class Q request stream and the class R receive
stream. The behaviour at the AXI port is specified in the DMA section of
"Carrizozo-DIR interface specification", and the messages in "Coherence
protocol".

::

          AR --> queue (2) --> splitter --+--> read entries (8) -----> R
                                          |     line buffers 8 x 512
                                          |         |   Unblock ------------> class R out
                                          |         +-- ReadOnce --+
                                          |                        +--> request ---> class Q
          AW --> queue (2) --> splitter --+--> write entries (8)   |    stream
          W  ------------------------------>   line buffers 8 x 512+64
                                                    |--- packets --+
                                                    +----------------------> B
   class R in --> receive: Data to a read entry, WriteDone to a write entry

Splitting bursts
----------------

``cz_iop_split`` is used once for AR and once for AW. A burst waits in a
two-entry queue, and the splitter holds the head burst in registers: its
line, the offset of the next beat in that line, its size, the beats left,
and two masks. The offset mask says which offset bits advance from beat to
beat. It is all ones except for a WRAP burst whose container fits in one
line, where it is the container size minus one, so the beat walk wraps
inside the container. The line-step mask says which bits of the line index
inside the 4 KB page advance from run to run. It is all six bits for INCR,
which keeps an INCR burst in its page, and one or two bits for a WRAP
container of 128 or 256 bytes.

Each cycle the splitter offers one run. The beats that fit in the rest of
the line are ``(64 - aligned offset) >> size``, and the run takes that many
or the beats left, whichever is smaller. A WRAP burst with a container of
at most one line is offered as a single run. When a run is taken, the line
index advances under the step mask and the offset goes to zero. The next
burst is loaded in the same cycle as the last run of the current one is
taken, so runs leave back to back.

A burst the port does not serve (see the specification) is offered as one
run marked bad, with the burst's whole beat count. It takes an entry like
any run, so it keeps its place in the order of its ID, but it sends nothing.

A WRAP burst over two or four lines that starts inside a line comes back to
that line with its last run. Both splitters (``MERGE_WRAP``) mark the first
run ``split`` and the last ``cont``, so that each line of a burst is read or
written once. The write side fills the split entry from both runs and sends
it once, and a line that the burst covers becomes a WriteLine. There the
continuation takes no entry, so the run before the last carries ``last``
because it takes the burst's last entry. The read side gives the
continuation an entry of its own (``CONT_ENTRY``), which plays from the
split entry's line buffer, and the continuation itself carries ``last``.

A run is described by ``iop_desc_t``:

=======  ====  ===========================================================
field    bits  meaning
=======  ====  ===========================================================
id       5     AxID
line     42    line address
offset   6     byte offset of the first beat in the line
size     3     AxSIZE
wrap     6     offset bits that advance from beat to beat
beats    8     beats in the run, minus one
last     1     last entry of its burst
bad      1     the burst is not served
split    1     first run of a line that the burst's last run comes back to
cont     1     that last run, which continues from the split entry
=======  ====  ===========================================================

Both sides walk a run's beats with ``iop_next_offset``, which aligns the
offset down to the size, adds the size and keeps the bits outside the wrap
mask. The byte lanes of a beat run from its offset to the end of its
size-aligned container (``iop_lanes``).

Reads
-----

``cz_iop_rd`` has eight entries. A run takes the lowest free entry. Its
home node is computed at that moment as ``remap[cz_fold6(line)]`` from the
tile's copy of the remap table and kept in the entry. The entry then asks
for the request stream with a ReadOnce (``txn`` = entry number, 0 to 7), and
entries that wait are served round robin. The Data for the entry goes
straight into the entry's 512-bit line buffer, one flit per cycle, and its
header's ``err`` and ``trk`` are kept. When the last data flit is in, the
entry raises its Unblock, which leaves through a one-flit output register
to the home named at allocation, with the ``trk`` of the Data.

Each entry has a dependency vector with a bit for every older entry of its
ARID that has not yet played all its beats, set when the run is taken and
cleared as those entries finish. An entry whose data has arrived and whose
vector is clear may play. The playback stage takes one such entry round
robin, loads its offset and beat count in one cycle, and then moves one
beat per cycle into the R output register while R is ready. A beat carries
the line buffer's chunk at ``offset[5:4]``, or zero with SLVERR when the
Data had ``err`` or the run is bad. RLAST is set on the last beat of the
last run of a burst. An entry is released when its beats are out and its
Unblock has left.

A ``cont`` run takes an entry but sends no ReadOnce. The entry keeps the
number of the split entry as the source of its beats, and it counts as
arrived from the start. The split entry is held after its own beats have
played, until the continuation has played from its line buffer, and the
continuation's beats also take the split entry's error bit. The
continuation depends on the split entry like any younger run of its ID, so
the line is in the buffer by the time the continuation may play. For
example, a WRAP read at 0x1030 with 16-byte beats and ARLEN 7 has the runs
0x1030 (line 0x40, split), 0x1040 to 0x1070 (line 0x41) and 0x1000 to
0x1020 (line 0x40, cont). It takes three entries but sends two ReadOnces,
and all four beats of line 0x40 come from the one Data, even when another
agent writes the line between the first beat and the last.

The dependency vectors give AXI order per ARID without any queue per ID,
and runs of different IDs overtake each other freely. Runs of one burst
depend on each other in burst order, so a burst's beats stay in order, and
other IDs can come between its runs but never inside a run.

Writes
------

``cz_iop_wr`` has eight entries, each with a 512-bit line buffer and a
64-bit byte mask. A run takes the lowest free entry, clears its mask, and
joins the fill queue with its entry number, offset and beat count. The
queue keeps the order in which runs were taken and therefore the order of
the W beats. A ``cont`` run takes no entry and joins the queue with the
number of the split entry, which is kept from the split run. Every entry
has at most two runs queued, so the queue has sixteen places and never
refuses a run. The W stage loads the head of the queue and then takes one
beat per cycle. A beat writes the bytes that are both strobed and in its
byte lanes into the chunk at ``offset[5:4]`` and sets their mask bits.
After the run's last beat the entry is filled, unless it is a split entry
waiting for its continuation, and the next run of the queue is loaded in
the same cycle. WREADY is high only while a run is loaded, so W
beats that arrive before their AW wait on the channel.

Each entry has a dependency vector with a bit for every older entry of its
AWID that is still allocated. A filled entry may be sent when all the
entries in its vector have their WriteDone. Sending is round robin among
such entries. A full mask gives a WriteLine, anything else a WritePartial
with the mask flit (``txn`` = 8 + entry number). A bad run is completed
without a message once its beats are drained and the same condition holds,
so it keeps its place in the completion order of its ID.

A WriteDone completes its entry. An entry that is not the last run of its
burst is released in the next cycle. The last run of a burst stays until
its B is taken into the B output register, which happens once its vector is
clear, so B follows the order of the AWs within an ID. BRESP is SLVERR when
any run of the burst failed. The runs of one ID complete strictly in order,
so one error bit per AWID (32 in all) collects the errors of the burst that
is completing and is read and cleared by its last run.

Request stream
--------------

``cz_iop_tx`` owns the class Q output register. At a packet boundary it
takes a ReadOnce header or a write packet, alternating when both wait.
A write packet is its header, then the mask flit for a WritePartial, then
the four data flits, which are read from the entry's line buffer in line
order. The write entry is marked sent when its header is taken, and its
buffer is not written again until the entry is released, so the body can
be read while later flits wait for the NI.

Header fields of the port's messages, with the unused fields zero (``src``
and ``ybit`` are filled in by the NI):

============  ======  ==========  =========================  =======
message       dst     dunit       txn                        other
============  ======  ==========  =========================  =======
ReadOnce      home    UNIT_HOME   read entry, 0 to 7         ``line``, ``req`` = this node
WriteLine     home    UNIT_HOME   8 + write entry            ``line``, ``req`` = this node
WritePartial  home    UNIT_HOME   8 + write entry            ``line``, ``req``, ``partial`` = 1
Unblock       home    UNIT_HOME   0                          ``line``, ``trk`` of the Data
============  ======  ==========  =========================  =======

Receive stream
--------------

The receive stream is always ready outside reset, because every Data and
WriteDone is addressed to an entry that was reserved before its request was
sent and that has room for the data. The top level parses the stream. A
header is expected when it is a Data with a read ``txn`` whose entry waits
for data and that has a body, or a WriteDone with a write ``txn`` whose
entry waits for it and that is a single flit, both with ``dunit`` I/O port.
Anything else is dropped with its body and logged with ERR_UNEXPECTED. Data
from the owner and Data from home are treated alike.

Errors
------

``o_err_valid`` pulses for one cycle with the record in ``o_err``. The
receive stream can report one error per cycle, and so can each splitter.
Each source has a report register, and the output takes the receive
stream's first, then the read splitter's, then the write splitter's. The
receive stream's register is emptied every cycle, so it never holds the
stream. A bad run is taken from its splitter only while that splitter's
register is empty, so no report is lost.

===========================  ==============  ============  =======================
cause                        code            msg           line
===========================  ==============  ============  =======================
Data with ``err``            ERR_DMA         Data          header line
WriteDone with ``err``       ERR_DMA         WriteDone     header line
unsupported read burst       ERR_DMA         ReadOnce      ARADDR[47:6]
unsupported write burst      ERR_DMA         WritePartial  AWADDR[47:6]
message no entry waits for   ERR_UNEXPECTED  its type      header line
===========================  ==============  ============  =======================

Progress
--------

Neither side waits on the other. A read entry waits only for its Data, for
R and for the Unblock register, and a write entry only for W, for the
WriteDones of older writes of its ID and for B. The two share the request
stream, where neither can hold a packet for long, and the receive stream,
which is never held. Within the write side, runs are taken and filled in
the order of the W beats, so the entry that W is filling is always the
oldest unfilled one. Every older entry of its ID is filled or is the one
being filled, the oldest entry of each ID has nothing to wait for, and so
some entry always completes. This holds whether W beats arrive before or
after their AW, because W is taken only for runs that already hold an
entry. Within the read side the oldest run that waits to play depends only
on runs that already have data or will get it. A split entry that is held
for its continuation does not block this. Since the splitter works on one
burst at a time, at most one held entry waits for its continuation to be
given an entry, and every other entry is released once it has played.

Ports
-----

============  ====  =======================  ======================================
port          dir   type                     meaning
============  ====  =======================  ======================================
i_clk         in    logic                    clock
i_rst_n       in    logic                    synchronous reset, active low
i_node        in    cz_node_t                this node, sent in ``req``
i_remap       in    [64][6] logic            the tile's copy of the remap table
i_aw_*        in    valid, cz_axi_ax_t       AXI write address
o_aw_ready    out   logic
i_w_*         in    valid, cz_axi_w_t        AXI write data
o_w_ready     out   logic
o_b_*         out   valid, cz_axi_b_t        AXI write response
i_b_ready     in    logic
i_ar_*        in    valid, cz_axi_ax_t       AXI read address
o_ar_ready    out   logic
o_r_*         out   valid, cz_axi_r_t        AXI read data
i_r_ready     in    logic
o_txq_*       out   valid, cz_flit_t         ReadOnce, WriteLine, WritePartial
i_txq_ready   in    logic
o_txr_*       out   valid, cz_flit_t         Unblock
i_txr_ready   in    logic
i_rxr_*       in    valid, cz_flit_t         Data, WriteDone
o_rxr_ready   out   logic                    high outside reset
o_err_valid   out   logic                    one-cycle pulse per error
o_err         out   cz_err_rec_t             error record
============  ====  =======================  ======================================

While ``i_rst_n`` is low, every ready and valid toward the NI and
``o_err_valid`` are low. The AXI readies and valids are not gated with reset
in the port, because ``cz_fabric`` gates them with ``i_rst_n`` at its pins.
From the first rising edge in reset WREADY, BVALID and RVALID are low, and
AWREADY and ARREADY are high while their queues take nothing. In the first
cycle after reset AWREADY and ARREADY are high.

The tile instantiates the port when its ``IS_IO`` parameter is set, which
the fabric does for tile 0, and the build does not define ``CZ_NO_IOP``.
The port's streams are the NI's I/O-port streams, its remap table is the
tile's configuration copy, and its error output is one more source of the
tile's error log. The fabric connects its DMA ports to tile 0 and, with
``CZ_NO_IOP``, to the DECERR responder ``cz_axi_decerr`` instead.

Storage
-------

=========================  ===============  =====
structure                  size             kind
=========================  ===============  =====
read line buffers          8 x 512 bits     flops
write line buffers         8 x 512 bits     flops
write byte masks           8 x 64 bits      flops
read entry sources         8 x 3 bits       flops
run descriptors            16 x 72 bits     flops
AR and AW queues           2 x 2 x 74 bits  flops
fill queue                 16 x 18 bits     flops
=========================  ===============  =====

No array exceeds 4,096 bits, so none goes behind a RAM wrapper, which also
lets narrow W beats write single bytes. Eight read buffers are what eight
reads in flight need, because Data is class R and must always find its
buffer reserved. A write keeps its buffer from its W beats until its packet
leaves, and a write held behind an older write of its ID keeps it for a
whole home round trip. With eight buffers, eight writes of different IDs
can be at their homes while no write waits for room.

Timing
------

Every output comes from registers, and no input reaches an output in the
same cycle except ``i_rst_n``, which gates the streams toward the NI. The
chosen ReadOnce and write headers wait in registers in front of the request
stream, so the entry arbiters are not on the stream's choice path. The
splitter keeps the beats left in the current line in a register, so its run
choice is one compare, and the error reports leave from registers. ``make
syn-unit UNIT=cz_iop`` reports:

=========================================  ==========================================
figure                                     result
=========================================  ==========================================
flip-flops                                 11,588
cells                                      45,607
area                                       6,529 um2
worst setup slack at 2,500 ps (estimate)   420 ps, reset to a write entry's byte mask
=========================================  ==========================================

Verification
------------

The testbench in ``dv/iop`` drives the port from a random AXI master and
answers it with a model of the homes, and it checks everything against its
own memory model. The master makes INCR, WRAP and unsupported bursts of
every size, length and alignment on a few IDs over a few pages, with random
strobes (sometimes outside the beat's lanes) and random gaps on every
channel. It offers W beats independently of AW and now and then holds an AW
back until its W beats have been waiting. Beat addresses and lanes come
from the formulas of the AXI specification, not from the port's walk, and
the testbench forms from them its own list of expected reads and writes,
one of each per line of a burst.

The home model checks every request flit by flit: head and tail bits, flit
count, message type, ``dst`` against its own fold of the line, ``dunit``,
``req``, ``txn`` range and reuse, zero fields, a ReadOnce against the lines
of the read bursts outstanding (one ReadOnce per line and burst, and none
left over at the end), a write's type against its mask and its bytes
against the expected line write. A write must be the oldest unsent line
write of its AWID, and must arrive only after the WriteDone of the previous
one has been delivered. It applies writes to memory when they arrive and
answers out of order after a random delay, with Data from memory (from a
random source node) or WriteDone. Lines chosen by a hash are answered with ``err``. With ``CHURN_PCT`` the
model stores new data into a line right after it has formed a Data for it,
as another agent would, so a line that is read twice gives two different
answers. Every Unblock must name a tracker whose Data has been delivered in
full and the same line, and go to the line's home.

The memory keeps every value each 16-byte chunk has held, with the cycle it
was written. An R beat must equal one value that its chunk held at some
point between the AR handshake and the beat, as a whole chunk, so a beat
that mixed two versions fails. When a read burst has played, all its beats
in one line must equal the chunks of a single Data for that line delivered
after the AR handshake. R and B are checked per ID in order, with
their responses, RLAST and RDATA zero on SLVERR beats. Every error record
must match one the testbench expects. During reset every ready and valid
toward the NI must be low, and WREADY, BVALID and RVALID from the first
edge in reset on. After each reset an AR and an AW are offered in the first
cycle and must be accepted there.

===================  ==========================================================
test                 what it adds
===================  ==========================================================
iop_smoke            200 mixed bursts
iop_rand             3,000 mixed bursts
iop_many_ids         32 IDs and a slow home, and a check that 8 reads and 8
                     writes were at their homes at once. Halfway through, a
                     train of whole-line writes on 8 AWIDs makes every seed
                     offer 8 writes, and in every window of 56 cycles or more
                     (``+WRITE_WINDOW``) where 8 are allowed, 8 must be seen
iop_narrow_wrap      mostly narrow and WRAP bursts with sparse strobes
iop_long             long INCR bursts on one page
iop_same_line        reads and writes on two lines of one page
iop_errors           30% of lines answered with ``err``, 15% unsupported
                     bursts, messages that no entry waits for
iop_wrap_lines       mostly WRAP bursts with full strobes, so split lines
                     become WriteLines
iop_backpressure     R and B ready at 10%, slow request streams, gaps
iop_both_full        R and B ready at 2% with AWs held back, and a check that
                     AR and AW were both refused at once
iop_reset            six resets in mid-traffic
iop_mixed            resets, errors, unsupported bursts and strays together
iop_wrap_read_2      WRAP reads of 2 beats of 16 bytes that start inside a
                     line, with churn
iop_wrap_read_4      the same with 4 beats
iop_wrap_read_8      the same with 8 beats, each over two lines, and a check
                     that at least 700 came back to their first line
iop_wrap_read_16     the same with 16 beats, each over four lines
iop_wrap_read_mixed  mostly WRAP reads and writes of every size that start
                     inside a line, with churn, errors and R at 40%
===================  ==========================================================

A WRAP burst of 2 or 4 beats of 16 bytes fits in one line, so
``iop_wrap_read_2`` and ``iop_wrap_read_4`` cover reads that wrap inside a
line, and the 8- and 16-beat tests cover reads that come back to their
first line.

``iop_many_ids_seed2003`` runs ``iop_many_ids`` again at seed 2003, the
seed whose peak of 7 writes at home is described in "Carrizozo-DIR
verification plan" (Writes at home in iop_many_ids). These eighteen tests
pass in the simulator (``make test TESTS=iop_``). The two two-socket
tests, ``iop_sock_remote_0`` and ``iop_sock_remote_1``, are described in
the verification plan, section Unit tests, and passed in the last CI run.
The same testbench runs under Verilator in ``make coverage``, which builds
every testbench there. When the seventeen tests of the table were added,
their runs together reached all 274 line and branch points of ``rtl/io``
(104 lines and 170 branches) in Verilator. Four faults planted in copies
of the RTL (write order per ID ignored, read order per ID ignored, in-line
WRAP treated as INCR, burst error not collected) were each caught by a
mixed run.

In the fabric, the top-level DMA tests ``top_dma_bursts_k2``,
``top_dma_order_k2``, ``top_dma_err_k2``, ``top_dma_reset_k2``,
``top_dma_cases_k3`` and ``top_dma_column0_k8`` pass with the port built,
and so does ``top_dma_smoke_k2``, which mixes random DMA bursts into random
L2 traffic with backpressure everywhere. ``top_dma_decerr_k2`` runs in the
build without the port only, where the DECERR responder answers.
