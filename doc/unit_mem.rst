Memory bridge microarchitecture
===============================

The memory bridge is the AXI4 master of a bridge tile. It takes MemRead and
MemWrite messages from the class F stream of the tile's NI, turns each into
one four-beat burst, and answers with Data and MemWriteAck packets on the
class R stream. Reads and writes are handled independently, with up to 32
reads and 16 writes outstanding. A Data packet takes five cycles of the R
stream, so 32 reads keep that stream busy for read latencies of up to about
160 cycles.

::

                  +--------------------------------------------------+
   class F   ---> | reg, decode ---+--> AR queue ----------------------> AR
   (NI)           |   |            |                                 |
                  |   |   read slots (32) + metadata RAM             |
                  |   |                      line buffer RAM <-- reg <--- R
                  |   |                      (32 lines)      |       |
                  |   |                      done queue -----+       |
                  |   +--> write slots (16), same-line check         |
                  |        AW queue, W queue ------------------------> AW, W
                  |                                                  |
   class R   <--- | output stage <-- Data / MemWriteAck <-- B queue <--- B
   (NI)           +--------------------------------------------------+

The bridge is built from three modules. ``cz_mem`` is the top and keeps
the packet side, and it instantiates one read path and one write path.
Types and constants that the modules share are in ``cz_mem_pkg``.

=============  ==============================================================
module         contents
=============  ==============================================================
``cz_mem``     class F input register and decode, mask and W beat forming,
               Data and MemWriteAck choice, output stage, error report
``cz_mem_rd``  read slots, metadata RAM, AR queue, R input register, line
               buffer, done queue, Data packet sequencer
``cz_mem_wr``  write slots with their MemWriteAck fields, same-line check,
               AW, W and B queues
=============  ==============================================================

The packet side decides when a message is taken and which packet goes out
next, and the two paths own every slot, queue and RAM. A path's
``o_ready`` covers both a free slot and room in its AR or AW queue, and
the packet side allocates with ``i_alloc`` in the cycle it takes the
header. The signals between the packet side and the paths are these:

================  ====  ====  =================================================
signal            path  dir   meaning
================  ====  ====  =================================================
i_alloc           both  in    header taken, allocate the lowest free slot
i_meta            both  in    header fields kept for the answer (``rd_meta_t``
                              or ``wr_meta_t``)
o_ready           both  out   a slot is free and the AR or AW queue has room
o_done_valid      rd    out   a complete line waits in the done queue
o_done_err        rd    out   that line had an error response
i_out_free        rd    in    the output stage takes a flit this cycle
i_start           rd    in    start the Data packet of the oldest line
o_active          rd    out   a Data packet is being read out
o_beat, o_last    rd    out   a beat is read from the line buffer, the last one
o_meta, o_data    rd    out   metadata RAM and line buffer read data
i_beat_valid      wr    in    W beat from the input, with ``i_beat``
o_beat_ready      wr    out   the W queue has room
o_ack_valid       wr    out   a B response waits
i_ack_start       wr    in    turn it into a MemWriteAck and free its slot
o_ack_err         wr    out   the response was SLVERR or DECERR
o_ack_meta        wr    out   the slot's ``src``, ``trk`` and ``line``
================  ====  ====  =================================================

The AXI ports of ``cz_mem`` are wired straight to the path that owns them.
The RAMs' read data are outputs of the read path, so a Data packet's
header and beats come from the RAM output registers. The output stage
holds the kind of flit and the fields of a MemWriteAck.

Every class F flit enters through a one-flit input register, and the
decode works on the register. The register takes a flit whenever it is
empty or its flit is taken in the same cycle, so the input still moves a
flit a cycle, and ``o_f_ready`` depends on the bridge's own registers only.
The NI's ready to its consumers therefore never waits on the same-line
search below.

Reads
-----

A MemRead is a single header flit. When it is accepted, it takes the lowest
free read slot, and the slot number is its ARID. The header fields that the
Data packet needs are written into the metadata RAM at that slot, and the AR
goes into a one-entry queue in front of the AR port. One entry takes an AR
every other cycle, and a read needs four cycles of the R channel, so a
deeper queue would not add rate.

Read data is always accepted, because every slot owns four words of the line
buffer from its AR on. Each beat is registered at the port. Its slot comes
from RID and its position from a per-slot beat counter, so beats of different
IDs may interleave freely. A beat with RRESP SLVERR or DECERR sets the slot's
error bit. When RLAST arrives, the slot number is pushed into the done queue.

The output stage takes complete lines from the done queue in the order in
which they completed. It reads the header fields from the metadata RAM and
then the four beats from the line buffer in line order (beat 0 holds bytes
0 to 15). The slot is freed as its last beat is read, so a line occupies its
slot from the MemRead until its Data packet leaves.

Writes
------

A MemWrite is a header, then a mask flit if ``partial`` is set, then four
data flits. The header takes the lowest free write slot, whose number is the
AWID, and the AW goes into a one-entry queue. The mask flit carries the byte
mask of the line in ``payload[63:0]`` (bit i is byte i). Each data flit goes
into a two-entry W queue as one beat, with WSTRB taken from the mask for a
partial write and all ones otherwise. AW and W drain independently, so the
slave may take W beats before their AW.

A B response goes into a one-entry queue, and the output stage turns it into
a MemWriteAck and frees the write slot. A write needs four W beats, so B
responses come at a quarter of the rate that one entry takes.

Writes to one line are kept in order at the input. A MemWrite header whose
line matches a write slot still in use is held in the input register (and
``o_f_ready`` is low from the next flit on) until that slot is freed, which happens when its MemWriteAck enters the output stage.
Everything behind it on the F stream waits too. For example, two MemWrites
to line 0x40 arriving back to back produce one AW, and the second AW is
issued only after the first write's B has been answered. Home never has a
read and a write to one line outstanding together, so the bridge does not
order reads against writes.

Output stream
-------------

The output stage is one flit deep, and the metadata and line buffer RAMs hold
their read data while it is stalled. Data and MemWriteAck packets take turns
at packet boundaries when both are waiting. Outgoing headers leave ``src``,
``ybit`` and ``route`` zero for the NI to fill, and every field not listed
below is zero.

===========  =========================================================
packet       header fields
===========  =========================================================
Data         ``dst`` = ``req`` of the MemRead. ``dunit``, ``txn``,
             ``trk``, ``grant``, ``acks`` and ``line`` copied from the
             MemRead. ``err`` set if any beat had SLVERR or DECERR.
             Four data flits follow, the last with ``tail``.
MemWriteAck  ``dst`` = ``src`` of the MemWrite, ``dunit`` = home,
             ``trk`` and ``line`` copied. ``err`` set on a SLVERR or
             DECERR response. Header only.
===========  =========================================================

The bridge sinks class F while it emits only class R. It stops taking F
while a resource is full (read slots, write slots or a queue), so a blocked
R stream eventually stops the F stream too. That is allowed by the class
order, because the NI always drains class R.

Errors
------

``o_err_valid`` pulses for one cycle, in the cycle after the NI accepts a
header with ``err`` set. The record holds code ``ERR_AXI``, message type
``MSG_MEMREAD`` for a Data packet or ``MSG_MEMWRITE`` for a MemWriteAck, and
the line. A message type other than MemRead or MemWrite on the F stream is
consumed up to its tail flit and reported with ``ERR_UNEXPECTED``, its type
and its line. Such a header waits while an errored header sits in the output
stage, so two reports never fall in one cycle.

Reset
-----

While ``i_rst_n`` is low, no valid or ready is asserted on the class F and
R streams. The AXI outputs are not gated with reset in the bridge, because
``cz_fabric`` gates them with ``i_rst_n`` at its pins. From the first rising
edge in reset the AXI valids are low and BREADY and RREADY are high, as in
an idle bridge. Reset clears every slot, queue and counter, and
transactions that were outstanding on the AXI ports are forgotten, so the
memory slave must be reset together with the bridge. The line buffer and metadata RAM are not reset. A message
offered in the first cycle after reset is accepted in that cycle.

Ports
-----

===========  ====  ===============  =========================================
port         dir   type             meaning
===========  ====  ===============  =========================================
i_clk        in    logic            clock
i_rst_n      in    logic            synchronous reset, active low
i_node       in    cz_node_t        own node (unused, the NI fills ``src``)
i_f_valid    in    logic            class F flit valid
o_f_ready    out   logic            class F flit accepted
i_f_flit     in    cz_flit_t        MemRead or MemWrite flit
o_r_valid    out   logic            class R flit valid
i_r_ready    in    logic            class R flit accepted
o_r_flit     out   cz_flit_t        Data or MemWriteAck flit
o_aw_valid   out   logic            AXI AW valid
i_aw_ready   in    logic            AXI AW ready
o_aw         out   cz_axi_ax_t      AXI AW payload
o_w_valid    out   logic            AXI W valid
i_w_ready    in    logic            AXI W ready
o_w          out   cz_axi_w_t       AXI W payload
i_b_valid    in    logic            AXI B valid
o_b_ready    out   logic            AXI B ready
i_b          in    cz_axi_b_t       AXI B payload
o_ar_valid   out   logic            AXI AR valid
i_ar_ready   in    logic            AXI AR ready
o_ar         out   cz_axi_ax_t      AXI AR payload
i_axr_valid  in    logic            AXI R valid
o_axr_ready  out   logic            AXI R ready (always high)
i_axr        in    cz_axi_r_t       AXI R payload
o_err_valid  out   logic            one-cycle error report
o_err        out   cz_err_rec_t     error record
===========  ====  ===============  =========================================

The AXI read data channel is named ``axr`` so that it does not clash with
the class R stream. Every AR and AW has ADDR = ``line << 6``, LEN 3, SIZE 4,
BURST INCR, LOCK 0, CACHE 0010 and PROT 000. ARIDs run from 0 to 31 and
AWIDs from 0 to 15.

Storage
-------

================  ===========  ===========================================
structure         size         kind
================  ===========  ===========================================
class F input     130          flops
line buffer       128 x 128    one-read one-write RAM, 2 fakeregfile_128x64
read metadata     32 x 69      one-read one-write RAM wrapper, flops
write slots       16 x 53      flops, searched by line on every header
done queue        32 x 5       flop FIFO
AR and AW queues  1 x 47 each  flop FIFOs
W queue           2 x 145      flop FIFO
B queue           1 x 5        flop FIFO
R input register  137          flops
================  ===========  ===========================================

Synthesis of the bridge alone at 2.5 ns on ASAP7's slow corner (``make
syn-unit UNIT=cz_mem``), with the line buffer in two fakeregfile_128x64
macros and their Liberty timing, meets the clock by 570 ps by the
synthesis layout estimate, with 4,407 flip-flops, of which the read
metadata takes 2,208 ("Synthesis and timing", Results). Note that the W
queue's push is decoded from the input state and the queue's ready alone.
Taken through the general input handshake, it put the same-line search of
the write slots on the path into the W queue, and the slack fell to 288 ps.

Verification
------------

The testbench in ``dv/mem`` drives random MemRead and MemWrite streams, full
and partial, into the bridge with random gaps, and holds the class R stream
with random ready and long stalls. An AXI4 memory model answers with random
latency and ready. It returns responses out of order across IDs, interleaves
read beats of different IDs, and injects SLVERR and DECERR on chosen lines.
It checks burst attributes, ID reuse, WLAST, and that no AW reaches a line
whose earlier write has not had its B. A write lands in the model when its B
is first presented, and the testbench checks each landing against the next
write issued to that line, which catches reordering. Every Data packet and
MemWriteAck is checked field by field and beat by beat against a reference
memory, every error report against its packet, and the model's memory
against the reference at the end. The stimulus never has a read and a write
to one line outstanding together, as home guarantees.

=====================  ====================================================
test                   what it adds
=====================  ====================================================
mem_smoke              short mixed run
mem_rand               long mixed run over 48 lines
mem_rand_read_heavy    80% reads and 60% partial writes over 16 lines
mem_full               bursts of 100 reads or writes against a slow
                       memory, and a check that 32 reads and 16 writes
                       were outstanding at once
mem_same_line          writes piling up on three lines
mem_axi_err            SLVERR and DECERR on 30% of the lines
mem_reset              six resets in mid-traffic, each followed by a
                       message in the first cycle after reset
mem_stray              unexpected message types with and without bodies
mem_backpressure       AXI ready at 30% and a mostly blocked class R stream
mem_mixed              resets, errors and strays together on eight lines
=====================  ====================================================

All ten tests pass in the simulator, and 16 further seeds of each pass too.
The tests also run under Verilator (``dv/coverage.sh '^mem_'``), where they
cover every branch of the three files and every line except the
declarations of the ``p_hold`` property, which Verilator counts as lines
that never run. Resets in the testbench last two to five cycles.
