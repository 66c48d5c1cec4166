Design review
=============

The architecture was reviewed before design work by working concrete cases through it:
requests that meet on the same state, full queues, errors and resets in mid-operation,
and the budgets recomputed. Rows 1 to 13 are the faults found in the plan. Rows S1 to S6
come from a second review of the fixed plan, rows R1 to R5 from the review of its
revision on storage, widths and clock, rows R6 to R9 from the review of its revision
on small build widths, clock gates and the drain bound, and rows V1 to V10 from the review
of the fold into full speculative buffers, the page move that a lock cuts and the lock's
record. Each row gives the fix as it is built and the
tests and runs that check it. Where a fix is built only in part, or a check that it needs
is missing or fails, the row says so, and the known issues list carries the item.

A ``top_`` case runs in the top-level testbench under ``make test-top-small`` and
``make test-top-large``, and ``make test`` runs every case through ``make top-small`` and
``make top-large``. Its state is given for each build. Top-level verification describes
the stimulus and checks of every case. Unit testbench cases are named by their make
target, and every one of those targets is part of ``make test``. ``make model`` runs the
two Murphi models of Protocol models and is not part of ``make test``. The ``fv_`` names
are the proofs listed at the end, which ``make formal`` runs. A state is the result of the
last run of its target at seed 1, and every failing case is in the known issues list.

.. list-table::
   :header-rows: 1
   :widths: 5 27 7 24 37

   * - Row
     - Failing case
     - Severity
     - Fix
     - Tests and state
   * - 1
     - An older UPD chain waits at level 1 while a newer VERI chain under the same level-2
       node overtakes it and takes the earlier buffer slot, so an unchecked node can be
       cached and the buffers deadlock
     - high
     - Every level takes messages, allocates entries, issues fetches and emits in chain
       order
     - - ``top_upd_then_veri_same_node`` passes on both builds. It pushes the level-1 node
         out of its set under the set index that Top-level verification assumes, which the
         specification leaves free
       - ``test-tree`` cases ``row1_upd_then_veri`` and ``emit_order_two_writes`` pass
       - The ``ime_chain`` model passes under ``make model``
   * - 2
     - A chain whose fetched node checks early passes before its upper entries and the
       root exist, so those entries never pop and the root misses the write
     - high
     - An end record from the level where the chain ends, needed for a pass
     - - ``top_upd_miss_only_l1`` passes on both builds
       - ``test-tree`` case ``row2_upd_misses_level1_only`` passes. Case
         ``end_record_write_hit`` passes in the small configurations and is skipped in
         the formal and large ones, where no level-2 set can overflow
       - ``fv_pop_in_order`` passes in ``make formal`` (bounded) for the buffer's order, and
         ``fv_write_reaches_root`` for ``ime_root`` alone. No proof joins the levels to the
         root
   * - 3
     - A merge decided while a hash waits in the AES arbiter uses a message copy without
       the merged entry, and the root loses a write that already has its B
     - high
     - ime_tree_lvl owns merging, one hash job per node, rehash of the newest version
     - - ``top_merge_one_block_aes_loaded`` passes on both builds. It compares the root
         after the idle commit that follows the traffic, not after a drain
       - ``test-tree`` cases ``row3_one_node_loaded`` and ``two_updates_merge`` pass
       - The ``ime_level_pipe`` model passes under ``make model``
   * - 4
     - Two persists of one counter block on different IDs land out of order and a refetch
       fails. A line write after a read of that line overwrites it before the read returns
     - medium
     - Same-address metadata writes keep their order, and a metadata write waits for an
       earlier read of its address. In the host slave's hazard table a line write waits
       for every earlier read of the line
     - - ``top_persist_reorder_n1`` and ``top_read_then_write_slow_read`` pass on both
         builds
       - ``test-ctr-cache`` case
         ``stop_loss_n1_two_writes_one_page_reordering_memory`` passes
       - ``test-mem-mst`` cases ``meta_same_address_order`` and ``meta_read_then_write``
         pass
   * - 5
     - Credits held until the root cap random writes near 0.058 lines a cycle
     - high
     - A credit returns when its chain ends, at the root or at a merge
     - - ``top_perf_random_write`` misses 0.07 lines a cycle on the large build
         (``make top-large``), and its rate is a known miss there (``write_rate``). The
         credits are returned as the fix says, and the counter-miss path holds the figure
         (Architecture, Where random-write time goes). The small build has no limit and
         passes
   * - 6
     - A write waiting for its page's re-encryption holds the line lock that
       re-encryption needs
     - high
     - Re-encryption takes the line lock ahead of requests waiting for the page's
       increment
     - - ``top_overflow_with_traffic`` passes on both builds
       - ``top_overflow_partial_write`` passes on both builds
       - ``test-ctr-cache`` cases ``overflow_hand_off`` and ``overflow_commit`` pass
       - ``test-reenc`` passes on both builds, with lines held by earlier requests and
         released late
   * - 7
     - The drain waits for W beats that may never come, for many re-encryptions, and for
       a top buffer that appends one version a chain, and exceeds 4,096 cycles
     - high
     - Lines not yet incremented get SLVERR, reads are not waited for, one re-encryption
       at a time, speculative updates merge. The host slave answers SLVERR for lines that
       wait for W data or a line hazard, and the counter cache refuses lines that wait for
       a credit, a counter fill or an overflow
     - - ``top_drain_worst`` and ``top_drain_worst_reenc`` pass on both builds. They let
         ``pf_warn_ni`` fall once a quarter, a half, three quarters and all of the update
         credits' worth of lines are in memory. The longest drain in any case is 3,892
         cycles, in ``top_drain_l1_miss_worst`` on the large build, and the next is 3,703
         cycles in ``top_shutdown_pf`` (``make top-large``)
       - ``top_drain_l1_miss_worst`` passes on both builds at seeds 1 to 3. When
         ``pf_warn_ni`` falls, every miss credit is held by a write whose line is in memory
         and whose level-1 read memory has not answered yet (16 of 16 large, 4 of 4 small).
         At seed 1 its drains take 3,892 cycles on the large build and 1,064 on the small
         one (``make top-large`` and ``make top-small``). Seeds 2 and 3 gave 3,226 and 3,043
         cycles large and 1,441 and 1,449 small on the sources before the storage rework of
         the units, and have not been run since
       - ``top_drain_worst_large`` (large build only) passes at seeds 1 to 3. When
         ``pf_warn_ni`` falls, a re-encryption is running and every miss credit is held by
         a write whose level-1 read memory has not answered yet (16 of 16), but only 23
         lines are in memory against 64 update credits, so the drain does not run with
         every credit in use (Known issues). Its drains take 3,162, 3,134 and 3,261 cycles
         (``make test-top-large`` with ``TB_TOP_SEED`` 1 to 3)
       - ``top_drain_refused_lines`` passes on both builds, with a longest drain of 1,563
         cycles (large) and 1,546 (small), measured by ``make test-top-large`` and
         ``make test-top-small``
       - ``test-ctr-cache`` cases ``drain_refuses_credit_waiters``,
         ``drain_refuses_fill_waiters`` and ``drain_refuses_overflow_waiters`` pass
       - ``fv_drain_bound`` passes in ``make formal`` for the share of ``ime_mode`` only
       - The bound counts one re-encryption while it wins one AES grant in four, which
         the class arbiter does not guarantee (Known issues)
   * - 8
     - A drain during format commits a valid record over an unformatted region. A drain
       while locked waits for chains that cannot pass. A drain after lowering N commits
       the small N too early
     - high
     - A drain during format or recovery stops the sweep, waits for outstanding writes
       and commits nothing. While locked it waits for outstanding writes, and it lets the
       live chains end and commits CLOSED only when no counter-block or node check has
       failed. A lower N is committed after every block dirty under the old N is written
       back
     - - ``top_pf_during_format``, ``top_pf_during_recovery`` and ``top_pf_after_lower_n``
         pass on both builds, each followed by a boot
       - ``top_pf_while_locked`` (a data-tag lock, CLOSED record) and
         ``top_stress_tamper_node`` (a node fault, no record) pass on both builds. Neither
         boots after the drain
       - ``test-recover`` cases ``halt_format`` and ``halt_recover`` pass
       - ``test-ctr-cache`` case ``stop_loss_lowered_sweep_and_flush`` passes
   * - 9
     - After the first write the record is stale, so any reset, even one that clears a
       lock, gives a root mismatch and a permanent lock
     - high
     - Idle commit of a CLOSED record when nothing is live, and FORMAT as a command in
       STOPPED or while locked. With the OPEN record of row S1 a reset in mid-traffic
       locks on that record at the next boot, and FORMAT is the way back
     - - ``top_root_idle_commit`` passes on both builds
       - ``top_reset_quiet_then_boot`` and ``top_reset_midtraffic_then_format`` pass on
         both builds
       - ``test-root`` case ``idle_commit`` passes
   * - 10
     - A format resets counters under the same data key, so IVs repeat across formats
     - high
     - A format generation in the top 16 major bits, and a FORMATTING record first
     - - ``top_format_twice_iv_unique`` passes on both builds
       - ``test-recover`` case ``format`` passes
       - ``test-root`` case ``requested_commits_and_format_generation`` passes
   * - 11
     - With the AES pipelines saturated, pads are still queued when data lands and the
       16-cycle read budget fails
     - high
     - Issue the data read at the pad grant, read products first on the small multiplier.
       A pad job can still wait behind CMAC passes and older jobs after the grant, so the
       interface specification derives the memory latency under which the pads are in
       time
     - - ``top_read_latency_loaded`` and ``top_read_latency_loaded_16mib`` check every line
         at that premise on both builds. With memory answering 16 to 26 cycles after the
         AR they failed on the small build (35 and 55 cycles)
       - ``top_read_latency_saturated`` passes on both builds, with a worst case of
         13 cycles on the large build (``make test-top-large``) and 16 on the small
         build (``make test-top-small``) against 16. ``top_read_latency`` gives the same
         figures without saturation, so the small build meets the budget with no margin
       - No case makes two lines finish one cycle apart on the small build's multiplier,
         which can delay the second by up to four more cycles (Known issues)
   * - 12
     - Buffers, MSHR data, small caches and write data in flops leave the small build at
       190k to 200k cells
     - medium
     - Two Karatsuba levels in the multiplier, and the node stores, counter cache, host
       write data, write pads and read plaintext in RAMs. The node data of the speculative
       buffers, the chain queues and the hash jobs of each tree level are still flops, so
       the fix is built in part
     - - ``make synth-small`` gives 1,209,809 standard cells against the target of under
         200,000, which is missed. The seven tree levels take about 635,000 of them,
         ``ime_mem_mst`` about 123,000 and ``ime_aes`` about 106,000 (Synthesis, Whole
         builds)
       - ``make synth-block BLOCK=ime_line_dp CFG=small`` gives 22,439 cells, down from
         61,755, after the write pads and the read plaintext moved into RAMs
   * - 13
     - A 16 MiB benchmark window is the most favourable size for the write target
     - low
     - Largest window whose nodes fit every level's cache, with 16 MiB and uniform
       512 GiB reported beside it
     - - ``top_perf_random_write`` measures the target over that window, 64 MiB on the
         large build and 8 MiB on the small one, with its state as in row 5
       - ``top_perf_random_write_16mib`` and ``top_perf_random_write_uniform`` report the
         other two figures with no limit and pass on both builds
   * - S1
     - After an unwarned reset, a restored old memory image is accepted and IVs repeat
     - high
     - An OPEN record before the first increment after any commit. Boot of an OPEN record
       locks
     - - ``top_unwarned_reset_restore_locks`` passes on both builds
       - ``test-root`` case ``open_record_before_first_increment`` passes
       - ``test-ctr-cache`` case ``writes_wait_for_open_record`` passes
   * - S2
     - Merging ends a chain before the node it fetched is checked, so a tampered node can
       reach a cache
     - high
     - A merged chain that fetched the merge-level node continues as VERI with child
       fetched set
     - - ``top_merge_fetched_node_checked`` and ``top_merge_fetched_node_tampered``
         pass on both builds
       - ``test-tree`` cases ``case2_merged_fetcher``, ``case2_tampered`` and
         ``case2_replay`` pass
   * - S3
     - Chains 5, 6 and 7 update uncached A, B and A. The merged entry A(7) sits ahead of
       B(6), and B is stranded when 6 passes
     - high
     - On each release, pop every head entry whose seq is older than or equal to the
       released one
     - - ``top_merge_aba_release`` passes on both builds
       - ``test-tree`` cases ``case3_aba`` and ``pop_bab`` pass
       - ``fv_pop_in_order`` passes in ``make formal``, bounded at 20 cycles
   * - S4
     - 64 chains missing level 1 under different level-7 nodes hold 8 buffer entries about
       695 cycles each, and the drain exceeds 4,096 cycles
     - high
     - Separate miss credits (16 large, 4 small) for chains whose level-1 node is not on
       chip
     - - ``top_drain_l1_miss_worst`` passes on both builds at seed 1, and passed at seeds 2
         and 3 before the storage rework of the units, with every miss credit held by a chain that has not passed level 1 when ``pf_warn_ni`` falls, and
         never more writes fetching their level-1 node at once than there are miss credits.
         Its drain at seed 1 is 3,892 cycles on the large build and 1,064 on the small one
         (``make test-top-large`` and ``make test-top-small``), within 4,096 but closer to
         it than any other worst-case drain case
       - ``top_drain_worst`` passes on both builds with as many writes that miss the tree
         below the top as there are counter MSHRs, which equals the miss credits
       - ``test-ctr-cache`` case ``credits_exhausted`` passes
   * - S5
     - One failed read locks the region with an OPEN record, so it is unrecoverable after
       reset
     - medium
     - On lock, finish live chains and commit CLOSED unless a metadata check failed
     - - ``top_lock_node_fault_stays_open`` passes on both builds
       - ``top_lock_transient_tag_recovers`` passes on both builds
   * - S6
     - In-order release delays counter fills at random write rates near 0.02 lines a
       cycle
     - medium
     - Early counter fill for a VERI chain ending at a trusted cached node, buffer pops
       still in order
     - - ``top_early_counter_fill`` passes on both builds
       - ``test-tree`` cases ``early_release`` and ``early_two_reads`` pass
       - ``test-ctr-cache`` case ``releases_early_and_in_order`` passes

   * - R1
     - Two speculative chains reach one node a cycle apart. The first makes a new version by
       copying a row over three cycles, and the second merges its entry into that row
       before the copy lands, so the copy erases it and the root misses a write
     - high
     - Every store operation of a tree level is one central operation, and the next starts
       only after the last has written. A new version is a copy of the sealed row, written
       a cycle after its read with the new entry in place
     - - ``test-tree`` and ``test-tree-large`` case ``rows_consecutive_updates`` passes on
         the formal, small and large configurations, with updates merged into a row right
         behind its copy on each
       - ``make model`` passes with ``ime_level_pipe``, which models the copy in flight and
         folds a later update into it (``COPY_FOLDS``). Without that rule the copy
         overwrites the update, which ``make model-variants`` shows
   * - R2
     - An UPD finds the newest version of its node in a row still being filled by a fetch.
       A copy of that row carries stale entries, or a fill beat overwrites the merged entry
     - high
     - A filling row carries a mask of the entries that updates have written since its
       fetch. An update merges into the filling row, the fill writes only the entries
       outside the mask, and the check hash and the child's expected entry are taken over
       the node as it arrived. No copy, check or release starts in the cycle a node arrives
     - - ``test-tree`` cases ``rows_update_while_filling``, ``pipe_fill_merge`` and
         ``two_updates_merge`` pass on every configuration
       - The four-beat fetch of the small build is not built, so no case has an update
         landing between its beats
       - ``make model`` passes with ``ime_level_pipe``, whose fetches fill their rows beat by
         beat under the mask with the check taken over the beats. Without the mask or with
         the check taken over the row it fails (``FILL_MASK``, ``CHECK_ON_BEATS`` in ``make
         model-variants``), and no copy ever reads a filling row
   * - R3
     - A popped node whose set is full goes to memory behind data writes. Its row is given
       to the next fetch, whose beats fill it before the write-back's W beats are read, so
       memory gets the wrong node
     - high
     - The write-back data is copied into the level's write-back register when the node is
       released, so a row is free again before its write-back leaves. The write-pending mark
       and spare rows of the plan are not needed while that register holds the data
     - - ``test-tree`` cases ``rows_writeback_backpressure`` and
         ``release_writeback_same_node`` pass on every configuration
   * - R4
     - ``ime_aes`` and ``ime_ghash`` cannot reach 52,000 and 26,000 cells, which leaves the
       small build near 200,000
     - high
     - Budgets of 56,000 and 30,000 with the other units cut
     - - ``make synth-block`` gives ``ime_aes`` 82,996 and ``ime_ghash`` 33,613 cells on
         the small build, both above their budgets, and ``make synth-small`` gives the
         whole small build 485,206 cells on the sources after the third rework. The
         known issues list carries the misses and the mapping script's share of the AES
         figure
   * - R5
     - At 0.07 random writes a cycle 7 of 8 writes miss the counter cache, so 16 MSHRs
       allow at most 261 cycles a miss, and registered store reads eat the margin
     - high
     - MSHR hold budget of at most 230 cycles mean
     - - ``top_perf_random_write`` gives a mean counter-miss hold of 214.1 cycles (peak 295)
         on the large build at 0.0663 writes a cycle, within the budget but at a rate
         below the 0.07 target, which is a known issue
   * - R6
     - The read-slot RAM of ``ime_mem_mst`` is indexed by the RID that arrives with the
       beat, so its row cannot be read a cycle ahead, and registering the valid decoded
       from it would take the small build's read latency from 16 to 17
     - high
     - Each answering port reads under its own range of IDs with its tag in the low bits,
       and the answer valids and tag come from registered ID bits. The slot RAM is gone
     - - ``top_read_latency`` and ``top_read_latency_saturated`` give 16 cycles on the small
         build and 13 on the large one (``make test-top-small`` and ``make test-top-large``).
         ``make synth-block BLOCK=ime_mem_mst`` meets 480 MHz on both builds. In the next
         ``make synth-large`` no failing path started in the memory master. The answers
         are now registered per port, and the small build meets 480 MHz
         (``make synth-small``). The large build still misses, which is a known issue
   * - R7
     - A small-build hash job reads its node row over four cycles. A trusted update lands
       in the row between the job's first and last read, no second job follows, and the
       parent keeps a hash that lacks it, so a later refetch fails its check
     - high
     - A job reads the whole node in one store read, and no other operation of the level
       runs until it has finished, so no update meets a partial read. The four-cycle read
       of the small build is not built
     - - ``make model`` passes with ``ime_level_pipe``, whose jobs read their row one entry
         a cycle and count as submitted at the first read. Counted at the last read instead,
         the job hashes for a chain whose update it missed (``JOB_FIRST_READ`` in ``make
         model-variants``)
       - No tree bench or top-level case lands an update in each cycle of a job's reads,
         which is a known issue
   * - R8
     - A fetched node's beats reach the CMAC message store through the shared AES request
       port while another level holds it, and the level has one beat register, so a beat
       is lost and the check fails falsely or never completes
     - medium
     - Not built. A node moves between the memory master and its level, and into the CMAC
       message store, as one whole node in both builds, so no beat can be refused on its
       way to the store. The four-beat transfer of the small build, with the check job and
       its message-store row reserved when the read is issued, is a known issue
     - - No case yet. The small-build stress case with back-to-back node fetches, updates
         merging into filling rows and the AES request port kept busy comes with the
         four-beat transfer
   * - R9
     - A drain bound written as update credits times the longest chain gives about 21,760
       cycles, and counter fills whose level-1 probe hits and writes holding increments
       also owe AES passes, which is why a pin-count version drained in 4,626 cycles
     - high
     - The bound is derived term by term in the interface specification's drain section.
       Work is admitted through one drain-cost counter
       in AES passes over update chains, counter fills and writes holding increments, with
       its limit in the configuration (4,400 large, 960 small). The large build's miss
       credits are 8, one a speculative buffer entry. During a drain, chain hashes and the
       re-encryption take the AES first, metadata reads go ahead of write-backs, and the
       levels' flush sweeps stop
     - - ``test-ctr-cache`` case ``drain_cost_limit`` fills the counter to its limit on
         both builds and shows an increment waiting
       - Every drain case of ``make test-top-large`` prints its phases, and those that
         pass stay under 3,900 cycles with the level-1 pin count in place (longest
         ``top_drain_worst_large`` at 2,972)
       - ``top_drain_full_credits`` and ``top_shutdown_pf_worst`` do not reach their full
         load, which is a known miss of each case (``drain_load``). Every other check of
         the two cases passes on both builds
       - ``top_drain_path_backlog`` lets chains of writes to a few pages take every update
         credit on one tree path, and drains within the bound on both builds

Review of the fold, the lock-cut page move and the lock's record
-----------------------------------------------------------------

One reviewer who had no part in these revisions read the requirements, the architecture
and a description of the four revisions, worked cases through them and recomputed the
drain bound. The revisions are these. With a level's speculative buffer full, an update to
a version whose job has been submitted folds into that version. A page that is moving when
the region locks completes and is committed, and a failed line of its own is read once
more. The lock's CLOSED record is committed once nothing is live, whatever IDLE_CYCLES
holds, and host reads are not live for the idle commit. A shutdown that meets a lock
commits the lock's record or nothing, never CLEAN. The reviewer reported ten cases, and
each row gives what the design as built does with it.

.. list-table::
   :header-rows: 1
   :widths: 5 27 7 24 37

   * - Row
     - Failing case
     - Severity
     - Fix
     - Tests and state
   * - V1
     - A chain folds into a version whose job has already returned and whose chain has not
       passed. No job is out, so "when the job returns" never comes, the chain never
       emits, and a pop in the same cycle would hand the row to the cache with the fold's
       unverified entry in it
     - high
     - None needed. The folding chain claims the node's job slot, and a slot that waits
       with no job out is submitted by the next submit operation. Pop, intake and submit
       are one central operation a cycle, a pop goes ahead of an intake, and a fold clears
       the entry's releasable flag in its own cycle
     - - ``test-tree`` case ``fold_path_backlog`` on every configuration, with the root
         and memory against the model
       - ``top_drain_path_backlog`` on both builds
   * - V2
     - An update folds into a version that holds only a fetch, whose check job counts as
       submitted, and the version is released clean, so an eviction drops the update
     - medium
     - None needed. Only an update job seals a version. A fetched version takes updates by
       the merge rule, and a merge marks the version dirty
     - - ``test-tree`` cases of updates landing in a filling row (design review row R2)
   * - V3
     - With folds the head of a buffer carries a newer sequence number than the entries
       behind it, so the entries behind it never match a later release
     - medium
     - None needed. An entry pops once its sequence number is at or below the last
       released one, so the entries behind a folded head pop right after it
     - - ``fv_pop_in_order``, ``test-tree`` case ``fold_path_backlog``
   * - V4
     - A page completes under lock and the writes that waited for it go on from minor 0,
       so they either reach memory under the lock or take increments that no line holds
     - medium
     - None needed. Under lock the counter cache refuses every request that waits, so the
       writes that wait for the page get SLVERR and take no increment
     - - ``top_lock_reenc_inflight`` checks the overflowing write's SLVERR and that it is
         not in memory, on both builds
   * - V5
     - A two-beat bus fault corrupts two lines of a moving page. The second failed check
       gives the page up, and the next boot's recovery fails, so one short transient loses
       the region
     - medium
     - Every line of a moving page is read once more after a failed check, and only a line
       that fails on its second read too gives the page up
     - - ``top_reenc_bus_fault_lines`` and ``top_reenc_bus_fault_spread`` recover every
         line after reset on both builds
       - ``test-reenc`` cases with bus faults on two lines and on every line, two failures
         in one cycle, re-reads waiting behind a stalled read port, and a bad line after
         another line's re-read
   * - V6
     - A power-fail drain after a data-tag lock commits nothing, so the next boot finds the
       OPEN record and the region is lost
     - medium
     - None needed. A drain after a data-tag lock lets the chains and the page end and
       commits CLOSED (interface specification, Power-fail drain)
     - - ``top_stress_crash_mix`` drains after a tag flipped on the bus and recovers, and
         ``top_lock_reenc_inflight`` drains after its lock, on both builds
   * - V7
     - A shutdown after a lock by a line that is bad in memory commits CLOSED, and the next
       boot's recovery fails on that line, where a CLEAN record would have kept the region
     - medium
     - No change. The lock's record is CLOSED by the specification, so that the next boot
       reads every line again and a line still bad in memory locks the region again
     - - ``top_shutdown_tag_lock`` on both builds
   * - V8
     - A failed recovery trial locks the region, and the lock's record is committed in the
       middle of the sweep from the root register
     - low
     - None needed. The lock's record and the idle commit are committed only in RUNNING
     - - ``top_recover_no_trial`` and ``top_recover_root_differs`` commit nothing, on both
         builds
   * - V9
     - A chain has ended at the root but not passed, its root waits in the root buffer, and
       the lock's record or a short idle commit takes the root register without it
     - low
     - None needed. The commit also waits until the root buffer is empty and no end or
       expect record is on its way
     - - ``top_idle_commit_reads`` and ``top_lock_record_prompt`` check the record's root
         against the model on both builds
   * - V10
     - Software that resets the engine soon after the fault interrupt cannot tell whether
       the lock's record has been committed, and loses the region if it has not
     - low
     - Not built. A status bit that shows the lock's record committed, or that none will
       come, would need a new register field
     - - No case. The known issues list carries it

Review of the re-read of failed lines and the read premise
-----------------------------------------------------------

One reviewer who had no part in these revisions read the requirements, the architecture
and the interface specification, without the RTL or the bench, and worked cases through
two revisions: every failed line of a moving page is read once more, and the 16-cycle read
rule has a derived memory premise. The reviewer recomputed the premise's terms and found
76 and 84 cycles to follow. Rows W1 to W10 give what the design as built does with each
case. The allowance of row W4 was derived after the review and has not been reviewed.

.. list-table::
   :header-rows: 1
   :widths: 5 27 7 24 37

   * - Row
     - Failing case
     - Severity
     - Fix
     - Tests and state
   * - W1
     - A page is given up after a line fails both reads, and the lock's CLOSED record covers
       the old major. A memory that puts the page's old lines back before the next boot
       passes recovery, and the page's next re-encryption repeats the IVs of its moved
       lines
     - high
     - After a give-up no record is committed until reset, except by a format, so the
       newest record stays OPEN and the next boot locks with ``FaultOpenRecord``
     - - ``top_reenc_giveup_replay`` runs the case on both builds with an IV check across
         resets, and ``top_reenc_giveup_drain`` drains after the give-up. Both failed
         before the change
       - ``top_reenc_tamper_line`` and ``top_reenc_read_error`` check that no record
         follows the lock
   * - W2
     - Nothing stated makes a page's hand-off wait for an OPEN record, so a page could
       move lines after a CLEAN boot and a reset would then repeat IVs
     - high as written
     - None needed in the design. A page is handed over only by an increment, which waits
       for the OPEN record, and the interface specification now says so under Record
       states
     - - The memory model checks that no data write goes out unless the newest record is
         OPEN, in every top-level case
   * - W3
     - The architecture did not say how a failed line is read again, so a write could be
       formed from unchecked re-read data
     - medium
     - None needed in the design. Only a line whose old check passes gets its new tag and
       its place in the write queue, and the architecture now describes the re-read
     - - ``ime_reenc`` asserts that a write names the head of the tagged queue and that no
         write follows a failed page
       - ``test-reenc`` re-read cases compare every written line with the model
   * - W4
     - On the small build a line whose beats interleave with those of a line held behind
       a counter miss on its own ID waits for the multiplier and is offered about 20
       cycles after its last beat, and the large build can give 17
     - medium
     - Read lines are hashed as their beats arrive, and reads have an output register of
       the line data path to themselves, so no other line costs a read a cycle. The read
       rule has no allowance
     - - ``top_read_allowance_held`` runs this case on both builds and checks each line
         against 16 (12 on both builds)
       - ``top_read_allowance_partial`` and ``top_read_check_*`` do the same with partial
         writes' reads and held reads just ahead
   * - W5
     - The fault log never shows the failure that gave a page up
     - low
     - Not built
     - - No case. The known issues list carries it
   * - W6
     - After a failed counter-block or node check, ``drain_done_o`` can rise before a page
       write already offered has its B
     - low
     - Not built, and not checked in the RTL
     - - No case. The known issues list carries it
   * - W7
     - The page time in the interface specification left out a failed line's re-read
     - low
     - The specification gives the page time with a last line that fails once and derives
       that of a page whose every line fails once, about 1,930 cycles on the small build,
       with its place in the drain bound. Part of that derivation rests on a measurement,
       which the known issues list
     - - ``test-reenc`` times a page whose every line fails once against its share
   * - W8
     - The small build's issue queue was given as one job ahead in the architecture and two
       in the interface specification
     - low
     - The architecture now gives two, as built
     - - None, a document change
   * - W9
     - The architecture said a CMAC pass re-enters in the next cycle, which would make the
       loop 16 cycles and the premise 80 and 88
     - low
     - The architecture now says the pass re-enters in the cycle it leaves, as built, so
       the loop is 15 cycles
     - - None, a document change
   * - W10
     - The verification document named ID bit 9 for metadata, while the interface
       specification and the bench use bit 10
     - low
     - The verification document now names bit 10
     - - None, a document change

Review of the record bar after a give-up and the read check
-----------------------------------------------------------

One reviewer who had no part in these revisions read the requirements, the architecture,
the interface specification and the known issues, without the RTL or the bench, and
worked cases through two planned changes: no record after a given-up page, and read lines
hashed as their beats arrive with no read allowance. Every finding is by reasoning. Rows
X1 to X9 give what was done with each.

.. list-table::
   :header-rows: 1
   :widths: 5 27 7 24 37

   * - Row
     - Failing case
     - Severity
     - Fix
     - Tests and state
   * - X1
     - The lock's CLOSED record can be committed after a chain ends and before it passes.
       If the check then fails and memory puts back the line and its counter block,
       recovery passes and an IV repeats. A page committed under lock is exposed the same
       way
     - high
     - Not built. Committing a CLOSED record only when every started chain has passed
       would close it
     - - No case. The known issues list carries it
   * - X2
     - With IDLE_CYCLES at 0 an idle CLOSED commit could fall between the OPEN commit and
       the page's hand-off
     - medium
     - None built. The counter cache's pending and idle flags and the re-encryption busy
       flag keep the idle commit off, read from the RTL
     - - No case with IDLE_CYCLES at 0. The known issues list it
   * - X3
     - A FORMAT after a give-up would either hang on the record bar or sweep without a
       record of its generation
     - medium
     - The bar lets a format commit its own records, which are of the next generation
     - - ``top_reenc_giveup_replay`` formats under the lock after the locked boot. A
         FORMAT in RUNNING and LOCKED right after a give-up is not run, so no case shows
         a format committing its records while the bar is up
   * - X4
     - An orderly shutdown while a page moves could ask for CLEAN before the page is
       given up
     - high if reachable
     - None needed. The shutdown waits for quiet, which includes re-encryption busy, and
       for the host's B of the overflowing write, read from the RTL
     - - ``top_reenc_pf_points`` and the shutdown cases. No case gives a page up during a
         shutdown
   * - X5
     - The bar must hold from the cycle the page stops counting as busy
     - medium
     - The give-up flag rises while the page is still busy, which blocks every CLOSED
       commit
     - - ``ime_top`` asserts that no record is written after a give-up except by a format
   * - X6
     - A surplus or short R burst could make the checked beats differ from the released
       line
     - high
     - None needed. A slot's partial tag starts again at its beat 0 and is answered at
       RLAST, and the released line is gathered from the same counted beats, so such a
       burst fails its check
     - - No case sends a surplus or short burst. The known issues list it
   * - X7
     - With no allowance, a line's own late pads and another line served first at the
       check, or a write turn at the output, could give 17 cycles
     - medium
     - Waiting lines are read in arrival order, and write completions and refused lines
       have their own output register
     - - ``test-line-dp`` reaches lines whose pads come late. No top-level case does
   * - X8
     - Partial writes' reads released together, or merges at half rate, could fill the
       plaintext queue
     - medium
     - The host slave takes every completion in the cycle it is offered and merges from
       its own copy a cycle later
     - - ``test-axi-slv`` ``test_merge_stream`` takes every write slot's partial read and
         four reads together, one a cycle. Lines that miss the counter cache released
         together were not checked, which the known issues list
   * - X9
     - Read beats take the multiplier first, also in a drain, and the drain bound does not
       count multiplier time
     - low
     - Not built
     - - The known issues list it

Proofs
------

The proofs that the rows name are built and run in ``make formal``. Formal proofs, in the
verification document, gives each property, the unit it is proved on, its engine and depth.
Most are proved unit by unit with the neighbours held to their protocol. One bounded proof
spans the metadata path from level 0 to the root.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Proof
     - Property and state
   * - ``fv_pop_in_order``
     - Speculative buffers append in chain order and pop only in order, on
       ``ime_tree_lvl_buf``, bounded at 20 cycles
   * - ``fv_write_reaches_root``
     - A speculative root update is held until its release and then applied, on
       ``ime_root`` alone, bounded at 14 cycles. That every accepted write raises its minor
       exactly once is checked in simulation only
   * - ``fv_drain_bound``
     - The drain's own share in ``ime_mode`` ends within its bound once nothing is left to
       wait for, unbounded. The rest of the bound is measured by the worst-case drain cases
       and checked in simulation by ``ime_path_props``
   * - ``fv_meta_path``
     - Every unit property of the counter cache, both tree levels, the verifier and the root
       holds on the joined path with memory answering in any order and with free data,
       bounded at 14 cycles, which covers start-up and the first fetches but no answered
       write
   * - ``fv_minor_once``
     - Every accepted write raises its minor exactly once, on ``ime_ctr_cache``. Built but
       not closed, so ``make formal`` does not run it
