Design review
=============

The architecture was reviewed before design work by working concrete cases through it:
requests that meet on the same state, full queues, errors and resets in mid-operation,
and the budgets recomputed. Rows 1 to 13 are the faults found in the plan. Rows S1 to S6
come from a second review of the fixed plan. Every fix below is in the architecture and
the interface specification. A test marked planned does not exist yet.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Row
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - An older UPD chain waits at level 1 while a newer VERI chain under the same level-2
       node overtakes it and takes the earlier buffer slot, so an unchecked node can be
       cached and the buffers deadlock
     - high
     - Every level takes messages, allocates entries, issues fetches and emits in chain
       order
     - planned: ``top_upd_then_veri_same_node``, chain model in ``make model``
   * - 2
     - A chain whose fetched node checks early passes before its upper entries and the
       root exist, so those entries never pop and the root misses the write
     - high
     - An end record from the level where the chain ends, needed for a pass
     - planned: ``fv_pop_in_order``, ``fv_write_reaches_root``,
       ``top_upd_miss_only_l1``
   * - 3
     - A merge decided while a hash waits in the AES arbiter uses a message copy without
       the merged entry, and the root loses a write that already has its B
     - high
     - ime_tree_lvl owns merging, one hash job per node, rehash of the newest version
     - planned: ``top_merge_one_block_aes_loaded``, level pipeline model in
       ``make model``
   * - 4
     - Two persists of one counter block on different IDs land out of order and a refetch
       fails. A line write after a read of that line overwrites it before the read returns
     - medium
     - Same-address metadata writes keep their order. A line write waits for earlier
       reads of the line
     - planned: ``top_persist_reorder_n1``, ``top_read_then_write_slow_read``
   * - 5
     - Credits held until the root cap random writes near 0.058 lines a cycle
     - high
     - A credit returns when its chain ends, at the root or at a merge
     - planned: ``top_perf_random_write``
   * - 6
     - A write waiting for its page's re-encryption holds the line lock that
       re-encryption needs
     - high
     - Re-encryption takes the line lock ahead of requests waiting for the page's
       increment
     - planned: ``top_overflow_with_traffic``, ``top_overflow_partial_write``
   * - 7
     - The drain waits for W beats that may never come, for many re-encryptions, and for
       a top buffer that appends one version a chain, and exceeds 4,096 cycles
     - high
     - Lines not yet incremented get SLVERR, reads are not waited for, one re-encryption
       at a time, speculative updates merge
     - planned: ``fv_drain_bound``, ``top_drain_worst_large``
   * - 8
     - A drain during format commits a valid record over an unformatted region. A drain
       while locked waits for chains that cannot pass. A drain after lowering N commits
       the small N too early
     - high
     - Commit only from RUNNING. During format or recovery commit nothing. While locked
       wait only for writes. A lower N is committed after every dirty block is persisted
     - planned: ``top_pf_during_format``, ``top_pf_during_recovery``,
       ``top_pf_while_locked``, ``top_pf_after_lower_n``
   * - 9
     - After the first write the record is stale, so any reset, even one that clears a
       lock, gives a root mismatch and a permanent lock
     - high
     - Idle commit when nothing is live, and FORMAT as a command when stopped or locked
     - planned: ``top_reset_quiet_then_boot``, ``top_reset_midtraffic_then_format``
   * - 10
     - A format resets counters under the same data key, so IVs repeat across formats
     - high
     - A format generation in the top 16 major bits, and a FORMATTING record first
     - planned: ``top_format_twice_iv_unique``
   * - 11
     - With the AES pipelines saturated, pads are still queued when data lands and the
       16-cycle read budget fails
     - high
     - Issue the data read at the pad grant, read products first on the small multiplier
     - planned: ``top_read_latency_saturated`` on both builds
   * - 12
     - Buffers, MSHR data, small caches and write data in flops leave the small build at
       190k to 200k cells
     - medium
     - Data in RAMs with tags in flops, one Karatsuba level in the multiplier
     - planned: ``make synth`` on the small build
   * - 13
     - A 16 MiB benchmark window is the most favourable size for the write target
     - low
     - Largest window whose nodes fit every level's cache, with 16 MiB and uniform
       512 GiB reported beside it
     - planned: ``top_perf_random_write``
   * - S1
     - After an unwarned reset, a restored old memory image is accepted and IVs repeat
     - high
     - An OPEN record before the first increment after any commit. Boot of an OPEN record
       locks
     - planned: ``top_unwarned_reset_restore_locks``
   * - S2
     - Merging ends a chain before the node it fetched is checked, so a tampered node can
       reach a cache
     - high
     - A merged chain that fetched the merge-level node continues as VERI with child
       fetched set
     - planned: ``top_merge_fetched_node_checked``, ``top_merge_fetched_node_tampered``
   * - S3
     - Chains 5, 6 and 7 update uncached A, B and A. The merged entry A(7) sits ahead of
       B(6), and B is stranded when 6 passes
     - high
     - On each release, pop every head entry whose seq is older than or equal to the
       released one
     - planned: ``top_merge_aba_release``, ``fv_pop_in_order``
   * - S4
     - 64 chains missing level 1 under different level-7 nodes hold 8 buffer entries about
       695 cycles each, and the drain exceeds 4,096 cycles
     - high
     - Separate miss credits (16 large, 4 small) for chains whose level-1 node is not on
       chip
     - planned: ``top_drain_l1_miss_worst``
   * - S5
     - One failed read locks the region with an OPEN record, so it is unrecoverable after
       reset
     - medium
     - On lock, finish live chains and commit CLOSED unless a metadata check failed
     - planned: ``top_lock_transient_tag_recovers``, ``top_lock_node_fault_stays_open``
   * - S6
     - In-order release delays counter fills at random write rates near 0.02 lines a
       cycle
     - medium
     - Early counter fill for a VERI chain ending at a trusted cached node, buffer pops
       still in order
     - planned: ``top_early_counter_fill``

Planned tests
-------------

These names are fixed here so the benches can take them. ``top_`` cases run in the
top-level testbench on both builds unless a build is named, and ``fv_`` properties run in
SymbiYosys at the formal size and as concurrent assertions in simulation.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Test
     - Stimulus and check
   * - ``top_upd_then_veri_same_node``
     - A write whose chain misses level 1, then a read miss under the same level-2 node.
       Both complete, nothing unchecked is cached, the root matches the model
   * - ``top_upd_miss_only_l1``
     - A write whose chain misses only at level 1. The root after the drain includes it
   * - ``top_merge_one_block_aes_loaded``
     - Random writes to one counter block and one node with read pads saturating AES.
       The root after the drain equals the model's
   * - ``top_persist_reorder_n1``
     - N = 1, two writes to one page, memory reordering across IDs. A later refetch of the
       block passes
   * - ``top_read_then_write_slow_read``
     - A read with a slow memory response, then a write to the same line. The read returns
       the old data
   * - ``top_perf_random_write``
     - The write target (large), with the 16 MiB and uniform 512 GiB figures
   * - ``top_overflow_with_traffic``
     - A minor overflow with reads and writes to the page in flight. Every read returns
       the current plaintext, and no IV repeats
   * - ``top_overflow_partial_write``
     - As above with a partial write waiting on the page
   * - ``top_drain_worst_large``
     - The worst-case drain in the large build. The cycles are measured against 4,096
   * - ``top_pf_during_format``, ``top_pf_during_recovery``
     - pf_warn_n in the sweep. Nothing is committed and the next boot formats or
       recovers again
   * - ``top_pf_while_locked``
     - pf_warn_n after a lock. The drain ends within the bound, and the record follows the
       lock rule
   * - ``top_pf_after_lower_n``
     - Lower STOP_LOSS, then pf_warn_n. The record keeps the old N, and recovery passes
   * - ``top_reset_quiet_then_boot``
     - Writes, an idle commit, reset, boot. Recovery passes and every line reads back
   * - ``top_reset_midtraffic_then_format``
     - Reset in mid-traffic, boot locks on the OPEN record, FORMAT, reset, boot
   * - ``top_format_twice_iv_unique``
     - Format twice under one key with writes between. No IV repeats
   * - ``top_read_latency_saturated``
     - Last memory beat to first host beat with AES saturated, at most 16 cycles
   * - ``top_unwarned_reset_restore_locks``
     - Writes, snapshot of memory, more writes, reset without warning, restore the
       snapshot, boot. The region locks with ``FaultOpenRecord``
   * - ``top_merge_fetched_node_checked``
     - An older chain that fetched a node merges with a newer update there. The node's
       check reaches the verifier
   * - ``top_merge_fetched_node_tampered``
     - As above with the fetched node tampered. Fault, lock, nothing released
   * - ``top_merge_aba_release``
     - Chains on uncached nodes A, B, A at one level. All pass and every buffer empties
   * - ``top_drain_l1_miss_worst``
     - Writes to blocks under different level-7 nodes, all missing level 1, then
       pf_warn_n. The drain is within 4,096 cycles
   * - ``top_lock_transient_tag_recovers``
     - A tag flipped on the bus only, lock, CLOSED commit, reset, boot. Recovery passes
   * - ``top_lock_node_fault_stays_open``
     - A tampered node, lock, no commit, reset, boot. The region locks on the OPEN record
   * - ``top_early_counter_fill``
     - A read miss behind slow update chains completes before those chains pass
   * - ``fv_pop_in_order``
     - Speculative buffers pop only in order
   * - ``fv_write_reaches_root``
     - Every accepted write raises its minor exactly once and reaches the root
   * - ``fv_drain_bound``
     - The drain finishes within its bound
