AMO datapath
============

``cz_amo`` executes the RISC-V AMOs of the home slice on one 16-byte beat of
the line buffer. The home slice hands it the operation, the beat that holds
the target, and the operand, and gets back the old value and the beat with
the new value merged in. The unit takes one operation every cycle and never
stalls. Each result appears exactly ``AMO_LATENCY`` (3) cycles after its
operation, so the home slice needs no handshake, only the tag that comes
back with the result.

The unit does not check its inputs. The home slice answers a misaligned AMO
or an unknown operation with an error before the unit sees it (see
"Carrizozo-DIR interface specification", section AMOs).

Pipeline
--------

A 64-bit add or compare does not fit in one 2.5 ns cycle at the slow corner
together with the lane select and the merge, so the work is spread over
three register stages.

=====  ==========================================================================
stage  work
=====  ==========================================================================
1      Pick the target out of the beat (word by ``i_byte[3:2]``, doubleword by
       ``i_byte[3]``). Extend the old value and the operand to 65 bits, with
       the sign for AMOMIN and AMOMAX and with zeros otherwise, so that one
       signed compare serves both sizes and both signednesses.
2      Add and compare in 32-bit halves: the lower sum with its carry, the
       upper sum for both carries in, and the upper and lower compares. Also
       the XOR, AND or OR of the two values.
3      Join the halves (the carry picks the upper sum, the upper compare
       decides unless its halves are equal), choose the new value, merge it
       into the beat at the target, and sign-extend a word's old value to 64
       bits.
=====  ==========================================================================

A word operation writes 32 bits and leaves the other twelve bytes of the
beat as they were, including the other half of its doubleword. The upper
half of a word operand and ``i_byte[1:0]`` (``i_byte[2:0]`` for a
doubleword) are ignored.

Ports
-----

============  ===  ==========================  ===============================================
port          dir  type                        meaning
============  ===  ==========================  ===============================================
i_clk         in   logic                       clock
i_rst_n       in   logic                       synchronous reset, active low
i_valid       in   logic                       an operation enters
i_op          in   cz_amo_e                    operation
i_dw          in   logic                       1 for a doubleword, 0 for a word
i_byte        in   logic [3:0]                 byte offset in the beat (line offset [3:0])
i_operand     in   logic [63:0]                operand, a word in [31:0]
i_beat        in   logic [PAYLOAD_W-1:0]       the beat of the line that holds the target
i_tag         in   logic [TAG_W-1:0]           returned with the result
o_valid       out  logic                       result, three cycles after ``i_valid``
o_tag         out  logic [TAG_W-1:0]           tag of the operation
o_beat        out  logic [PAYLOAD_W-1:0]       ``i_beat`` with the new value merged in
o_old         out  logic [63:0]                old value, a word sign-extended
============  ===  ==========================  ===============================================

``TAG_W`` (default 3) is a parameter. The valid bits, the tags and the
control fields of every stage are reset, while the data registers are not.

==========  ===========================================  ===========================
``i_op``    new value                                    compare
==========  ===========================================  ===========================
AMO_SWAP    operand
AMO_ADD     old + operand, modulo the operand size
AMO_XOR     old ^ operand
AMO_AND     old & operand
AMO_OR      old | operand
AMO_MIN     the smaller of old and operand               signed
AMO_MAX     the larger                                   signed
AMO_MINU    the smaller                                  unsigned
AMO_MAXU    the larger                                   unsigned
==========  ===========================================  ===========================

The module ends with assertions that ``o_valid`` is never unknown out of
reset, that it follows ``i_valid`` by exactly three cycles, and that a
result's tag and old value are known.

Verification
------------

The testbench in ``dv/amo`` computes every expected result with its own
model, written on the simulator's 32-bit and 64-bit integer types (``int``
and ``longint``, signed and unsigned) rather than on bit fields. It checks
the tag, the old value and the whole beat of every result, and that each
result comes exactly three cycles after its operation, with nothing in
between. It first runs every operation at both sizes on every pair of
twelve boundary values: zero, one, all ones, the signed extremes of both
sizes, the carries out of bit 31 and bit 63, and values that differ only in
one half of the doubleword. Each pair runs at every word offset of the beat
(four) and every doubleword offset (two), with random bytes around the
target, random low offset bits and, for a word, a random upper operand
half. Words are then run at every offset with the neighbouring word at an
extreme, so that a carry or sign that leaks into the other half shows.
Random operations follow, one every cycle, a third of them on boundary
values.

===================  ==============================================================
test                 case
===================  ==============================================================
amo_edges_random     the boundary runs, then 20,000 random operations back to back
amo_gaps             the boundary runs, then 5,000 random operations with idle cycles
===================  ==============================================================

Both tests pass in the simulator (``make test TESTS=^amo_``) and, built
with ``verilator --binary --timing --assert`` from ``dv/amo/tb.f``, in
Verilator. Built with ``--coverage-line`` as well, the two tests together
reach every line and branch point of the unit. Four faults planted by hand in a copy of the unit (a word
compare without sign extension, AMOMINU taken as a maximum, a word's old
value without sign extension, and a word written over its neighbour) each
fail ``amo_edges_random``.

Synthesis
---------

``make syn-unit UNIT=cz_amo`` synthesizes the unit alone from
``syn/cz_amo.f``: 894 flip-flops, 3,376 cells and 500 um2, with a worst
setup slack of 356 ps, from the operands into the upper sum of stage 2.
A single 64-bit add in stage 2 had met by 1 ps alone but missed by 165 ps
in a plain tile, which is why the add and the compare work on halves.
