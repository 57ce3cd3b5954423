Reachability wave
=================

Every tile has one ``cz_reach``. It holds the usable-port table that both
routers of the tile read: two bits per destination node, bit 0 for the
productive X port and bit 1 for the productive Y port. A port is usable for
a destination when a fault-free minimal path continues from the neighbour
behind it. The routers pick only usable ports, so a packet cannot walk into
a dead end such as a fault chain on the destination's row or column. The
ranking rules of the routing scheme (M. Ahmed, V. Laxmi, M. S. Gaur,
"Performance analysis of minimal path fault tolerant routing in NoC",
Journal of Electronics (China) 28(4/5/6), 2011, section III.2) only steer
away from such places, and they give way under load.

The unit also keeps the reach vector ``R``, one bit per node. ``R[d]`` is
set when a fault-free minimal path leads from this tile to node ``d``. The
NI uses it to drop messages to unreachable nodes, and the register block
reads the live nodes that are missing from it as the tile's unreachable
report.

Operation
---------

After reset the table holds the fault-free answer: every productive port is
usable and ``R`` has a bit for every node of the K by K mesh. That is what
the reset fault map gives, so traffic can flow before firmware has run.

Firmware starts a wave with the last step of a commit, and every tile sees
the start pulse in the same cycle. The fabric is idle then, and the NIs hold
injection while ``o_busy`` is high. The wave works in rounds, one per cycle:

* On the start pulse, ``R`` is cleared to the tile's own bit (set only when
  the tile is alive) and the table to zero.
* In each round, for every destination ``d`` at once, the X bit is set when
  ``d`` lies east or west, the link that way is good and that neighbour's
  ``R[d]`` is set. The Y bit is found in the same way. ``R[d]`` is then the
  own bit or either table bit.

After round ``r``, ``R[d]`` is set exactly when a fault-free minimal path of
at most ``r`` hops exists. The longest minimal path on a K by K mesh has
2(K-1) hops, so after 2(K-1) rounds the table is final and ``o_busy``
falls. At K = 8 that is 14 cycles.

======  =====================================================
cycle   state
======  =====================================================
0       ``i_wave_start`` high
1       ``R`` holds the own bit, ``o_busy`` high
1 + r   ``R`` and the table hold the result of round r
2K - 1  round 2(K-1) done, ``o_busy`` low, table final
======  =====================================================

A start pulse during a wave starts it again from round 0.

Each neighbour's vector comes straight from that neighbour's ``R``
register. We mask it with our own link-good bit before use, and ports off
the mesh edge are masked whatever the record says, so a dead neighbour or
a failed link cannot set anything, whatever it drives. A dead tile has no
good link and no own bit, so its ``R`` stays zero after a wave.

For example, take the 7 by 7 mesh of the paper's section IV, with node 24
dead (node 27 here) and its 14 failed links. The paper's failed link 8-15
runs from (1,1) to (1,2), on the column of destination (1,2), which is node
17 here. From node 0 at (0,0), the east neighbour (1,0) is alive and the
link to it is good, but every minimal path from (1,0) to (1,2) runs down
column 1 through the failed link. The wave therefore marks only the Y port
of node 0 usable for node 17, and the same holds at (0,1). A packet goes
south twice and then east along row 2. Over the whole mesh, 1,820 of the
2,304 ordered pairs of live nodes have a minimal path.

Ports
-----

================  ===  =====================  =============================================================
port              dir  type                   meaning
================  ===  =====================  =============================================================
``i_node``        in   ``cz_node_t``          own coordinates, static
``i_links``       in   ``cz_tile_links_t``    own alive bit and link-good bits from the commit
``i_live``        in   ``logic [63:0]``       tile-live mask by node, used for the report only
``i_wave_start``  in   ``logic``              one-cycle start pulse, sent while the fabric is idle
``i_nbr_reach``   in   ``logic [63:0] [4]``   each neighbour's ``R`` by direction, ``DIR_NORTH`` first, raw
``o_reach``       out  ``logic [63:0]``       own ``R``, a register, to the four neighbours and the NI
``o_usable``      out  ``logic [63:0][1:0]``  usable-port table, a register, to both routers
``o_busy``        out  ``logic``              wave running, the NI holds injection
``o_unreach``     out  ``logic [63:0]``       live nodes missing from ``R``, zero while busy or dead
================  ===  =====================  =============================================================

The fault record must not change while ``o_busy`` is high, and an
assertion checks it. The live mask only feeds the report, which reads zero
during a wave.

Registers
---------

============  ====  ==================================
register      bits  contents
============  ====  ==================================
``reach_r``   64    ``R``
``usable_r``  128   the table
``busy_r``    1     wave running
``round_r``   4     rounds done, ``$clog2(2K-1)`` bits
============  ====  ==================================

Synthesis of the unit alone at K = 8, with ``i_node`` left as an input
(``make syn-unit UNIT=cz_reach``), gives 197 flip-flops. With the node
fixed at (3,3), as in a tile, it gives 167.
Table bits that are never productive (the X bit of every node in the own
column, for example) are constants, and for a destination in the own row or
column ``R[d]`` equals its one table bit, so synthesis merges the two. The
round logic is a few gates per bit and meets the 2.5 ns clock with over
1.5 ns to spare.

Assertions
----------

=======================  ================================================================
assertion                checks
=======================  ================================================================
``a_usable_productive``  only productive ports of mesh nodes are ever usable
``a_busy_rounds``        ``o_busy`` is high exactly in the 2(K-1) cycles after each start
``a_round_range``        the round counter stays below 2(K-1) while busy
``a_links_held``         the fault record holds still while busy
``a_reach_grows``        during a wave ``R`` only gains bits
``a_reach_mesh``         ``R`` never names a node outside the mesh
=======================  ================================================================

Each is a single expression under the clock, so the proof below reads
the same properties.

Proof
-----

``formal/reach`` holds a SymbiYosys job on a 3 by 3 mesh of ``cz_reach``.
The fault map (alive bit of each of the 9 tiles, the 6 horizontal and 6
vertical links) is symbolic and held from the first cycle. Reset, the start
pulse, the live mask and the junk driven on every masked wire are free in
every cycle, so starts during a wave, resets in the middle of one and
junk on every failed or missing link are all included. The harness builds
each tile's link record as the register block does.

The harness finds the expected bits by enumerating every minimal path of
every pair and testing its links, which shares nothing with the wave's
round-by-round recursion. It checks, for every tile in every cycle:

* before any wave, the reset table;
* after round ``r`` of a wave, ``R[d]`` set exactly when a path of at most
  ``r`` hops exists, and each table bit set exactly when the link is good
  and a path of fewer than ``r`` hops continues from the neighbour;
* ``o_busy`` high exactly while the harness counts fewer than 2(K-1)
  rounds;
* the unreachable report once the wave is done.

Once the wave is done, these are the settled bits against path existence,
which is also stated as one separate assertion. The ``prove`` task runs
k-induction with a depth of 8 and passes, so the result holds in every
cycle, not only the first 8. The ``cover`` task reaches a finished wave in
step 7. ``formal/run.sh`` runs every job under ``formal/`` and fails on a
failed, undecided or broken task. The two tasks take about half a minute
together.

The proof does not cover a mesh larger than 3 by 3, a fault map that
changes between waves, or the routers' use of the table. The tests below
cover those.

Verification
------------

The tests are listed in ``dv/ft/tests.list`` and run in the full build.
``tb_ft`` builds a K by K mesh with both routers and a ``cz_reach`` in every
tile, and the testbench's own packet sources and sinks on the local ports.
Every wire across a link that is not good, and every edge port, carries
random values or X on alternate cycles. The testbench computes link records
as the register block does and checks, after each wave:

* a path-count model of every pair, by the paper's formulas (1) to (4): the
  binomial count of minimal paths less the paths through failed links,
  by inclusion-exclusion over the failed links that meet the boundary
  condition, with a dead node failing its links. A count over the bounding
  box must give the same number for every pair.
* every ``R`` bit against a nonzero count, every table bit against the
  count from the neighbour, and the unreachable report.
* the wave's length on every tile.

The traffic covers every pair of live nodes with a minimal path on both
networks, then random and transpose traffic, with packets of one to six
flits, random ybit within a column and random sink backpressure. Every
packet must arrive once, at its destination, unchanged, with a hop count
(counted on the links) equal to its Manhattan distance. Every head must
leave by a port the model rates usable, and nothing may leave on, or
return a credit over, a link that is not good. A watchdog ends a test that
delivers nothing for 4,000 cycles.

==================  ==================================================================  ==========================================
test                content                                                             result
==================  ==================================================================  ==========================================
``ft_paper_k7``     the paper's 14 failed links and node 24, two waves                  9,760 packets in 3,387 cycles
``ft_paper_bp_k7``  the same at full injection, sinks draining a quarter of the cycles  9,760 packets in 4,639 cycles
``ft_chain_k7``     fault chains on the row and column of node (5,5), traffic into it   11,250 packets, 11,725 hops beside a chain
``ft_none_k7``      no faults, traffic offered from reset on, then a wave               wave gives the reset table
``ft_none_k8``      the same at K = 8                                                   wave gives the reset table
``ft_random_k7``    four random maps with dead, failed and fused-off tiles              19,494 packets
``ft_random_k8``    three random maps at K = 8                                          21,812 packets
``reach_fv_k3``     the proof harness with 400 random maps, restarts and resets         400 waves settled
``reach_fv_k4``     the same at K = 4 with 300 maps                                     300 waves settled
==================  ==================================================================  ==========================================

Each test takes under a minute. The counts above are from one run at the
seeds in the list.
