Design review
=============

The architecture was reviewed before design work by working concrete cases through it:
requests that meet on the same state, full queues, errors and resets in mid-operation,
and the budgets recomputed. Rows 1 to 13 are the faults found in the plan. Rows S1 to S6
come from a second review of the fixed plan. Every fix below is in the architecture and
the interface specification, and every row has tests.

A ``top_`` case runs in the top-level testbench under ``make test-top-small`` and
``make test-top-large``, and its state is given for each build. Top-level verification
describes the stimulus and checks of every case. Unit testbench cases are named by their
make target, and ``make model`` runs the two Murphi models of Protocol models. The ``fv_``
names are the proofs listed at the end. A state is the result of the last run of its
target, and every failing case is in the known issues list.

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
     - - ``top_upd_then_veri_same_node`` passes on both builds
       - ``test-tree`` cases ``row1_upd_then_veri`` and ``emit_order_two_writes`` pass
       - The chain model of ``make model`` passes
   * - 2
     - A chain whose fetched node checks early passes before its upper entries and the
       root exist, so those entries never pop and the root misses the write
     - high
     - An end record from the level where the chain ends, needed for a pass
     - - ``top_upd_miss_only_l1`` passes on both builds
       - ``test-tree`` cases ``row2_upd_misses_level1_only`` and ``end_record_write_hit``
         pass
       - ``fv_pop_in_order`` and ``fv_write_reaches_root`` are not built
   * - 3
     - A merge decided while a hash waits in the AES arbiter uses a message copy without
       the merged entry, and the root loses a write that already has its B
     - high
     - ime_tree_lvl owns merging, one hash job per node, rehash of the newest version
     - - ``top_merge_one_block_aes_loaded`` passes on both builds
       - ``test-tree`` cases ``row3_one_node_loaded`` and ``two_updates_merge`` pass
       - The level pipeline model of ``make model`` passes
   * - 4
     - Two persists of one counter block on different IDs land out of order and a refetch
       fails. A line write after a read of that line overwrites it before the read returns
     - medium
     - Same-address metadata writes keep their order, and a metadata write waits for an
       earlier read of its address. A line write waits for earlier reads of the line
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
     - - ``top_perf_random_write`` passes on the small build, which has no limit. It fails
         on the large build at 0.0566 lines a cycle against 0.07, where the level-1 pin
         slots leave the miss credits exhausted, see the architecture's performance section
         and Known issues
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
     - - ``top_drain_worst_large`` (large build only), ``top_drain_l1_miss_worst`` and
         ``top_drain_worst`` pass and print their longest drain
       - ``top_drain_refused_lines`` fails on the bench's own memory-latency check, see
         Known issues
       - ``test-ctr-cache`` cases ``drain_refuses_credit_waiters``,
         ``drain_refuses_fill_waiters`` and ``drain_refuses_overflow_waiters`` pass
       - ``fv_drain_bound`` is not built
   * - 8
     - A drain during format commits a valid record over an unformatted region. A drain
       while locked waits for chains that cannot pass. A drain after lowering N commits
       the small N too early
     - high
     - Commit only from RUNNING. During format or recovery commit nothing. While locked
       wait only for writes. A lower N is committed after every dirty block is persisted
     - - ``top_pf_while_locked`` passes on both builds
       - ``top_pf_during_format``, ``top_pf_during_recovery`` and ``top_pf_after_lower_n``
         pass on both builds
       - ``test-recover`` cases ``halt_format`` and ``halt_recover`` pass
       - ``test-ctr-cache`` case ``stop_loss_lowered_sweep_and_flush`` passes
   * - 9
     - After the first write the record is stale, so any reset, even one that clears a
       lock, gives a root mismatch and a permanent lock
     - high
     - Idle commit when nothing is live, and FORMAT as a command when stopped or locked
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
     - Issue the data read at the pad grant, read products first on the small multiplier
     - - ``top_read_latency_saturated`` passes on both builds, with a worst case of 12
         cycles (large) and 15 (small) against 16
   * - 12
     - Buffers, MSHR data, small caches and write data in flops leave the small build at
       190k to 200k cells
     - medium
     - Data in RAMs with tags in flops, one Karatsuba level in the multiplier
     - - ``make synth`` has no whole-build result yet. ime_aes and ime_ghash alone come
         to about 145,000 cells in the small build after the compact S-box and the
         Karatsuba multiplier (see Synthesis and Known issues)
       - ``make synth-block BLOCK=ime_line_dp CFG=small`` gives 32,668 cells, down from
         61,755, after the write pads and the read plaintext moved into RAMs
   * - 13
     - A 16 MiB benchmark window is the most favourable size for the write target
     - low
     - Largest window whose nodes fit every level's cache, with 16 MiB and uniform
       512 GiB reported beside it
     - - ``top_perf_random_write``, as in row 5. It reports the 16 MiB and uniform
         figures beside the 64 MiB one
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
       - ``fv_pop_in_order`` is not built
   * - S4
     - 64 chains missing level 1 under different level-7 nodes hold 8 buffer entries about
       695 cycles each, and the drain exceeds 4,096 cycles
     - high
     - Separate miss credits (16 large, 4 small) for chains whose level-1 node is not on
       chip
     - - ``top_drain_l1_miss_worst`` passes on both builds, with a drain of 339 cycles on
         the large build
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

Proofs
------

The proofs below are named here so that the formal setup can take them. Each is meant to
run in SymbiYosys at the formal size and, written as concurrent assertions, in simulation.
None of them is built yet.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Proof
     - Property
   * - ``fv_pop_in_order``
     - Speculative buffers pop only in order
   * - ``fv_write_reaches_root``
     - Every accepted write raises its minor exactly once and reaches the root
   * - ``fv_drain_bound``
     - The drain finishes within its bound
