Planted faults (mutants)
========================

We check our tests by planting faults in the RTL and seeing whether the
tests notice. A mutant is a change to one line of a unit's RTL, such as an
``==`` turned into ``!=``. It is applied to a copy of the repository and the
unit's chosen test is run on that copy. If the test fails, the mutant is
killed. If it passes, the mutant survived, and we have found behaviour that
no test looks at.

The rows live in ``dv/mutants/mutants.tsv``. There are 70 rows in all, drawn
over the units in nine parts, and all of them are active. ``make mutants``
runs every active row.

Drawing the rows
----------------

``dv/mutants/draw.sh SEED COUNT UNIT[=TEST]...`` draws ``COUNT`` new rows
for each listed unit and appends them to the table. A unit's files are
``rtl/*/cz_UNIT.sv`` and ``rtl/*/cz_UNIT_*.sv`` without packages, so
``home`` takes every ``cz_home_*.sv`` file and ``iop`` every
``cz_iop_*.sv`` file. The test of a unit is the one given after ``=``, or
else the test of the unit's last row in the table, and it must be listed
for the full build.

The script picks lines with plain patterns. It leaves out comments, blank
lines, declarations and port lists, instance connections, ``for`` and
``case`` headers, lines with a system task, property and sequence blocks,
and every assertion statement from ``assert``, ``assume`` or ``cover`` to
its semicolon. It also leaves out code between an ```ifdef`` or ```else``
and its ```endif``, because in our RTL that code is what the full build
drops. Of the lines that are left, a line is a candidate when one of the
operators below applies to it. The first operator in the list that fits
is used, at its first place in the line.

=====================  ==============================================
operator               change
=====================  ==============================================
``eq-to-ne``           `` == `` becomes `` != ``
``ne-to-eq``           `` != `` becomes `` == ``
``gt-to-lt``           `` > `` becomes `` < ``
``lt-to-gt``           `` < `` becomes `` > ``
``and-to-or``          `` && `` becomes `` || ``
``or-to-and``          `` || `` becomes `` && ``
``one-to-zero``        ``1'b1`` becomes ``1'b0``
``zero-to-one``        ``1'b0`` becomes ``1'b1``
``plus-to-minus``      `` + `` becomes `` - ``
``drop-not``           a ``!`` that is not part of ``!=`` is removed
``stuck-register``     ``x <= y;`` becomes ``x <= x;``
=====================  ==============================================

The binary operators are matched with a space on each side, which is how
Verible formats them, so ``<=`` and ``>>`` are never taken for ``<`` and
``>``.

A line is control when it is an ``if``, holds a ``?:``, or assigns a name
with one of the usual control words as a part (valid, ready, state,
enable, count, ptr, credit, grant, busy, head, tail and a few more, all
listed in the script). Every other line is data. Each unit gets half of
its rows in control and half in data. When ``COUNT`` is odd, the extra row
goes to control in the first unit, to data in the second, and so on, so
that the draw stays half control.

A later draw over new code uses ``--since REV`` before the seed. Only
lines that the checkout adds or changes against the commit ``REV`` are then
candidates, as ``git diff -U0 REV -- rtl`` lists them, and the rules above
pick among them as usual. Lines that earlier draws sampled already are
left alone, so the new code gets every row of the draw. The table's
comment line of such a draw names the commit. ``--since`` works with
``--list`` as well.

When only some of the new lines should be drawn, ``--lines FILE`` gives
them as a list, one ``FILE:LINE TEST`` a line, with ``#`` comments. Only
the listed lines are then candidates, and each row that the draw takes
from the list names the test given there instead of the unit's test. A
listed line may be in a package of the unit (``cz_home_pkg.sv`` for
``home``), which the draw otherwise leaves out. The draw fails when a
listed line is not a candidate of the listed units or names a test that
is not in the full build, so that a slip in the list cannot shrink the
draw unnoticed. The comment line of such a draw names the list and the
commit whose RTL the line numbers refer to.

The candidates of all listed units are shuffled once with ``shuf``, which
takes its random bytes from an AES stream keyed by the seed. The script
walks the shuffled list and takes each line whose unit still needs a row
of its class, skipping lines whose file and text the table holds already.
The same RTL and seed always give the same rows, and a seed is used once.
``draw.sh --list UNIT...`` prints the candidates with their class and
operator, which is useful to check the patterns.

The rules of the table are strict. It is committed before any run. A row
leaves it only if it does not build or its line is gone, and later draws
only add rows. Nothing else in a row changes, except that a row can be
marked as proved equivalent or waived, and that a row follows its line
when the line moves to another file. Such a row keeps its old text, new
text and test, and only its file and line are changed.

The first two draws were made by an earlier version of the script, which
parsed the RTL to leave out logic that only feeds assertions and shared
the rows among units in proportion to their candidate lines. Their rows
stay in the table as drawn. The patterns above find each of those 30
lines as a candidate, with the same class and operator.

Units and their tests
---------------------

Each unit has one fixed test, chosen for speed and for how much of the unit
it exercises. The test runs in the full build.

.. list-table::
   :header-rows: 1

   * - unit
     - files
     - test
   * - rtr
     - ``rtl/net/cz_rtr.sv`` and its input, output and allocator files
     - ``rtr_rsp_random_stall``
   * - route
     - ``rtl/net/cz_route.sv``
     - ``rtr_rsp_route``
   * - ni
     - ``rtl/net/cz_ni.sv``, ``cz_ni_rx.sv``, ``cz_ni_src.sv``, ``cz_ni_tx.sv``
     - ``ni_unit_s1``
   * - mem
     - ``rtl/coh/cz_mem.sv``, ``cz_mem_rd.sv``, ``cz_mem_wr.sv``
     - ``mem_mixed``
   * - csr
     - ``rtl/top/cz_csr.sv``
     - ``csr_commit_k8``
   * - cfg_rx
     - ``rtl/top/cz_cfg_rx.sv``
     - ``csr_multi_k8``
   * - agent
     - ``rtl/coh/cz_agent.sv`` and its rx, tx, mshr, wb, probe and fill files
     - ``agent_stalls``
   * - home
     - ``rtl/coh/cz_home.sv`` and its pipe, trk, seq, tx, action, resp and
       lbuf files
     - ``home_random_hot``
   * - dir
     - ``rtl/coh/cz_dir.sv`` and its match, victim and three ECC files
     - ``home_random_hot``
   * - reach
     - ``rtl/net/cz_reach.sv``
     - ``reach_fv_k4``
   * - amo
     - ``rtl/coh/cz_amo.sv``
     - ``amo_edges_random``
   * - iop
     - ``rtl/io/cz_iop.sv`` and its split, rd, wr and tx files
     - ``iop_mixed``
   * - tile
     - ``rtl/top/cz_tile.sv``
     - ``top_random_k2`` (no rows)

The agent test is random traffic with AMOs, long L2 stalls and Data
messages that carry the error bit. The home test runs random traffic on the small home build with 48
lines in two sets, so that victims, recalls and sleeping trackers are
common, with outputs ready half the time. The directory has no testbench of
its own and is tested inside home. The reachability test runs the wave's
proof harness in simulation on a 4 by 4 mesh, which compares every table
with path existence in every cycle, so the runner also copies ``formal/``.

A unit's rows join CI in the landing where the unit's own tests first pass,
so a unit is drawn only once it has a test. The ``active`` column is ``yes``
in every new row, unless the test that can catch the row has not joined the
build yet. Only the first and ninth draws have rows that were drawn
inactive.

Running the rows
----------------

``dv/mutants/run.sh`` (or ``make mutants``) first runs each chosen test on
an unchanged copy, because a test that already fails would kill every
mutant. Then, in parallel, it copies ``rtl/``, ``dv/``, ``tools/``,
``formal/`` and the Makefile into ``build/mutants/<id>/`` for each active
row and changes one line of the copy. It elaborates the test's file list
with slang to check that the copy builds, and then runs the test through
the copy's ``dv/run_tests.sh``. Give row ids as arguments to run only those
rows, active or not.

A row keeps its old text, new text and test for good. Its file and line
number follow the text: when an edit moves the line, or a split moves it
into another file, the row is updated to the place that holds the text now.
The runner locates the line by its old text. When the line has moved
since the row was last updated and its text occurs once in the file, the
runner takes it there, and the verdict also names the recorded line. When
the text occurs more than once, the nearest occurrence need not be the
line that was drawn, so the row fails as ``line moved`` until its line is
updated. For example, M14 was drawn at line 55 of ``cz_rtr_output.sv``, on
the reset value of ``held_r``. Its text is now at lines 66 and 72, and the
row names line 66, which is still the reset value. When the memory
bridge was split into three files, M03 and M09 moved to ``cz_mem_rd.sv``
and M08 stayed in ``cz_mem.sv`` at a new line. M31 to M33 were updated
after the change to the I/O port's WRAP reads. Every row of the table
now names the line that holds its old text.

==============================  ===========================================  ===========
verdict                         meaning                                      counts as
==============================  ===========================================  ===========
killed                          the test failed, its watchdog included       pass
survived                        the test passed                              fail
survived, waived                the row carries a waiver reason              pass
survived, known issue           the id is in ``dv/known_issues.list``        not counted
equivalent, proof not rerun     marked ``equivalent`` in the table           pass
equivalent, proved              proof repeated with ``PROVE=1``              pass
does not build                  elaboration failed, so the row is dropped    fail
line gone                       the old text is no longer in the file        fail
line moved                      the text moved and occurs more than once     fail
timed out                       the run reached ``MUTANT_TIMEOUT`` (180 s)   fail
log limit                       the log reached ``MUTANT_LOG_MB`` (1 GB)     fail
==============================  ===========================================  ===========

A test that logs an error every cycle and does not stop can write gigabytes
in three minutes, so the runner caps the size of every file a test writes
and stops the test at the cap. Like a time-out, this is no kill, because
the test did not end by itself. A test that does end by itself stays well
under the cap. M23, for example, logs about 400 MB of failed assertions
before the home testbench's cycle watchdog ends it. Of every log over
64 MB only the first and last megabyte are kept.

The script prints one line per row, a tally, and a closing
``mutants: N passed, N failed`` line, and it exits non-zero on any failure.
At most two rows may carry a waiver, and each must give its reason in the
last column.

A row that survives needs a new test, or a proof that the mutant is
equivalent to the original. ``dv/mutants/prove.sh ID`` builds a miter of
the row's module against its mutant with Yosys and proves it with
SymbiYosys (``abc pdr``). Both copies start with every flop at zero and the
proof covers every input sequence from there, which includes a reset in the
first cycle, so it covers every run after reset. A proved row gets
``equivalent`` in its last column. Because a proof can take many minutes,
CI does not repeat it. ``PROVE=1 dv/mutants/run.sh`` does.

First draw
----------

The first draw (seed ``part1``) gave 15 rows to the units whose RTL and
tests existed. It was made when the agent, home, directory and reachability
units were not yet written. We expect those to be about as large as
everything else together, so they get the other 15 rows in a second draw.
The NI's tests joined the test lists just after the draw, so its three rows
were drawn inactive and activated before the first run.

These rows are deliberate test bugs. Each one is applied only to a copy of
the repository under ``build/mutants``, and none of them is a switch, define
or option of the product.

.. list-table::
   :header-rows: 1

   * - id
     - unit
     - line
     - class
     - old text
     - new text
     - test
     - result
   * - M01
     - csr
     - ``cz_csr.sv:396``
     - control
     - ``if (!i_rst_n) begin``
     - ``if (i_rst_n) begin``
     - ``csr_commit_k8``
     - killed
   * - M02
     - csr
     - ``cz_csr.sv:341``
     - data
     - ``remap_r <= REMAP_RESET;``
     - ``remap_r <= remap_r;``
     - ``csr_commit_k8``
     - killed
   * - M03
     - mem
     - ``cz_mem_rd.sv:168``
     - data
     - ``rd_err_r[rd_free_id]  <= 1'b0;``
     - ``rd_err_r[rd_free_id]  <= 1'b1;``
     - ``mem_mixed``
     - killed
   * - M04
     - csr
     - ``cz_csr.sv:651``
     - data
     - ``cfg_r <= cfg_nxt;``
     - ``cfg_r <= cfg_r;``
     - ``csr_commit_k8``
     - killed
   * - M05
     - rtr
     - ``cz_rtr_output.sv:44``
     - control
     - ``assign credit_valid = i_credit.valid && i_good;``
     - ``assign credit_valid = i_credit.valid || i_good;``
     - ``rtr_rsp_random_stall``
     - killed
   * - M06
     - csr
     - ``cz_csr.sv:530``
     - control
     - ``inject_r <= 1'b0;``
     - ``inject_r <= 1'b1;``
     - ``csr_commit_k8``
     - equivalent
   * - M07
     - cfg_rx
     - ``cz_cfg_rx.sv:142``
     - control
     - ``err_count_r <= ERR_COUNT_W'(i_err_valid);``
     - ``err_count_r <= err_count_r;``
     - ``csr_errors_k8``
     - killed, then removed (line gone)
   * - M08
     - mem
     - ``cz_mem.sv:138``
     - control
     - ``assign in_is_read = in_state_r == IN_HEAD && in_hdr.msg == MSG_MEMREAD;``
     - ``assign in_is_read = in_state_r != IN_HEAD && in_hdr.msg == MSG_MEMREAD;``
     - ``mem_mixed``
     - killed
   * - M09
     - mem
     - ``cz_mem_rd.sv:123``
     - control
     - ``if (!i_rst_n) begin``
     - ``if (i_rst_n) begin``
     - ``mem_mixed``
     - killed
   * - M10
     - ni
     - ``cz_ni_tx.sv:67``
     - control
     - ``assign head_sent = class_grant[c] && send && !busy_r[c];``
     - ``assign head_sent = class_grant[c] || send && !busy_r[c];``
     - ``ni_unit_s1``
     - killed
   * - M11
     - ni
     - ``cz_ni_rx.sv:228``
     - control
     - ``credit_vc_r <= '0;``
     - ``credit_vc_r <= credit_vc_r;``
     - ``ni_unit_s1``
     - waived
   * - M12
     - rtr
     - ``cz_rtr_input.sv:82``
     - data
     - ``tie_flip_r <= 1'b0;``
     - ``tie_flip_r <= 1'b1;``
     - ``rtr_rsp_random_stall``
     - killed
   * - M13
     - ni
     - ``cz_ni_src.sv:145``
     - data
     - ``owner_r <= owner_nxt;``
     - ``owner_r <= owner_r;``
     - ``ni_unit_s1``
     - killed
   * - M14
     - rtr
     - ``cz_rtr_output.sv:66``
     - data
     - ``held_r[u] <= 1'b0;``
     - ``held_r[u] <= 1'b1;``
     - ``rtr_rsp_random_stall``
     - killed
   * - M15
     - route
     - ``cz_route.sv:34``
     - data
     - ``assign east = i_dst.x > i_node.x;``
     - ``assign east = i_dst.x < i_node.x;``
     - ``rtr_rsp_route``
     - killed

The result column gives the result of the latest run. In the first run, 10
of the 15 rows were killed, one was proved equivalent, one was waived and
three survived (M01, M10 and M12). All of them ran in about 20 seconds on
eight cores.

Survivors
~~~~~~~~~

M01 keeps the error, unreachable and wave summaries of the register block at
their reset values in operation, and loads them only during reset. In the
first run of the commit test no tile reported an error or an unreachable
pair, and every tile held its wave-done input at one, so the summaries read
the same with or without the fault. The commit test now ends with a phase
on the last fault map of the run. Alive and dead tiles log errors, first
with the cause's enable clear and then with every enable set, report
unreachable nodes, and hold their wave-done input low one at a time. After
each step the test reads IRQ_STATUS, ERR_PENDING, UNREACH_PENDING and
STATUS and checks ``o_irq``, expecting only the alive tiles to show.
Clearing every cause through IRQ_STATUS must bring the interrupt and the
pending bits back to zero. The fault holds ERR_PENDING, STATUS.IRQ,
STATUS.UNREACH, STATUS.WAVE_DONE and the interrupt at their reset values,
and the commit test now kills M01 at all three mesh sizes.

M06 leaves the injection bit set when a commit sequence starts. The bit is
read only by an IRQ_ENABLE write, and writes wait while the sequencer is
busy. The sequence always ends in its release state, which sets the bit
again, so no write can see the difference. ``prove.sh M06`` proved the
mutant equivalent in about ten minutes.

M12 starts the tie bit of every input port at one instead of zero, so the
first tie after reset goes to the Y port instead of the X port. The router's
description says that reset clears the tie bit and that ties then alternate
X, Y, X. The random tests accept either productive port, and the route test
accepts either port for the first tie after a reset, so none of them noticed.
The row now names a new test, ``rtr_rsp_tie``, so M12 is the one rtr row
that does not use the unit's fixed test. It and ``rtr_req_tie`` send lone
heads at zero load from every input of a random node. Some of them have two
usable productive ports that rank equal, and the others do not tie. The
test checks that the ties at each input leave on the X port, then the Y
port, then X, counted from the last reset, and that heads which do not tie
leave the order alone. Each of the eight rounds begins with a reset, new
tables and a new node, and the reset often comes while an input's tie bit
is set. Both tests pass on the RTL in both builds and fail on the mutant.

M10 advances the NI's VC pointer of a class on every grant to the class
and on every send while the class is between packets, not only when one of
its heads is sent. New packets still take a VC with a credit, but the
choice no longer rotates between the two VCs as the NI's description
requires. The NI test accepted any VC of the class, so it passed. The NI
testbench now counts the credits of each VC from its links, so that a head
seen on the link is judged by the credits of the cycle in which it was
chosen. When a head and the previous head of its class both found a credit
on each of the class's VCs, the two heads must be on different VCs. A head
that finds one VC without a credit must take the other, so it is not
checked and does not count as the previous head. Each seed checks about
2,500 pairs, and the test fails if it checks fewer than 100. The RTL passes
all three seeds in both builds, and the mutant fails all three with several
hundred reports each. M10 keeps ``ni_unit_s1``, which now holds the check.

With the commit test's new phase, ``rtr_rsp_tie`` and the NI rotation
check, every row of the first draw is killed, proved equivalent or waived.

Waivers
~~~~~~~

M11 stops reset from clearing the VC field of the NI's credit output. The
field is read only together with the credit's valid bit, which reset still
clears, and the next cycle after reset loads the field again. The fault
therefore changes only the VC field of an invalid credit, which no receiver
may look at. A proof of the raw outputs cannot show this, because the field
does differ, so we waive the row.

Second draw
-----------

The second draw (seed ``part2``) gave the other 15 rows to the agent, home,
directory and reachability units once their own tests passed. By candidate lines (agent 462, home 713, directory 65, reachability 41) the
shares came to 5, 8, 1 and 1 rows. The first draw had 8 control rows, so
the script asked for 7 control rows here to bring the table to 15 of 30.
The agent got 3 control and 2 data rows, home 4 and 4, and the directory
and the wave one data row each. The tile was left out. Its 37 candidate
lines would have given it 0.4 of the 15 rows, which rounds to none, and at
the time only some of the top-level tests that cover it passed.

.. list-table::
   :header-rows: 1

   * - id
     - unit
     - line
     - class
     - old text
     - new text
     - test
     - result
   * - M16
     - home
     - ``cz_home_seq.sv:98``
     - data
     - ``txn_r <= i_txn;``
     - ``txn_r <= txn_r;``
     - ``home_random_hot``
     - killed
   * - M17
     - home
     - ``cz_home_pipe.sv:206``
     - control
     - ``assign s5_write = s5_valid_r && (s5_act_r.kind == ACT_FIX || (s5_act_r.kind == ACT_DO``
     - ``assign s5_write = s5_valid_r && (s5_act_r.kind != ACT_FIX || (s5_act_r.kind == ACT_DO``
     - ``home_random_hot``
     - killed
   * - M18
     - agent
     - ``cz_agent.sv:261``
     - data
     - ``assign rsp_keep = !rsp_head_is_ack && mshr_keep;``
     - ``assign rsp_keep = !rsp_head_is_ack || mshr_keep;``
     - ``agent_unexpected``
     - killed
   * - M19
     - agent
     - ``cz_agent_wb.sv:216``
     - control
     - ``out_beat_r   <= out_beat_r + 1'b1;``
     - ``out_beat_r   <= out_beat_r + 1'b0;``
     - ``agent_stalls``
     - killed
   * - M20
     - home
     - ``cz_home_trk.sv:1089``
     - control
     - ``if (i_pf_taken && pf_idx == trk_idx_t'(i)) begin``
     - ``if (i_pf_taken && pf_idx != trk_idx_t'(i)) begin``
     - ``home_random_hot``
     - killed, then removed (line gone)
   * - M21
     - dir
     - ``cz_dir.sv:59``
     - data
     - ``assign wr_here = i_wr_valid && i_wr_set[0] == 1'(b);``
     - ``assign wr_here = i_wr_valid && i_wr_set[0] != 1'(b);``
     - ``home_random_hot``
     - killed
   * - M22
     - agent
     - ``cz_agent_mshr.sv:193``
     - control
     - ``assign alloc = i_alloc_valid && free_any;``
     - ``assign alloc = i_alloc_valid || free_any;``
     - ``agent_stalls``
     - killed
   * - M23
     - home
     - ``cz_home.sv:313``
     - control
     - ``assign wake_take = wake_valid && !pipe_own;``
     - ``assign wake_take = wake_valid || !pipe_own;``
     - ``home_random_hot``
     - killed
   * - M24
     - agent
     - ``cz_agent_mshr.sv:185``
     - control
     - ``if (!valid_r[i-1]) begin``
     - ``if (valid_r[i-1]) begin``
     - ``agent_stalls``
     - killed
   * - M25
     - home
     - ``cz_home_resp.sv:59``
     - data
     - ``o_expected = request && i_trk.wait_unblock && i_hdr.src == i_trk.req.req;``
     - ``o_expected = request && i_trk.wait_unblock && i_hdr.src != i_trk.req.req;``
     - ``home_random_hot``
     - killed
   * - M26
     - home
     - ``cz_home_tx.sv:184``
     - control
     - ``assign r_free = !r_valid_r || i_txr_ready;``
     - ``assign r_free = !r_valid_r && i_txr_ready;``
     - ``home_random_hot``
     - killed
   * - M27
     - agent
     - ``cz_agent.sv:381``
     - data
     - ``err_r <= '{code: ERR_UNEXPECTED, msg: rsp_head.msg, line: rsp_head.line};``
     - ``err_r <= err_r;``
     - ``agent_unexpected``
     - killed
   * - M28
     - home
     - ``cz_home_trk.sv:1044``
     - data
     - ``t.filling = 1'b1;``
     - ``t.filling = 1'b0;``
     - ``home_random_hot``
     - killed
   * - M29
     - home
     - ``cz_home_trk.sv:1143``
     - data
     - ``t.send_seq = 1'b0;``
     - ``t.send_seq = 1'b1;``
     - ``home_random_hot``
     - killed
   * - M30
     - reach
     - ``cz_reach.sv:119``
     - data
     - ``round_r  <= round_r + 1'b1;``
     - ``round_r  <= round_r + 1'b0;``
     - ``reach_fv_k4``
     - killed

The line of M17 is the first of a statement that runs over two lines, and
only that line changes. In the first run of the second draw, 9 rows were
killed, 3 survived and 3 ran until the runner stopped them. After the new
checks described below, all 15 are killed.

Survivors
~~~~~~~~~

M16 never loads the transaction number into the invalidation sequencer, so
every Inv and Recall that home sends carries a stale or unknown ``txn``.
The protocol says that ``txn`` always names the requester's own entry, and
the sharer copies it into its InvAck. The home testbench's agent model does
copy it, but its requester model finds the line's state by node and line
and never compares ``txn`` in a Data, Grant or InvAck with the request it
answers. None of the 19 home tests fails on the mutant. A check in the
requester model that every answer carries the ``txn`` of its request would
kill it, and would also cover the forwards. Tried in a copy, such a check
passed every home test on the RTL and failed 13 of them on the mutant.

M18 keeps the data flits of every response whose head the miss trackers
turn down, not only those of an accepted Data. The flits are then written
into the miss data RAM at the slot of the tracker that the header's ``txn``
names. The only headers that the trackers turn down and that carry data are
unexpected Data. The random test sends none, and the directed case for
unexpected messages sends one Data to a free tracker, whose slot a later
fill writes again before anyone reads it. None of the 14 agent tests fails.
A duplicate Data to a tracker that already has its data and still waits for
acknowledgements should show the fault as a corrupted fill.

M27 never loads the error record of a PutAck that names no busy writeback
buffer, so the agent reports the event with an unknown record. The random
test never sends such a PutAck. The directed case for unexpected messages
sends one and expects code, message and line, but the testbench compares
the record with ``!=``, which is not true when the record is unknown, so
the report passes. With ``!==`` in a copy, every agent test passed on the
RTL and ``agent_unexpected`` failed on the mutant.

M19 (the writeback buffer's beat counter never advances) and M22 (a miss
tracker is allocated whenever one is free, request or not) are found by the
agent test at once. Assertions fail and the testbench reports wrong head
bits or messages for unknown lines in every cycle, but the test does not
stop, and its progress watchdog does not fire while flits keep moving. The
runner stopped both at the log limit in under half a minute. M24 takes a busy
tracker as the free one and finds none after reset, so the L2 request port
is never ready. The test reports nothing and runs until the 180 s limit.
All three need the agent testbench to end by itself, by stopping after its
first errors and by failing at a cycle limit scaled to the operation count.
Once it does, these three rows should become kills that take seconds
instead of three minutes.

Each case then got its test. The home testbench's requester model now
checks the ``txn`` of every Data, Grant, InvAck and PutAck against its
request with ``!==`` (M16). The agent testbench sends a duplicate Data to a
tracker that holds its data and waits for acknowledgements, and expects the
original data in the fill (M18), compares error records with ``!==``
(M27), stops after ten of its own errors and fails at a cycle limit (M19,
M22, M24). Rows M18 and M27 now name ``agent_unexpected``, the only test
that sends the messages they need. ``make mutants`` on all 30 rows: 28
killed, M06 proved equivalent, M11 waived.

Third to sixth draws
--------------------

The AMO unit (``cz_amo.sv``) and the I/O port (``cz_iop*.sv``) joined the
table once their own tests passed, with three rows each, drawn by the
plain-pattern script::

   dv/mutants/draw.sh part3 3 amo=amo_edges_random iop=iop_mixed

The AMO unit got two control rows and one data row, and the I/O port one
control row and two data rows, so the draw is half control. The AMO test
runs 20,000 random operations of every kind and size, with operands at the
edges of their ranges, against the testbench's own arithmetic. The I/O
port test mixes reads and writes of every burst type with narrow and
strobed beats, memory errors, stray responses and resets.

.. list-table::
   :header-rows: 1

   * - id
     - unit
     - line
     - class
     - old text
     - new text
     - test
     - result
   * - M31
     - iop
     - ``cz_iop_split.sv:189``
     - data
     - ``room_r <= 8'(head_room >> head.size) - 1'b1;``
     - ``room_r <= 8'(head_room >> head.size) - 1'b0;``
     - ``iop_mixed``
     - killed
   * - M32
     - iop
     - ``cz_iop_rd.sv:192``
     - control
     - ``if (!(alloc && alloc_idx == iop_idx_t'(i))) begin``
     - ``if (!(alloc && alloc_idx != iop_idx_t'(i))) begin``
     - ``iop_mixed``
     - killed
   * - M33
     - iop
     - ``cz_iop_rd.sv:166``
     - data
     - ``played_r <= (played_r | finish_mask) & ~release_mask;``
     - ``played_r <= played_r;``
     - ``iop_mixed``
     - killed
   * - M34
     - amo
     - ``cz_amo.sv:150``
     - control
     - ``s2_valid_r <= 1'b0;``
     - ``s2_valid_r <= 1'b1;``
     - ``amo_edges_random``
     - killed
   * - M35
     - amo
     - ``cz_amo.sv:160``
     - data
     - ``s2_result_r <= result_kind;``
     - ``s2_result_r <= s2_result_r;``
     - ``amo_edges_random``
     - killed
   * - M36
     - amo
     - ``cz_amo.sv:163``
     - control
     - ``s2_take_old_r <= take_old;``
     - ``s2_take_old_r <= s2_take_old_r;``
     - ``amo_edges_random``
     - killed, then removed (line gone)
   * - M37
     - amo
     - ``cz_amo.sv:78``
     - control
     - ``s1_valid_r <= 1'b0;``
     - ``s1_valid_r <= 1'b1;``
     - ``amo_edges_random``
     - killed

The table with these rows was committed before they were run. In their
first run (``dv/mutants/run.sh M31 M32 M33 M34 M35 M36``) all six were
killed within two seconds of simulation. The I/O port's testbench reported
read data that was never in memory (M31), an error response and unknown
data on a good read (M32) and a read beat for an ID with no read
outstanding (M33). The AMO testbench found thousands of wrong results (M34
to M36).

The AMO unit's stage 2 was later split into 32-bit halves to meet the clock
in a tile, and the line of M36 went with it, so M36 left the table. A
fourth draw (``dv/mutants/draw.sh part4 1 amo=amo_edges_random``) added
M37 in its place, committed before its run, and ``amo_edges_random``
killed it.

The error log was later changed to count every error of a cycle, and the
line of M07 went with it, so M07 left the table too. A fifth draw
(``dv/mutants/draw.sh part5 1 cfg_rx=csr_multi_k8``) added M38, a dropped
negation of the configuration receiver's reset, committed before its run,
and ``csr_multi_k8`` killed it.

A sixth draw (``dv/mutants/draw.sh part6 3 sock_link=sock_link_random
sock_agent=sock_agent_random_1 sock_snoop=sock_agent_snoops
home_proxy=sock_home_mix_bp``) added 12 rows over the multi-socket
bridge: its link layer, its proxy agent and snoop queue, and the proxy
mode of the home (``cz_home_proxy_*``). Like every row, these are
deliberate test bugs, committed before their first run.

=====  ==========  =================================  =======  ==============================  =============================
row    unit        line                               class    test                            first run
=====  ==========  =================================  =======  ==============================  =============================
M39    home_proxy  ``cz_home_proxy_link.sv:161``      control  ``sock_home_mix_bp``            killed
M40    home_proxy  ``cz_home_proxy_ctl.sv:178``       data     ``sock_home_link_down_dir4``    survived ``sock_home_mix_bp``
M41    sock_agent  ``cz_sock_agent_trk.sv:226``       data     ``sock_agent_random_1``         killed
M42    sock_snoop  ``cz_sock_snoop.sv:263``           control  ``sock_agent_snoops``           killed
M43    home_proxy  ``cz_home_proxy_action.sv:344``    data     ``sock_home_mix_bp``            survived, waived
M44    sock_snoop  ``cz_sock_snoop.sv:159``           control  ``sock_agent_snoops``           killed
M45    sock_agent  ``cz_sock_agent.sv:226``           control  ``sock_agent_random_1``         killed
M46    sock_link   ``cz_sock_link_ctrl.sv:249``       data     ``sock_link_restart_enabled``   survived ``sock_link_random``
M47    sock_agent  ``cz_sock_agent_tx.sv:235``        data     ``sock_agent_random_1``         killed
M48    sock_snoop  ``cz_sock_snoop.sv:175``           data     ``sock_agent_snoops``           killed
M49    sock_link   ``cz_sock_link_tx.sv:157``         control  ``sock_link_random``            killed
M50    sock_link   ``cz_sock_link_ctrl.sv:223``       control  ``sock_link_random``            killed
=====  ==========  =================================  =======  ==============================  =============================

Three rows survived the test the draw gave them. M40 inverts the flush
walk's check of the issue rules (a directory write to the same bank, the
same set one cycle ahead, a row being corrected), which only a link-down
flush reaches, and M46 sets the link's "LinkInit received" flag
in reset, which matters only when the link is enabled across a reset of
its end. Each was then run against the unit test aimed at its line,
``sock_home_link_down_dir4`` and ``sock_link_restart_enabled``, which
killed it, and that test is now its row's test. M43 clears the error bit
of the answer to a RemoteGrant that finds the requester's copy gone from
the entry. The far global home never sends such a grant, and no test
injects one, so M43 is waived, the second waiver of the table. A test
that injects this protocol error at the proxy home would remove the
waiver.

Seventh draw
------------

The bridge then gained the proxy home's remote ReadOnce, AMO, WriteLine
and WritePartial, the flush walk at one set a cycle, the link's recovery
rule, the proxy agent's hand-back of grants made after a link-down, a new
snoop queue and the NI's class R spill buffer at node K-1. We drew 12 rows
over the lines added or changed since the sixth draw's commit::

   dv/mutants/draw.sh --since 690a552 part7 2 home_proxy=sock_home_kinds_link_down \
       home=sock_home_kinds_link_down sock_link=sock_link_cut \
       sock_agent=sock_agent_down_and_reset sock_snoop=sock_agent_snoops ni=ni_sock_s1

Each unit got one control row and one data row. The new lines gave 67
candidates in the proxy home's own files, 22 more in the home slice's
files, 14 in the link layer, 33 in the proxy agent, 26 in the snoop queue
and 4 in the NI. The home unit takes every ``cz_home_*.sv`` file, so it
shares the proxy home's candidates, and both of its rows landed in
``cz_home_proxy_ctl.sv``. As always, the rows are deliberate test bugs,
and the table was committed before their first run. They were drawn on
the RTL of commit 0aed8a5. A later change to those lines makes the runner
report a row as moved or gone until the row names its line again.

=====  ==========  =================================  =======  ================================  ==================================
row    unit        line                               class    test                              first run
=====  ==========  =================================  =======  ================================  ==================================
M51    sock_snoop  ``cz_sock_snoop.sv:419``           data     ``sock_agent_hand_back_two``      survived ``sock_agent_snoops``
M52    home_proxy  ``cz_home_proxy_ctl.sv:187``       control  ``sock_home_kinds_link_down``     killed
M53    sock_agent  ``cz_sock_agent.sv:303``           control  ``sock_agent_down_and_reset``     killed
M54    sock_snoop  ``cz_sock_snoop.sv:465``           control  ``sock_agent_unexpected``         survived ``sock_agent_snoops``
M55    ni          ``cz_ni_rx.sv:210``                control  ``ni_sock_s1``                    killed
M56    sock_agent  ``cz_sock_agent_trk.sv:244``       data     ``sock_agent_down_and_reset``     killed
M57    home_proxy  ``cz_home_proxy_link.sv:144``      data     ``sock_home_kinds_link_down``     killed
M58    home        ``cz_home_proxy_ctl.sv:209``       control  ``sock_home_flush``               survived ``sock_home_kinds_link_down``
M59    sock_link   ``cz_sock_link_ctrl.sv:171``       data     ``sock_link_cut``                 killed
M60    home        ``cz_home_proxy_ctl.sv:214``       data     ``sock_home_flush``               survived ``sock_home_kinds_link_down``
M61    sock_link   ``cz_sock_link_tx.sv:212``         control  ``sock_link_cut``                 killed
M62    ni          ``cz_ni_rx.sv:236``                data     ``ni_sock_s1``                    killed
=====  ==========  =================================  =======  ================================  ==================================

Eight rows were killed in their first run and four survived.

M58 and M60 break the queue of sets that go round the flush walk again.
M58 counts a queued set as one less instead of one more, so the count
wraps, and M60 never advances the queue's read pointer, so only its first
entry is ever issued again. The random link-down test passed with both.
``sock_home_flush`` closes the link on a directory loaded over 16 sets and
kills both in a few seconds, M58 by the assertion that the queue and the
passes in flight fit the queue, and M60 because an agent still holds a
line after the close. It is now their test.

M54 keeps the answer engine of the snoop queue in its entry state when the
answer does not fit its snoop, so the engine stops for good. Only
``sock_agent_unexpected`` sends such an answer, and it kills the row, so
it is now the row's test.

M51 swaps the snoops that end a handed-back tracker's claim on its line.
With the fault a FwdReadOnce ends it and every other forward or owner
Recall leaves it. The unit's description says that every match but
FwdReadOnce ends the claim, but ``sock_agent_hand_back`` sends a single
snoop in each round, so the end of the claim was never seen. The new test
``sock_agent_hand_back_two`` sends two snoops for the handed-back line
in each of its eight rounds. After a FwdReadOnce the second one must still
be served from the tracker's data, and after any other it must get NoCopy,
so 10 of the 16 snoops are served from data. It passes on the RTL and
kills M51 in about two seconds.

With these tests all 12 rows are killed. ``make mutants`` then ran all 60
rows with two jobs in 1,061 s, on a machine that other work kept at a load
average of about 50 on eight cores. It gave 56 killed, M06 equivalent, M11
and M43 waived, and M23 timed out. Run alone, M23 was killed in 61 s. Its
test logs failed assertions until the home testbench's watchdog stops it,
so on a loaded machine it can come close to the 180 s limit.

Eighth draw
-----------

The proxy home then gained two features. It refuses a misaligned or
unknown AMO itself, through ``cz_amo_bad`` in the home package, which the
slice's action step calls too. And it recalls the copy that each of the
link's error completions gives: the tracker replays the request after its
Unblock, ``o_revoke_busy`` stays set until every such tracker retires, and
the close waits for it. Along with these, the second pass now records the
grant of a RemoteData that carries ``err``.

A draw with ``--since`` over those commits would also take the slice's own
call of the AMO check and the unread sum of the home's stub outputs, and
it would miss the check itself, which is in a package. So the lines were
listed in ``dv/mutants/part8.lines``, 5 of the AMO check with
``sock_home_amo_reject`` and 15 of the recall with
``sock_home_err_copies``, and drawn with::

   dv/mutants/draw.sh --lines dv/mutants/part8.lines part8 6 home=sock_home_err_copies

The list holds 13 control and 7 data lines. One of the data lines, the
``r_err`` of the refused AMO, has the same text in its file as M43 and is
skipped. The two lines that record the grant of RemoteData with ``err``
(the ``nolink`` test of the second pass and its copy of ``err``) are no
candidates, because no operator fits them, so they have no row. As
always, the rows are deliberate test bugs, and the table was committed
before their first run.

=====  ====  ==================================  =======  ==========================  ==========
row    unit  line                                class    test                        first run
=====  ====  ==================================  =======  ==========================  ==========
M63    home  ``cz_home_trk.sv:595``              control  ``sock_home_err_copies``    killed
M64    home  ``cz_home_proxy_action.sv:295``     control  ``sock_home_err_copies``    killed
M65    home  ``cz_home_trk.sv:1014``             control  ``sock_home_err_copies``    killed
M66    home  ``cz_home_proxy_action.sv:378``     data     ``sock_home_amo_reject``    killed
M67    home  ``cz_home_pkg.sv:309``              data     ``sock_home_amo_reject``    killed
M68    home  ``cz_home_proxy_action.sv:103``     data     ``sock_home_amo_reject``    killed
=====  ====  ==================================  =======  ==========================  ==========

``dv/mutants/run.sh M63 M64 M65 M66 M67 M68`` with two jobs killed all six
in 10 s, so no new test was needed. M63 and M65 turn ``PROXY && ...`` into
``PROXY || ...``, which is always true in the proxy home. With M63
``o_revoke_busy`` never clears and the close never ends, and with M65
every request replays after its Unblock, so its agent gets a second
answer. M64 swaps the replay's wait for the owner's line between GetS and
GetM. The RecallData of a GetM copy then comes to a tracker that does not
wait for it and is logged as unexpected, and the replay of a GetS waits
for a line that never comes. In these three
and in M66, which never answers the refused AMO, the test stops at the
testbench's watchdog. M67 refuses every word-aligned AMO, so the aligned
AMOADD after the two refused ones gets an error. M68 checks every
request but the AMOs, so the misaligned AMO crosses the link. Note that
M67 changes the home slice too, because both action steps call the
package's check, but its test sees only the proxy home.

Ninth draw
----------

The bridge then stopped showing UP in LINK_STATUS before the proxy home has
taken back every copy that an error completion gave. The proxy home's
control file keeps a settled register. It is set when no transaction that
the link marked is open, no tracker is being woken by the close, no first
pass in cycle 5 takes the link's error branch, and no request is in cycle 4
while the link is not up. While the link is up and the register is clear,
STATE reads TRAINING and the credit fields read zero. Together with the
recall of error-completion copies before it, the change moved ten rows to
new lines (M17, M20, M23, M28, M29, M40, M52, M58, M60 and M67). No row
lost its line.

The new lines were listed in ``dv/mutants/part9.lines`` and drawn with::

   dv/mutants/draw.sh --lines dv/mutants/part9.lines part9 2 \
       home_proxy=sock_home_kinds_link_down sock=sock_link_up_k2

The list holds the register's reset branch, its reset value and the two
lines of its next value, and in ``cz_sock.sv`` the line of ``status_up``
and the STATE field. We listed the reset branch because the STATE field is
the only other control line. The branch that gates the credit fields is no
candidate, because no operator fits ``if (status_up)``. Each unit got one
control row and one data row.

=====  ==========  =================================  =======  ==========================  ==========
row    unit        line                               class    test                        first run
=====  ==========  =================================  =======  ==========================  ==========
M69    sock        ``cz_sock.sv:300``                 data     ``sock_status_settle_k2``   killed
M70    home_proxy  ``cz_home_proxy_ctl.sv:291``       data     ``sock_err_copy_lock_k8``   killed
M71    sock        ``cz_sock.sv:304``                 control  ``sock_one_k2``             killed
M72    home_proxy  ``cz_home_proxy_ctl.sv:288``       control  ``sock_link_up_k2``         killed
=====  ==========  =================================  =======  ==========================  ==========

M69 turns ``status_up`` into ``link_up || home_settled``, so STATE reads UP
as soon as the link is up, which is what LINK_STATUS showed before the
register. M70 turns the first ``&&`` of the next value into ``||``, so the
register is clear only while a recall is open and one of the other three
conditions holds at the same time. Both change LINK_STATUS only in the
window that the register closes, and only a test that reads STATE in that
window can see them. Their rows name the two-socket tests written for that
window, and they were drawn inactive until those tests joined the build. Tried from
a copy of the table with a time limit of 600 s, M69 survived
``sock_error_copies_flushed_k2`` and ``sock_keep_link_down_k2``, and M70
survived ``sock_error_copies_flushed_k8``,
``sock_error_upgrade_flushed_k8`` and ``sock_keep_random_err_k2``.

Once the tests had joined, both rows were activated and ``run.sh M69 M70``
with two jobs killed both. M69 failed ``sock_status_settle_k2`` in 4 s
(STATE read UP while tile 0 still held its error-completion copy,
and a FILL_M with ``err`` came after that read), and M70 failed
``sock_err_copy_lock_k8`` in 50 s. The unchanged copy passed the two tests
in 3 and 34 s.

``dv/mutants/run.sh M71 M72`` with two jobs killed both in 59 s. With M71
the condition of the STATE field holds in every state, so STATE always
reads TRAINING, and ``sock_one_k2`` reads 2 where the disabled link must
read 0. M72 never sets the register, so neither socket reads UP within
5,000 cycles in ``sock_link_up_k2``. The ten moved rows ran against their
own tests as well. ``run.sh M17 M20 M23 M28 M29`` killed all five in 36 s,
and ``run.sh M40 M52 M58 M60 M67`` killed all five in 21 s. These runs
shared the machine with other work at a load average of 21 to 28 on eight
cores.

Tenth draw
----------

The home slice and the router were then reworked for the clock of tile
K-1 without a change at their ports: the tracker file picks its trackers
with prefix ORs and tests one-hot masks in its updates, applies the intake
and the issued replay last, and wakes the sleepers on the open F message a
cycle after the release. The directory pipeline compares the sets of
cycles 3 and 5 a cycle ahead, the line buffers take the start of a
response apart from its data beats, and an output VC of the router forms
its credit count before the switch allocator decides. The rework took the
line of M20 away (the F message's taken index is now a one-hot grant), so
M20 left the table, and it moved M14, M28, M29, M63 and M65 to new lines.

The new lines were listed in ``dv/mutants/part10.lines`` and drawn with::

   dv/mutants/draw.sh --lines dv/mutants/part10.lines part10 2 home rtr

The list holds 15 lines of the home and both changed lines of the
router's output port, each with a test that reaches it. It leaves out the
release of the open F message and the slice's wake on it, which only the
two-socket top-level tests reach in a slice, and the round-robin arbiter,
whose grant order no test tells apart from another order and whose proof
against a reference model checks every grant ("Carrizozo-DIR verification
plan", section Round-robin arbiter).

=====  ====  ==============================  =======  ==========================  ==========
row    unit  line                            class    test                        first run
=====  ====  ==============================  =======  ==========================  ==========
M73    home  ``cz_home_trk.sv:819``          data     ``home_random_hot``         killed
M74    home  ``cz_home_trk.sv:1157``         control  ``home_random_hot``         killed
M75    rtr   ``cz_rtr_output.sv:60``         data     ``rtr_rsp_random_stall``    killed
M76    rtr   ``cz_rtr_output.sv:68``         control  ``rtr_rsp_random_stall``    killed
=====  ====  ==============================  =======  ==========================  ==========

``dv/mutants/run.sh M14 M28 M29 M63 M65 M73 M74 M75 M76`` with two jobs
killed all nine, each within 12 s. The tracker file's lines moved once
more when its picks went into the common package, and ``run.sh M28 M29
M63 M65 M73 M74`` killed the six rows of that file again at their new
lines. M73 wakes a new request that sleeps
behind its line whenever any tracker retires, and M74 moves every ready
tracker into the pipeline when one replay issues. M75 takes an arriving
credit away instead of adding it, and M76 never changes a credit count.

