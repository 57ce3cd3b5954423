Design review
=============

This table keeps the failing cases that were found by working concrete
scenarios through the design before the RTL was written. Each case is a
fault that could be shown with a failing sequence. A second pass over the
design later added the cases R1 to R6. The table gives each case, how
severe it was, what was changed (or why nothing was), and the test or run
that covers it. A test
named here is in a ``tests.list`` under ``dv/`` and runs in ``make test``
unless the row says otherwise.

Where the covering test does not exist yet, or fails, the row says so.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A coarse line gets a delayed Upgrade from a tile that was invalidated
       meanwhile and whose group bit was set again by later readers. A
       dataless Grant then leaves the tile hanging or in M without data.
     - high
     - A dataless Grant is sent only when a pointer names the requester. A
       coarse entry handles an Upgrade as GetM, and the agent accepts Grant
       or Data for any Upgrade.
     - ``top_dr1_k3`` (the exact sequence, with A's Upgrade held at the L2
       port until the entry is coarse again), ``top_coarse_k3`` and the
       home unit tests ``home_races`` and ``home_random_coarse``, and
       ``make model``, whose message model has one pointer and coarse
       groups of two.
   * - 2
     - The requester sends Unblock while the L2 still holds the fill back.
       Home starts the next GetM, whose Inv reaches the L2 before the fill,
       and the fill then installs a stale copy.
     - high
     - Unblock leaves only after the L2 accepts the fill's last beat. A
       probe presented after a fill handshake sees the fill (Coherence
       protocol and the interface specification).
     - ``top_dr2_k2`` (fill backpressure while GetM, FwdGetM and a victim
       Recall hit the line).
   * - 3
     - With full sets and 31 busy trackers, every released tracker is taken
       by a request that sleeps behind a victim that can never start, and
       the request network backs up.
     - high
     - Home takes a request only while two trackers are free, and a waiting
       victim has first claim on every released tracker.
     - ``home_trackers``, ``home_random_small``, ``home_random_hot``,
       ``top_hot_k8``, ``top_victims_bp_k2`` and ``top_victims_bp_k3``
       (full sets of a 64-set directory under random traffic), and the home
       pipeline model in ``make model``.
   * - 4
     - A younger request passes its busy check one cycle before an older
       request picks the younger one's line as its victim.
     - high
     - The busy check sees every older request's effects, including a
       victim chosen while the younger one was in the pipeline, and the
       younger request sleeps behind the victim's tracker.
     - ``home_victim_b2b`` and ``home_victim_same_cycle``, and the home
       pipeline model in ``make model`` (the case is one of its
       counterexamples in "Coherence protocol").
   * - 5
     - Reset leaves the reach table empty, so an L2 request in the first
       cycle is dropped as unreachable. A firmware wave does the same to
       live traffic.
     - high
     - The table resets to the fault-free answer. Injection is held (never
       dropped) until the first commit and during a wave. Messages are
       dropped only against a settled table.
     - ``top_first_cycle_k2``, ``mesh2_hold``, ``ft_none_k7`` and
       ``ft_none_k8`` (traffic from reset, then a wave), and
       ``top_die56_reset_k8`` (reset in traffic on the 56-tile bin, then the
       map and a wave, with requests waiting when injection opens).
   * - 6
     - A dead router drives valid and credit at 1, so its neighbour takes
       junk flits and false credits. A stuck readback or summary bit of a
       dead tile corrupts register reads.
     - high
     - Every receiver masks valid, credit and reach inputs with its own
       link-good bit. The readback and summary reductions sit outside the
       tiles and are gated with the register block's alive mask.
     - ``rtr_req_deadlink``, ``rtr_rsp_deadlink``, ``ft_paper_k7`` (random
       values and X on every failed link and the dead node),
       ``csr_commit_k7`` and ``csr_errors_k7`` (a dead tile driving junk
       on its readback and summary bits), and at the top level
       ``top_die56_errors_k8`` and ``top_die56_k8`` (three dead routers
       driving junk on every output). The register block also gates
       ERR_PENDING and the interrupt with IRQ_ENABLE, so junk from a dead
       tile cannot raise ``o_irq`` while the enable is zero, which
       ``top_die56_k8`` checks.
   * - 7
     - A clean eviction (PutE) waits at home for a memory write
       acknowledgement that never comes, so a tracker leaks per eviction.
     - medium
     - PutE retires at once with the entry written invalid. Only PutM waits
       for MemWriteAck.
     - ``top_txn_k2`` (PutE then GetS to the line, and the idle check at
       the end of every top-level test).
   * - 8
     - Single-flit packets that need VC allocation, one Y channel per
       direction and fixed tie-breaks cap the response network below the
       throughput target.
     - high
     - Single-flit packets skip VC allocation. Every arbiter and tie
       rotates, and the fault-tolerant ranking yields to the other usable
       port when the preferred one has no free VC or credit.
     - ``mesh8_latency`` (3 and 2 cycles per hop) and ``mesh8_throughput``
       (0.335 flits per node per cycle). Local heads are also held off
       the last credit of a mesh output, so that injection cannot choke
       through traffic, and a held head keeps its count of bids until it
       wins, so a head next to a hot spot is not shut out
       (``rtr_req_entry``, ``rtr_rsp_entry``).
   * - 9
     - Cycle 4 of the directory pipeline chained way select, next state,
       SECDED encode and row merge, about 3.2 ns against 2.5 ns.
     - high
     - Raw tag compare and per-way counts move to cycle 3 beside the
       syndromes, cycle 4 selects and computes the next state, and cycle 5
       encodes and builds the header.
     - ``home_latency`` (at most 5 cycles inside home) and
       ``make syn-unit UNIT=cz_home`` (met at 2.5 ns), and ``make synth``,
       in which every kind of tile meets 2.5 ns.
   * - 10
     - One read and one whole-row write per request make a single-port
       array take a request only every other cycle.
     - medium
     - Two banks by the low set bit, so a write and a read of the other
       bank proceed together. The sustained rate is stated in "Home slice
       and directory".
     - ``home_rate`` (1.00 per cycle across banks, 0.51 in one bank).
   * - 11
     - The router flop estimate summed exactly to the budget and left out
       per-slot route state.
     - medium
     - The route is kept in reserved header bits of the buffered head, and
       the pointers are binary.
     - ``make syn-routers`` (both routers of a tile against 14,000 flops).
   * - 12
     - A line buffer needs a byte mask or AMO operand beside its 512 data
       bits, which breaks the flop threshold for RAMs.
     - medium
     - 512 data bits per buffer in flops and a separate 64-bit side field.
     - ``top_mix_bp_k2`` and ``top_mix_bp_k3`` (partial DMA writes and AMOs
       among L2 traffic on a few lines, so line buffers fill up),
       ``top_dma_cases_k3`` (partial writes merged with dirty data) and
       ``top_amo_contention_k8`` (64 tiles on one line). None of them can
       see from the ports that all eight buffers were busy at once, so the
       home unit test ``home_dma_amo_buffers`` runs a partial DMA write and
       AMOs with all eight line buffers bound.
   * - R1
     - A dead tile drives flits and credits between reset and the
       fault-map write, because the reset map marks every link good.
     - high
     - Every link-good bit resets to 0, so all links are masked until the
       first COMMIT opens the good ones. The fabric needs that one write
       after reset.
     - ``csr_commit_k8``, ``csr_commit_k7`` (no link opens before COMMIT),
       ``rtr_*_deadlink``, ``ft_paper_k7`` and ``top_die56_reset_k8`` (dead
       routers drive junk through two resets in traffic).
   * - R2
     - A recall of a coarse entry reaches a tile whose old writeback
       buffer still holds the line, and its stale data overwrites a newer
       write.
     - high
     - Recall carries an owner bit, set only when the directory names the
       tile as owner. Without it the agent invalidates its L2 copy and
       answers RecallAck, never with writeback-buffer data.
     - ``agent_recall_stale_wb``, ``top_amo_stale_wb_k3`` (the AMO recall
       of the original case at the top level) and the message model in
       ``make model`` (the case is its counterexample ``agent_recall_stale_wb`` in
       "Coherence protocol"). ``top_put_cross_recall_k3``
       recalls a line whose stale pointer names a tile that has just sent
       a PutE.
   * - R3
     - Sleeping data-carrying requests take every line buffer while the
       requests they sleep behind wait for a buffer, and home deadlocks.
     - high
     - A data-carrying request is taken from the network only after it has
       bound its buffer, and one buffer is reserved for CopyBacks and
       victim recalls.
     - ``home_buffers``. The pipeline model could not reach the four
       trackers this case needs within five minutes (see "Coherence
       protocol").
   * - R4
     - One fault in column 0 cuts the I/O port off from a memory bridge,
       and a DMA read's data could never arrive.
     - medium
     - ReadOnce memory data returns to home, which sends it to the I/O
       port, because the fault map only guarantees paths between live
       tiles.
     - ``top_dma_column0_k8`` (router 8 dead, DMA reads of lines on the
       bridges of tiles 16 and 48).
   * - R5
     - A double-bit directory error makes home miss, so a second owner is
       granted stale memory data while the first still holds M.
     - high
     - The way is rewritten as retired, and until reset every request that
       misses in a set holding a retired way gets an error completion.
     - ``home_dbe``.
   * - R6
     - A stuck RAM bit makes a corrected request replay forever.
     - medium
     - The replay uses the corrected row held in a register, not a new RAM
       read.
     - ``home_ecc`` (single error and stuck bit), ``home_held_row_replay``,
       and the home pipeline model in ``make model`` (the case is one of
       its counterexamples in "Coherence protocol").

Multi-socket bridge
-------------------

The multi-socket bridge was worked through in the same way before its
specification was written, with concrete sequences across both sockets,
and cases 13 to 17 below are what that found. Case 18 came up after the
bridge was built. Each row names the ``make model`` configurations that
cover it, where any do, and the two-socket tests (``dv/sock``). The bridge
is built with two misses of its figures, and a test marked as failing is
listed in ``dv/known_issues.list`` with what it shows.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 13
     - At K = 8, tile 7 of socket B holds X in S through pointer 7, and the
       proxy agent of B, which also sits at node 7, sends a GetM for socket
       A. The home takes pointer 7 for the requester, sends it no Inv and
       counts no acknowledgement, so tile 7 keeps reading the old value.
       A late Put from the proxy agent also passes the owner check while
       tile 7 owns the line.
     - high
     - A home tells the proxy agent (unit ``UNIT_SOCK_AGENT``) from tile K-1's
       own agent by the unit field. A request from the proxy agent matches
       only the remote-socket bit and a pointer matches only an agent's
       request, in the owner check of a Put or Downgrade, the Upgrade test,
       the Inv sequence and the acknowledgement count. The other socket counts
       as one acknowledgement.
     - No model run covers this collision, because the two-socket message
       model (``model/sock.m``) gives the bridge a node of its own with no
       cache. The tests ``sock_tile_k1_k2`` and
       ``sock_tile_k1_k3`` (both pass) have tile K-1's L2 share, own
       and upgrade a line that the other socket requests, including a PutM
       crossing with tile K-1 as the new owner. The home's side is covered
       by the unit test ``home_sock_tile_k1``, which runs those cases
       against modelled agents, with the other socket beside tile K-1's
       own agent at node K-1.
   * - 14
     - The proxy home of A evicts X (in M) with RemotePutM, and at once a
       tile of A sends GetM for X, which goes remote. The one-flit GetM
       overtakes the PutM in B and is served, so A owns X again. The stale
       PutM then arrives, passes the owner check, writes old data to
       memory and invalidates the entry while A holds M.
     - high
     - While a RemotePutE, RemotePutM or Downgrade waits for its RemoteAck,
       the proxy home holds every request for the line that would go
       remote. Snoops are still served from the give-up's line buffer.
     - The two-socket message model checks the hold in every
       configuration, since its channels deliver in any order, and meets
       proxy home victims in ``sock_line2``, the one with line 1 in use.
       The proxy home pipeline model checks it cycle by cycle in
       ``sock_pipe_puts``, ``sock_pipe_upgrades`` and ``sock_pipe_snoops``,
       where owned victims and Downgrades occur, and the variant without
       the hold fails. The test
       ``sock_victim_overtake_k2`` (passes) sends a remote GetM
       right after a proxy victim, and an Upgrade right after a Downgrade,
       with the home socket's request network loaded so that the request
       can overtake (the ports give no way to hold it).
   * - 15
     - Remote Data waits at the proxy home for the second pass, but
       trackers hold no data, and the 8 line buffers can all be bound to
       give-ups whose acknowledgements sit behind that Data in the RSP
       buffer, which deadlocks. With line buffers kept for reads, only 8
       reads are in flight, about 0.27 flits a cycle against the 0.9 that
       the RSP target needs.
     - high
     - Each remote request binds the fill line of its own proxy home
       tracker when its REQ is sent, so RSP always sinks. The counts follow
       from Little's law at 0.18 lines a cycle: 56 proxy home trackers (52
       for requests, each with its fill line, and 4 for snoops) and 48
       proxy agent trackers ("Multi-socket bridge microarchitecture",
       Sizing). The last free line buffer is kept for snoops, so a give-up
       never holds the buffer a snoop needs.
     - The proxy home pipeline model (``sock_pipe_puts``,
       ``sock_pipe_upgrades`` and ``sock_pipe_snoops``) checks the buffer
       tiers and buffer conservation with a fill line per tracker, and the
       two-socket message model checks deadlock in all seven of its
       configurations (``sock_line1``, ``sock_line1_home2``,
       ``sock_line1_reset``, ``sock_line2``, ``sock_amo``,
       ``sock_amo_reset`` and ``sock_line1_drop``). No model checks the
       throughput. The test ``sock_stream_read_k8`` (fails: 81% busy, and
       remote PutEs of the flush after the stream wait past its limit)
       streams remote reads from
       every tile of one socket and checks that RSP is at least 90% busy,
       and ``sock_giveup_buffers_k2`` (passes) binds the seven
       proxy line buffers that give-ups may take while remote reads return
       and a snoop needs the last.
   * - 16
     - Both sockets stream remote reads. The proxy home is full, so
       requests for it fill the ejection VCs of node K-1 and the request
       router's local input VCs, and the proxy agent's requests into that
       socket wait behind them in the network interface. Each proxy home
       then waits on the other socket's proxy agent.
     - high
     - The proxy agent injects from its own queue at the network interface
       on VC 1 of the request router's local input, which nothing else at
       node K-1 uses. With two sockets the slice of node K-1 is no home,
       and a remap entry that names it is logged as ERR_CONFIG and keeps
       the link down.
     - No model run covers it, because the models have no finite network
       buffers. The per-class deadlock argument across both sockets is in
       "Coherence protocol". In the test ``sock_both_stream_k3``
       (passes) both sockets stream remote reads and writes while
       tile K-1's own L2 misses on remote lines, with a watchdog on
       progress.
   * - 17
     - Socket A resets while a home slice of B holds X busy for A's GetM.
       No RemoteUnblock will come, so X stays busy forever. Freeing the
       tracker alone would still leave the entry naming A as owner, and a
       FwdGetS to A has no answer without data, so the requester and the
       slice wait forever.
     - high
     - On link-down the proxy agent sends Unblock for each request tracker
       once its responses are in. Forwards and owner Recalls get a new
       answer, NoCopy, on which the home reads memory where data was
       needed and logs the line as ERR_LINE_LOST. A shared entry keeps the
       other socket as a stale sharer. A request from a restarted socket
       that finds itself named as owner is logged and served from memory. A
       restarted proxy home answers NoCopy for lines it holds nothing of,
       the surviving proxy home flushes its copies of remote lines, and the
       link trains again only after both have closed. A reset of the
       line's home socket, or a link disable while both sockets run, is
       coherent only under the firmware rules for two sockets (remote lines
       are used only while the link is UP). The test
       ``sock_home_reset_stale_copy`` breaks those rules and is a known
       issue. A proxy agent tracker closed at the link-down with a grant it
       never sent hands the line back with PutE or PutM.
     - The two-socket message model covers the reset of the socket that
       holds copies in ``sock_line1_reset`` and ``sock_amo_reset``, where
       socket 1 resets and restarts, and the close and flush of socket 1's
       proxy home in ``sock_line1_drop``, where the link drops with both
       sockets running. No model covers the hand-back or a reset of the
       home socket. The tests ``sock_reset_k2`` and
       ``sock_reset_k3`` (both pass) reset one socket in mid-traffic,
       check the other socket's loads and read its error log, and send
       traffic across the link again once it is back up.
   * - 18
     - Sixteen tiles of socket A send GetM for one remote line X, as for a
       lock. The first goes over the link, and the other fifteen sleep
       behind it at the proxy home when socket B resets. The close gives
       the sleepers their error completions one after another and can end
       between two of them, so the next gets its FILL_M with ``err`` while
       the link is DOWN or TRAINING. LINK_STATUS then reads UP before that
       copy is taken back, the tile stores to it, and the store is dropped
       with the answer to the take-back, with nothing counted or logged.
       A GetM that sleeps behind a GetS whose fill the L2 holds for 800
       cycles loses its store in the same way, because the GetS outlasts
       the flush walk.
     - high
     - LINK_STATUS.STATE reads UP only while the link is up and the proxy
       home is settled, with no error completion of the link open or being
       decided, and TRAINING before that. The credit fields read zero
       until then. The link itself still comes up on the LinkInit
       exchange, and remote requests and snoops are served from then on.
       No error completion starts while the link is up, so the wait is
       bounded by those already open.
     - The two-socket tests ``sock_err_copy_lock_k8`` and
       ``sock_err_copy_held_fill_k8`` run the two sequences. Every tile
       stores to each copy it holds after STATE reads UP, and a later
       reader checks those stores. ``sock_status_settle_k2`` checks that
       STATE reads TRAINING while an error fill is held and UP only after
       its take-back. All three pass, and all three fail on the RTL
       before the fix, as does ``sock_err_copy_held_fill_k2``. Every read
       of LINK_STATUS in the two-socket tests checks the rule as well. The
       settled tests of the proxy home testbench
       (``sock_home_settled_open``, ``_pipe``, ``_pipe_bp``,
       ``_sleeper``, ``_hold``, ``_kinds``, ``_random`` and ``_big``, all
       passing) check ``o_settled`` against the same rule, and the
       two-socket message model checks that no error fill is held or on
       its way while STATE reads UP.
