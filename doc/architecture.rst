Carrizozo-DIR microarchitecture
===============================

The fabric is a K by K mesh of identical tiles (K = 8 in the product, 2
and 7 in tests) plus a register block beside the mesh. Every tile holds a
request router, a response router, a network interface, a coherence agent
for its L2 and one home slice of the directory. Four tiles on the west and
east edges also hold a memory bridge, and node 0 holds the I/O port. There is one clock with a 2.5 ns target at ASAP7's slow corner and
one synchronous, active-low reset. What the ports and registers do is
specified in "Carrizozo-DIR interface specification", and the coherence
messages and their races in "Coherence protocol". This document shows how
the pieces fit, so that a new colleague knows where to look.

Block diagram
-------------

::

                                cz_fabric
   APB3 ----> +---------------------------------------------------------+
   irq <----- | cz_csr                                                  |
              |   | cfg bus (registered broadcast)                      |
              |   | readback request      ^ readback words, summary bits|
              |   v                       | (gated by alive, OR tree)   |
              |  +-------------------------------------------------+    |
              |  | cz_tile x K*K                                   |    |
              |  |                                                 |    |
   L2 port <=====> cz_agent          cz_home + cz_dir   cz_cfg_rx  |    |
              |  |     |   \            |     |                    |    |
              |  |     |    +------- cz_ni ---+                    |    |
              |  |     |            /      \                       |    |
              |  |  cz_mem     cz_rtr REQ   cz_rtr RSP             |    |
   AXI4 <========> (bridge     (2 VCs)      (2 F + 2 R VCs)        |    |
   (4 bridges)|  |  tiles)       | N E S W    | N E S W            |    |
              |  +---------------|------------|--------------------+    |
              |                  v            v                         |
              |            links to the four neighbouring tiles         |
              |                                                         |
   DMA AXI4 <=> I/O port at node 0 (DECERR responder under CZ_NO_IOP)   |
              +---------------------------------------------------------+

Tile contents
-------------

=============  ================================================================  ====================================
unit           job                                                               document
=============  ================================================================  ====================================
cz_rtr         five-port wormhole router, two stages, credit flow control        "Router microarchitecture"
cz_route       productive ports, PF and axis ranking, usable-port gating         "Router microarchitecture"
cz_ni          packetizing, class queues, injection hold, ejection buffers       "Network interface microarchitecture"
cz_agent       16 miss trackers, 4 writeback buffers, L2 port, probes            "Coherence agent microarchitecture"
cz_home        32 trackers, 8 line buffers, line serialization, victims          "Directory and home microarchitecture"
cz_dir         16 ways by 512 sets with SECDED, init sweep                       "Directory and home microarchitecture"
cz_reach       fault map, reachability wave, usable-port table                    "Reachability wave"
cz_mem         AXI4 master, 32 reads and 16 writes outstanding (bridge tiles)    "Memory bridge microarchitecture"
cz_cfg_rx      configuration copies, error log, readback word                    this document
=============  ================================================================  ====================================

Node numbers are ``8*y + x`` everywhere inside the fabric, so a tile index
is converted only at the L2 port array of ``cz_fabric``. The AMO unit
(``cz_amo``) sits in every home slice and the I/O port (``cz_iop``) in the
tile at node 0, each unless the build leaves it out.
The reachability wave (``cz_reach``, "Reachability wave") sits in every
tile of the default build and feeds both routers' usable-port table and the
NI's reachable mask. Each tile's reach vector goes to its four neighbours
over registered sideband wires. In builds with ``CZ_NO_FT`` the tile ties
the table and the mask to all ones, the fault-free answer that the wave
also resets to.

Networks and message classes
----------------------------

Both networks carry 128-bit flits with a head and a tail bit. A link
carries one flit per cycle with a valid bit and a VC number, and credits
return on their own wires. A packet is a header flit (``cz_hdr_t``)
followed by 0, 1, 4 or 5 data flits (``cz_msg_data_flits``).

======  ===========  ===========  ===================================================  =====================
class   network      VCs          messages                                             consumers
======  ===========  ===========  ===================================================  =====================
Q       request      0, 1         GetS, GetM, Upgrade, PutE, PutM, AMO, ReadOnce,      home
                                  WriteLine, WritePartial
F       response     0, 1         FwdGetS, FwdGetM, FwdReadOnce, Inv, Recall,          agent, bridge
                                  MemRead, MemWrite
R       response     2, 3         Data, Grant, InvAck, RecallAck, RecallData,          agent, home, I/O port
                                  CopyBack, PutAck, Unblock, MemWriteAck,
                                  AmoResult, WriteDone
======  ===========  ===========  ===================================================  =====================

Each consumer sinks one class while emitting only later classes, and R is
always sunk because every R message lands in a tracker or buffer that was
reserved before the message that caused it. Inside a class, minimal
routing with the double-Y rule keeps the channel graph acyclic. The NI
sets the header's Y-channel bit once at injection (0 toward the east, 1
toward the west, 0 inside a column but for the proxy agent's Data in column
K-1), and every Y hop uses the VC of the class that matches it. The full
argument is in "Coherence protocol".

A router has two stages. VC allocation is stage 1, and switch allocation
with crossbar traversal into the output link register is stage 2. Link
traversal into the neighbour's input buffer takes the next cycle, so a
head flit advances one hop every 3 cycles. A single-flit packet skips VC
allocation and advances every 2 cycles. Route computation happens as the
head is written into its input VC, and its result is kept in the header's
``route`` bits. Every receiver masks its input valid and credit wires with
its own link-good bit from the tile's link record.

Home pipeline and budgets
-------------------------

The directory is two banks selected by the low set bit. A set is one
1,088-bit row (16 entries of 68 bits) read in one cycle, and every write
rewrites the whole row from the pipeline's update stage. A request reads
its bank in cycle 2 and writes it in cycle 6.

=====  ==============================================================================
cycle  work
=====  ==============================================================================
0      request head flit in the home router's ejection link register
1      NI hands the header to home, tracker match and allocation, SRAM address issued
2      SRAM read
3      tag compare on 16 ways beside the SECDED syndromes, recall target counts
4      hit and victim select, next state
5      SECDED encode, ack count, message header into home's output register
6      row write, first message offered to the NI
7      header flit in the NI's input register, source and Y-channel bit filled
8      flit valid at the router's injection input (no cycle of margin)
=====  ==============================================================================

A read and a write of different banks proceed in the same cycle, and a
read that meets a write to its own bank waits one cycle. Home therefore
sustains one request per cycle while requests alternate between banks,
and one request every two cycles when they all fall in one bank. A request
to a set that an older request is still updating takes the updated row
from a bypass or waits for it.

===================================================  ==========================================
budget                                               figure
===================================================  ==========================================
both routers of a tile                               at most 14,000 flip-flops (estimate 13,635)
zero-load hop                                        3 cycles, 2 for a single-flit packet
directory hit to first message                       at most 8 cycles (8 by the table above)
8x8 response network, uniform single-flit traffic    0.30 flits per node per cycle accepted
clock                                                2.5 ns at ASAP7's slow corner
===================================================  ==========================================

RAM mapping
-----------

An array of up to 4,096 bits behind a RAM wrapper stays in flip-flops.
A larger one is built from ASAP7's fakeram and fakeregfile macros.
``cz_ram_sp`` places columns of fakeram7_256x256 (256 words of 256 bits,
single port, no write mask), takes fakeram_256x64 for a last column of 64
bits or fewer, and adds a row of macros per 256 words. ``cz_ram_1r1w``
places columns of 64 bits in fakeregfile_64x64 (one read and one write
port) for up to 64 words, or in rows of fakeregfile_128x64 for more. The
register files' write masks are tied to all ones, so every RAM writes
whole words. Behavioural models of the four macros are in ``rtl/ram`` and
carry the macros' own module and pin names, so synthesis and layout put
the macros in their place.

=============================  ==============  ==============  ======================================  =========
array                          words x bits    wrapper         macros per instance                     per tile
=============================  ==============  ==============  ======================================  =========
directory bank (2 per slice)   256 x 1,088     cz_ram_sp       4 fakeram7_256x256, 1 fakeram_256x64    10
agent miss data                64 x 128        cz_ram_1r1w     2 fakeregfile_64x64                     2
bridge read lines              128 x 128       cz_ram_1r1w     2 fakeregfile_128x64                    2 (bridge)
bridge read metadata           32 x 69         cz_ram_1r1w     none, 2,208 flip-flops                  0
home line buffers              8 x 576         none            none, flip-flops                        0
=============================  ==============  ==============  ======================================  =========

A plain tile therefore holds 12 macros and a bridge tile 14. The
1,024-set directory of the layout build has 512-word banks, which take
two rows of five macros each. The directory RAM is not reset. After reset
each slice writes every row as invalid and takes no request until that
sweep ends.

Buffers and their sizes
-----------------------

Every buffer is sized by the credit loop or the rate that it serves. The
table lists each buffer and queue of a tile, with its storage, and what
sets its size. Entries are flits of 130 bits (128 payload, head, tail)
unless stated otherwise.

=================================  ===================  ==============  =======================================================
buffer                             entries x bits       storage         what sets the size
=================================  ===================  ==============  =======================================================
router input VC, request router    5 ports x 2 VCs x 3  flip-flops      3-cycle credit loop at one flit a cycle per VC
router input VC, response router   5 ports x 4 VCs x 3  flip-flops      as above
router output link register        1 per port           flip-flops      one link stage, part of the 3-cycle loop
NI input register                  1 per unit stream    flip-flops      one pipeline stage, one flit a cycle with a pass-through
                                                                        ready (7 streams, of which the I/O port's and the
                                                                        bridge's are removed where the unit is absent)
NI ejection VC buffer              3 x 6 VCs            flip-flops      3-cycle credit loop with the router's local output
NI injection link register         1 per router         flip-flops      one link stage, part of the 3-cycle loop
agent L2 request queue             2 x 185              flip-flops      one request a cycle behind a registered ready
agent class Q and R output queues  2 x 130 each         flip-flops      one flit a cycle behind a registered ready
agent fill queue                   4 x 179              flip-flops      RAM reads are issued against free entries so that the
                                                                        L2's ready stays out of the RAM enable, and a beat a
                                                                        cycle needs the entries of that loop
agent miss trackers                16                   flip-flops      16 misses per tile, the room the L2 port offers after
                                                                        reset (interface specification, "Reset and start-up")
agent writeback buffers            4 x 512 data         flip-flops      4 evictions per tile (interface specification, "Reset
                                                                        and start-up")
agent probe slots                  4 x 70 fields        flip-flops      four probes in flight at an L2 (interface specification,
                                                                        "Probes"). A slot keeps no line because the answer
                                                                        streams from the L2 or a writeback buffer. One line
                                                                        copy (4 x 128) holds a FwdGetS answer for its CopyBack
agent miss data                    64 x 128             2 macros        16 trackers x 4 beats
home trackers                      32                   flip-flops      the specified 32 transactions in flight per slice
home line buffers                  8 x 576              flip-flops      the specified 8 of the 32 trackers with a line buffer,
                                                                        each a line and its byte mask
home output registers              1 flit each, F, R    flip-flops      one stage per class stream
directory                          512 x 1,088          10 macros       the specified 8,192 entries per slice, 16 ways by 512
                                                                        sets
bridge class F input register      1                    flip-flops      one pipeline stage, pass-through ready
bridge read metadata               32 x 69              flip-flops      32 reads outstanding per bridge (interface
                                                                        specification, "Memory masters")
bridge read lines                  128 x 128            2 macros        32 reads x 4 beats, beats interleave across IDs
bridge done queue                  32 x 5               flip-flops      every read may complete before the output drains
bridge write slots                 16 x 53              flip-flops      16 writes outstanding per bridge (interface
                                                                        specification, "Memory masters")
bridge W queue                     2 x 145              flip-flops      one beat a cycle behind a registered ready
bridge AR, AW and B queues         1 each (47, 47, 5)   flip-flops      one entry per line of four beats, so half rate is
                                                                        enough
bridge AXI R input register        1 x 137              flip-flops      registered AXI input
bridge output stage                1                    flip-flops and  one flit a cycle, data held in the RAM outputs
                                                        RAM outputs
I/O port AR and AW split queues    2 x 74 each          flip-flops      one burst a cycle behind a registered ready (node 0)
I/O port read entries              8 x 512 data         flip-flops      8 line reads in flight (interface specification, "DMA
                                                                        slave")
I/O port write entries             8 x 576              flip-flops      8 line writes in flight (interface specification, "DMA
                                                                        slave"), data and byte mask
I/O port W fill order              16 x 18              flip-flops      up to two runs of W data per write entry
register block readback            1 word per tile      flip-flops      registered readback bus
=================================  ===================  ==============  =======================================================

The bridge's AR, AW and B queues have one entry each. Such a queue takes
a new entry every other cycle, which is twice the rate these channels
need. The router buffers are
the largest item. The routers' flip-flop count is checked against the
budget by ``make syn-routers``.

Configuration and readback
--------------------------

``cz_csr`` holds the registers of the interface specification. The fault
map and the remap table are a staging copy. Nothing reaches the tiles
until a commit, which sends every table over the registered configuration
bus (``cz_cfg_bus_t``). Each tile's ``cz_cfg_rx`` keeps its own copies and
passes them to the units. The bus carries one message per cycle:

==========  ==================  ===========================================================
kind        index               data
==========  ==================  ===========================================================
CFG_REMAP   remap index         [5:0] home node
CFG_LIVE    unused              [63:0] tile-live mask by node
CFG_TILE    node                [9:0] that node's ``cz_tile_links_t``
CFG_CTRL    0 (set)             [0] injection enable, [1] wave start, [13:8] cause enables
CFG_CTRL    1 (clear causes)    [5:0] causes to clear in every tile
CFG_CTRL    2 (clear record)    [5:0] node, [6] every node
==========  ==================  ===========================================================

A commit sends, one per cycle: CFG_CTRL set with injection off, CFG_TILE
for every node in row-major order, CFG_REMAP for indices 0 to 63,
CFG_LIVE, and CFG_CTRL set with injection on (and wave start if
requested). That is ``K*K + 67`` messages. Writes to IRQ_ENABLE,
IRQ_STATUS and ERR_CLEAR send their CFG_CTRL message at once. APB writes
wait while a commit runs, so the two sources never meet. The link records
of all 64 nodes are computed in parallel from the alive and fault masks,
and the commit picks one per cycle. A tile learns about its neighbours
only through its own record.

For example, at K = 7 with node 27 dead, node 26 receives link_good with
its east bit clear and pf set, and node 19 receives nbr_pf with its south
bit clear, because a dead node is not PF.

Reads of per-tile state go over the readback bus. ``cz_csr`` registers a
request (node and word), every ``cz_cfg_rx`` registers its word when it
is selected and drives zero otherwise, and ``cz_csr`` gates each tile's
word with its own ROUTER_ALIVE bit and OR-reduces them in two registered
levels (eight groups of eight, then the groups). The word code 8 asks
every tile at once for its cause bits, which gives IRQ_STATUS. The error
and unreachable summary bits and the wave-done bits are gated the same way
and reduced in a second registered stage, so a dead tile cannot disturb a
read or the interrupt whatever it drives.

=====  =============  =============================================  ============
cycle  where          what                                           APB
=====  =============  =============================================  ============
0      cz_csr         access seen, request registered                PREADY low
1      cz_cfg_rx      selected tile registers its word               PREADY low
2      cz_csr         gated words OR-ed in eight groups              PREADY low
3      cz_csr         groups OR-ed into PRDATA                       PREADY low
4                                                                    PREADY high
=====  =============  =============================================  ============

=====  ==============  ===================================================
code   word            contents
=====  ==============  ===================================================
0      ERR_INFO        {count[15:0], 3'b0, msg, code, 2'b0, lost, valid}
1      ERR_LINE_LO     line[31:0]
2      ERR_LINE_HI     line[41:32]
3      CAUSE           cause bits
4      SBE_COUNT       corrected directory errors
5      UNREACH_LO      unreachable destinations, nodes 0-31
6      UNREACH_HI      unreachable destinations, nodes 32-63
8      CAUSE (all)     every tile answers with its cause bits
=====  ==============  ===================================================

The error log lives in ``cz_cfg_rx``. It keeps the first record since the
last clear, a 16-bit saturating count of all errors, a separate 16-bit
count of corrected directory errors (which never take the record) and a
sticky bit per cause. ``o_err_sum`` is the registered OR of the causes
that are enabled. The units' error pulses arrive as a vector, one entry
per source (home, the agent's four sources, NI, bridge and I/O port, eight
in all), and several can arrive in one cycle. At node K-1 the multi-socket
bridge adds its three sources and its configuration check, twelve in all. All of them are counted and set their
causes. The lowest-numbered one becomes the record if none is held, and
``o_err_lost`` is set once the count is past one, which means that some
report is counted but not recorded. A unit that reports an error is added
as one more entry of the vector and of the parameter ``ERR_SOURCES``.

Ports of cz_csr (parameter ``K``):

==============  ====  =============================  ==============================================
port            dir   type                           meaning
==============  ====  =============================  ==============================================
i_clk           in    logic                          clock
i_rst_n         in    logic                          synchronous reset, active low
i_apb_*         in    logic                          APB3 PSEL, PENABLE, PWRITE, PADDR[11:0], PWDATA
o_apb_prdata    out   logic [31:0]                   APB3 PRDATA, registered
o_apb_pready    out   logic                          APB3 PREADY, registered
o_apb_pslverr   out   logic                          APB3 PSLVERR, registered
o_irq           out   logic                          interrupt, registered
o_cfg           out   cz_cfg_bus_t                   configuration broadcast, registered
o_rb_valid      out   logic                          readback request, one cycle
o_rb_node       out   logic [5:0]                    node of the request
o_rb_reg        out   logic [3:0]                    word code of the request
i_rb_data       in    logic [63:0][31:0]             every node's readback word, raw
i_err_sum       in    logic [63:0]                   every node's error summary bit, raw
i_err_lost      in    logic [63:0]                   every node's lost-error bit, raw
i_unreach_sum   in    logic [63:0]                   every node's unreachable summary bit, raw
i_wave_done     in    logic [63:0]                   every node's wave-done bit, raw
==============  ====  =============================  ==============================================

Ports of cz_cfg_rx (parameter ``K``, which sets the reset remap table and
live mask, and ``ERR_SOURCES``, the number of error sources):

===========  ====  ==========================  =================================================
port         dir   type                        meaning
===========  ====  ==========================  =================================================
i_clk        in    logic                       clock
i_rst_n      in    logic                       synchronous reset, active low
i_node       in    cz_node_t                   own node
i_cfg        in    cz_cfg_bus_t                configuration broadcast
o_remap      out   logic [63:0][5:0]           remap table copy, reset to the interface's value
o_live       out   logic [63:0]                tile-live copy, reset to every real node
o_links      out   cz_tile_links_t             own link record, alive with every link masked
o_inject_en  out   logic                       injection enable, low until a commit ends
i_err_valid  in    logic [ERR_SOURCES-1:0]     error reports by source, one-cycle pulses
i_err        in    cz_err_rec_t [ERR_SOURCES]  the reports: code, message type, line
i_sbe        in    logic                       corrected directory error, one-cycle pulse
i_unreach    in    logic [63:0]                destinations this tile cannot reach
i_rb_valid   in    logic                       readback request
i_rb_node    in    logic [5:0]                 node of the request
i_rb_reg     in    logic [3:0]                 word code of the request
o_rb_data    out   logic [31:0]                registered word, zero unless selected
o_err_sum    out   logic                       an enabled cause is set
o_err_lost   out   logic                       an error was counted but not recorded
===========  ====  ==========================  =================================================

The unit testbench in ``dv/csr`` runs the register block with one receiver
per tile at K = 8, 7 and 2, in both builds. It checks every register's
reset value and access, PSLVERR across the whole address space, the
commit's messages and every tile's copies against its own computation of
the link rules (the K = 7 case has node 27 dead and eight failed links),
the error log (with two, three and five sources reporting in one cycle,
and reports in the cycle of a clear), the interrupt, a dead tile driving
random values and X on
its readback and summary bits, and reset in the middle of a readback, a
commit and a held write, each followed by an access in the first cycle
after reset.

Reset
-----

Reset clears all control state. The routers start with every link masked
(link_good zero) and the NIs with injection held, so an L2 request
accepted right after reset waits in its tile until the first commit. The
registers return to a fault-free mesh with the identity remap, and the
directory sweep runs in every slice. Only the directory RAM and the data
paths of buffers are not reset.

``cz_fabric`` gates every ready and valid toward the L2s, the memory
slaves and the DMA master with ``i_rst_n`` beside its pins, which keeps the
late reset off any path that crosses a tile to an output. The units inside
a tile leave those outputs ungated, so they take their reset values at the
first rising edge in reset. Streams between units inside a tile are held
low in every reset cycle.

Build options
-------------

==========  ==============================================================
define      effect
==========  ==============================================================
CZ_NO_AMO   removes cz_amo, the agent answers an AMO with an error fill
CZ_NO_IOP   removes cz_iop, the DMA port answers DECERR
CZ_NO_FT    removes cz_reach, routers use plain double-Y minimal adaptive
CZ_NO_SOCK  removes cz_sock, the link port stays quiet and SOCKETS stays 1
==========  ==============================================================

``make test BUILD=min`` builds with all four. The port list never
changes, and CONFIG in the register block tells software which features a
build has.

Multi-socket bridge
-------------------

The multi-socket bridge lets two fabrics (sockets) share one address
space over a chip-to-chip link, with each line homed in the socket that
address bit ``A[SOCK_BIT]`` names. Its place in the fabric is built: the
link port, its registers, the bridge's streams at the network interface
of node K-1, the routing of remote lines by the agents and the I/O port,
and ``cz_sock``, which wires the three parts below. All three parts are
built, and the two-socket testbench joins two fabrics at K = 2, 3 and 8.
What the link port and the new registers do is in "Carrizozo-DIR
interface specification" (section Two sockets), the two-level protocol
in "Coherence protocol", and the unit itself in "Multi-socket bridge
microarchitecture".

The bridge, ``cz_sock``, goes into the tile at node K-1, which becomes a
fourth kind of tile at K = 8 and joins the memory bridge at node 1 at
K = 2. Its router must then be alive in every bin. ``cz_sock`` has three
parts:

=============  ======================================================================
part           job
=============  ======================================================================
link layer     flits and credits of the REQ, SNP and RSP classes on the link port,
               link-up and link-down
proxy agent    the other socket's requester at this socket's homes, and the path of
               their snoops to the other socket
proxy home     a second ``cz_home`` and ``cz_dir`` pair that is home to every remote
               line used in this socket
=============  ======================================================================

With two sockets the slice of node K-1 is no home, and the proxy agent
has its own VC at the local input of node K-1's request router, so the
requests it makes for the other socket never wait behind requests for the
proxy home. The header's unit field has grown to
3 bits, its ``txn`` and ``trk`` fields to 6 bits, and it gained ``runit``,
the requester's unit, so that a home can tell the proxy agent from tile
K-1's own agent. The bridge adds 20
RAM macros to node K-1. The define ``CZ_NO_SOCK`` leaves the bridge out,
and ``BUILD=min`` sets it with the other three.
