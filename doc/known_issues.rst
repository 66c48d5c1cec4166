Known issues
============

Each line is one open issue and its reason. A line is removed when its issue is closed.
Top-level cases named here run in ``make test`` after the passing cases and are reported
there without failing the run.

Features not built
------------------

- Re-encryption on minor overflow (``ime_reenc``) is not built. An increment that finds
  its minor at the largest value raises the hand-off and waits, so writes to that page
  stall until reset. Cases ``top_overflow_with_traffic`` and
  ``top_overflow_partial_write`` fail on both builds.
- Format and boot recovery (``ime_recover``) are not built. FORMAT is refused, and a boot
  from a CLOSED record stops in RECOVERING. The engine starts only from a CLEAN record
  over a preformatted image. Cases ``top_lock_transient_tag_recovers``,
  ``top_reset_quiet_then_boot``, ``top_reset_midtraffic_then_format``,
  ``top_format_twice_iv_unique``, ``top_pf_during_format``, ``top_pf_during_recovery``,
  ``top_pf_after_lower_n`` and ``top_pf_cut_recover`` fail on both builds, because each
  needs a format or a recovery. ``top_replay_after_reboot`` passes on the small build and
  is kept with the known failures on the large build until it has run there on the
  present design.
- A page whose major has all its low 33 bits set must refuse a further re-encryption
  with a counter fault and lock. Nothing checks this yet, because re-encryption is not
  built.
- The drain waits for lines that still wait for a credit, a counter fill or a hazard,
  where the specification answers them SLVERR. The drain bound is therefore not
  guaranteed in every case.
- The level-1 probe is not connected. ``ime_ctr_cache`` has no ``chain_pins`` output to
  tell level 1 which probe pins a chain releases, and an unreleased pin blocks the
  shutdown flush. The top therefore answers every probe as off chip, so every increment
  also takes one of the miss credits (16 large, 4 small).
- SymbiYosys proofs, the coverage target and ``make pnr`` are not built.

Failing cases and missed targets
--------------------------------

- Random writes on the large build reach 0.0224 lines a cycle against the target of
  0.07 (``top_perf_random_write`` in ``make test-top-large``). The figure was the same
  with the level-1 probe connected and with it off, so the probe is not the limit. The
  hash capacity of 32 CMAC slots (about 2.1 AES blocks a cycle, ``make test-aes``) and
  the miss credits are the suspects. They have not been measured apart yet.
- The drain misses its bound on the large build. In ``top_drain_l1_miss_worst`` (64
  update chains that miss level 1) it takes 4,504 cycles against 4,096, and in
  ``top_drain_worst_large`` ``drain_done_o`` never rises. The miss credits are built, but
  the drain still waits for lines that the specification answers SLVERR, and the
  level-1 probe is off (see above). Both pass on the small build where they run.
- ``top_same_line`` hangs on the large build. Partial and narrow writes to one line stop
  with a FIXED burst's last W beat not taken and the memory idle. The cause is not found
  yet. It passes on the small build.
- ``top_early_counter_fill`` fails on both builds: the read miss completes only after the
  older update chains reach the root. The test's writes map to the level-1 cache set of
  the read's node, so the node may be evicted and the read chain may end at a
  speculative level, where an early fill is not allowed. This has not been confirmed.
- The protocol models name five pipeline cases (``pipe_store_reread``,
  ``pipe_pin_apply``, ``pipe_grant_yields``, ``pipe_fill_merge``, ``pipe_pop_merge``) that
  the ``ime_tree_lvl`` testbench does not have yet.

Mutants
-------

- Rows 13 (``ime_pverify``), 16 and 17 (``ime_ctr_cache``) and 21 (``ime_root``) of
  ``dv/mutants/table.tsv`` survive their unit tests, so the mutants of these three units
  are left out of ``make mutants`` until each survivor has a test or a proof. Row 13 sets
  the free flag of the verifier's record pool by default and needs a test that fills the
  pool. Row 21 reverses the root buffer's ring index. It also survived the passing cases
  of ``make test-top-small``, and since every index goes through the same function the
  ring may only run the other way round, which would make it equivalent. Rows 16 and 17
  change the reset values of the sweep pointer and of the overflow major, which are
  written before they are read. Rows 16, 17 and 21 are therefore believed equivalent,
  but they are beyond the two waivers and not proved.
- Rows 10 and 23 are waived as equivalent, each with its reason in the table.
- The draw script takes lines inside reset branches, where a changed reset value is often
  equivalent. Later draws should leave reset branches out.

Other limits
------------

- ``ime_aes`` alone synthesizes to about 139,000 cells and ``ime_ghash`` to about 43,000
  in the small build (``make synth-block``), so the small build is expected to exceed the
  target of 200,000 cells. The whole small build has not been synthesized yet.
- ``ime_csr`` allows START while LOCKED in STOPPED and SHUTDOWN while LOCKED, and allows
  FORMAT while LOCKED in any state. The interface specification refuses the first two and
  allows FORMAT only in STOPPED or RUNNING.
- ``ime_rr_arb`` computes its grant with a carry chain across all requesters. It has not
  been timed at wide N, and ``ime_axi_slv`` uses its own picker instead.
- ``ime_tree_lvl`` holds an update to a node whose fetch is still out until the data is
  in, where the protocol models allow merging beside the pending fetch. It costs about
  one memory latency per collision.
- A metadata read followed by a write to the same address can be reordered by
  ``ime_mem_mst`` if the write is accepted before the read's AR leaves. No unit issues
  that pair today.
- A metadata write error logs only the low 8 bits of the block index.
- On the small build, two lines that finish one cycle apart can wait up to four more
  cycles for the single multiplier. No test checks the read budget in that case.
- ``make test`` takes longer than the ten minutes aimed at, mostly in C++ compilation of
  the testbenches. ``test-tree-large`` is kept out of ``make test`` for that reason.
