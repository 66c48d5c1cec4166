Known issues
============

Each line is one open issue and its reason. A line is removed when its issue is closed.
Top-level cases named here run in ``make test`` beside the passing cases and are reported
there without failing the run, and so do the unit bench cases named here.

Features not built
------------------

- ``make pnr`` and the gate-level checks of a synthesized netlist are not built. Nothing has
  been placed or routed, and the reset tree has not been timed.
- Level-1 pins are still kept in a table of slots, not as a count beside the cache tag. A
  probe of a cached node can therefore be refused when the slots are full and is then
  answered off chip. The tree bench case ``pins_many_probes`` counts such probes (34 on the
  small configuration and 25 on the large one) and does not fail on them.
- Metadata still moves one node or counter block per request between ``ime_mem_mst`` and its
  owners. The four-beat transfer of the small build, with each beat written into its RAM
  row as it arrives, is not built, and neither is the owner-side interface that would let
  ``ime_mem_mst`` read write data from the owner's RAM as the bus takes it.
- The tree level keeps the new entries of its chain queue in flops, and its node store
  ports are driven from the operation decision rather than from registers. A filling row has
  no entry mask. An update to a row that is still being filled waits until the fill has
  landed instead.
- The Murphi model of one level's pipeline (``ime_level_pipe``) still describes the
  speculative buffer with node data in its entries. It does not follow the buffer rows of
  the node store, so it checks neither the row copies nor the fill wait.
- No proof shows that every accepted write raises its minor exactly once. The property is
  written as a checker and runs in ``test-ctr-cache`` and in both top-level builds, but the
  counter cache's proof environment did not finish. The proof that a write reaches the root
  covers ``ime_root`` alone, the drain bound is proved for the share of ``ime_mode`` only,
  and no proof spans the metadata path from level 0 to the root. Several proofs are bounded.
  Formal proofs, in the verification document, gives each depth and its reason.

Failing cases and missed targets
--------------------------------

- The small build's cell target of under 200,000 is missed. The last whole small build has
  1,209,809 standard cells (``make synth-small``), on the sources before the storage rework
  of the units. The whole build has not been synthesized since. The rework brought the
  units below to these figures (``make synth-block``, small build), each still above its
  budget: ``ime_tree_lvl`` level 1 35,554 against 10,000 and a middle level 24,799,
  ``ime_mem_mst`` 52,480 against 5,000, ``ime_aes`` 92,421 against 56,000,
  ``ime_ghash`` 34,700 against 30,000, ``ime_recover`` 16,800 against 7,000,
  ``ime_pverify`` 11,725 against 4,000, ``ime_root`` 8,813 against 3,000 and
  ``ime_reenc`` 7,175 against 4,000. The synthesis document gives the figures before and
  after. ``ime_axi_slv``, ``ime_line_dp`` and ``ime_ctr_cache`` were not reworked.
- ``ime_ctr_cache`` still keeps fill data, hash messages and the overflow block in flops
  (70,688 cells in the last whole small build, budget 10,000), and the large build's data
  RAM read address is driven by logic. A version that keeps fetched blocks in a fetch store
  and reads write-backs and hash messages from the data store as they leave reached 54,663
  cells (``make synth-block``, small, hierarchy kept), but it was not taken, because
  ``top_shutdown_pf`` then drained in 4,110 cycles against the bound of 4,096 on the large
  build. Its write-backs leave one every three cycles, and the shutdown's flush is still
  running when the drain starts. Its mean MSHR hold at the random-write load rose from 197.8
  to 218.1 cycles.
- The small build's AES issue window stays at two jobs. With one job the dispatch loop's
  mutant (row 7) can no longer be caught by ``test-aes``, because its extra pass then reads
  past a one-entry queue, and no proof of it has been built. The ``ime_aes`` figure of
  92,421 cells was measured with the one-job window, and the two-job window has not been
  synthesized.
- The 14 S-box sets of ``ime_aes`` take about 50,800 of its cells, 216 to 286 cells an S-box
  against the 128 gates of the network. The flow's ABC area script maps with no delay
  target, so ABC maps every module for its shortest delay. The same script with a delay
  target of one clock period maps an S-box to 130 cells. The flow's script has not been
  changed.
- The whole large build misses 480 MHz at the slow corner before placement by 3,490.3 ps,
  with 13,433 failing endpoints (``make synth-large``, on the sources before the storage
  rework). Its worst paths end at node-store macro pins of tree level 1 driven by logic.
  The tree level's store ports are still driven from the operation decision, so this path
  is not fixed, and the large build has not been synthesized since. Its worst level-1 path
  in the small build runs from ``meta_rsp_valid_i`` through the operation decision to a
  store macro's read address (+103.5 ps, ``make synth-block BLOCK=ime_tree_lvl CFG=small``).
- The whole small build met 480 MHz before placement by 15.5 ps only, on the sources before
  the rework. The unit runs of the reworked units all meet it on their own, but the whole
  build has not been timed again. Hold slack of the reworked units is down to -30 ps before
  clock tree synthesis (tree level 1), which matches a flop that drives a macro pin
  directly against the macro's 50 ps hold requirement.
- Random writes on the large build reach 0.0569 lines a cycle against the target
  of 0.07 (``top_perf_random_write`` in ``make top-large``). The bench counters showed the
  16 miss credits exhausted in 55 percent of cycles, because the level-1 pin slots are full
  and refuse probes for nodes that are cached. The pin count beside the cache tag, which is
  meant to remove those refusals, is not built.
- ``top_drain_full_credits`` and ``top_shutdown_pf_worst`` fail on the large build because
  they do not reach their starting load. The first needs all 16 miss credits held by writes
  whose level-1 reads are still unanswered while the other update credits are in use, and
  the 16 writes never had their reads outstanding at once. The second fails on the same
  load, and its only trial that ran (``pf_warn_ni`` as SHUTDOWN is written) drained in 2,263
  cycles. The drain that the bound reasons about is therefore still unmeasured. The longest
  drains measured are 3,892 cycles (``top_drain_l1_miss_worst``) and 3,703
  (``top_shutdown_pf``), both on the large build and within 4,096.
- ``test-tree-large`` case ``rows_consecutive_updates`` fails its cover check on the large
  configuration at every seed. No update merged into a row right behind its copy within the
  case, so the case does not show what review row R1 asks for on that configuration. Its
  root and memory checks pass, and it passes on the formal and small configurations.
- ``test-tree-large`` case ``release_writeback_same_node`` fails its cover check on the large
  configuration at seed 1 and passes at seeds 2 and 3. No node was read again right behind
  its write-back within the case at that seed. Its root and memory checks pass.
- The small build's read latency is 16 cycles from the last memory beat to the first host
  beat, exactly the limit (``top_read_latency`` and ``top_read_latency_saturated`` in
  ``make top-small``).
- The reworked recovery and format are slower on the large build. ``top_sweep_speed`` in
  ``make top-large`` gives 0.189 lines a cycle for recovery at N = 4 and 0.245 for format,
  against 0.432 and 0.456 before. All trials of a line go out back to back through one AES
  request port, and GHASH and the write reads share the line-bank port. The small build is
  about level (0.187 and 0.075, against 0.209 and 0.070). No limit applies to either.
- Random writes on the small build fell over the 16 MiB window and over the whole region,
  from 0.0088 to 0.0073 and from 0.0050 to 0.0035 lines a cycle
  (``top_perf_random_write_16mib`` and ``top_perf_random_write_uniform`` in
  ``make top-small``), with a mean counter-miss hold of 595 cycles over 16 MiB. No limit
  applies to either, and the cause has not been looked into.

Specification gaps
------------------

- The specification counts a write line in flight until the host takes its burst's B, which
  a burst with more lines than the write limit cannot meet. The host slave holds a line's
  slot until the B only if the line finishes after the last W beat of its burst, and frees
  it at once otherwise, so a multi-line burst with slow W beats can have more lines issued
  and unanswered than the limit. The limit cases use one-line bursts only.
- The specification bounds the lines in flight but not the addresses the host port may
  accept ahead of them before their lines are split off. With one-line bursts it accepts
  five reads and three writes beyond the limits on both builds (37 and 11 small, 133 and 67
  large, ``top_limit_reads`` and ``top_limit_writes``). The limit cases check the lines
  issued to memory instead.
- The specification does not say when a line stops counting toward the limits. The limit
  cases take the handshake of its last R beat or of its B, from the rule that a stalled
  RREADY or BREADY holds slots.

Other limits
------------

- ``top_drain_w_held`` holds back the W beats of an accepted burst during a drain. In every
  run the line had not taken its increment when ``pf_warn_ni`` fell and correctly got
  SLVERR, so the rule that a line with its increment completes and the drain waits for its
  W beats is checked but never reached.
- ``make test`` runs the top-level cases at seed 1, and ten random cases also at seeds 2
  and 6 (``TOP_SEED_CASES``). No other case runs at another seed in ``make test``.
- ``top_same_line_long`` (200,000 cycles of random same-line and same-block traffic) passes
  on both builds at seed 1, but it did not reproduce the hang that ``top_same_line`` showed
  on the large build before re-encryption was built. ``top_same_line_overflow`` runs the
  same traffic over pages whose minors start near the top.
- The fill rounds of ``top_stress_fill_release`` do not check how many lines the engine
  takes before it refuses. The limits themselves are checked by the ``top_limit_`` cases.
- ``test-tree`` skips ``end_record_write_hit`` in its formal and large configurations,
  where no level-2 set can overflow.
- The cache set index of the tree levels is not in the specification. The level-1 miss
  cases assume the node index modulo the sets and check at the memory port that their
  writes really fetched their level-1 nodes, so a different mapping fails them loudly
  rather than passing them unloaded.
- A host read of a page under re-encryption waits until its line has moved, and a waiting
  stream head holds the requests behind it.
- A FORMAT issued after reset before the record slots have been read is not refused at
  generation 0xFFFF, because the check uses the generation read at boot. Such a format
  would wrap the generation to 0.
- Recovery assumes that ``ime_aes`` returns its single-block results in request order, and
  recovery and re-encryption assume that the last block of a Ctr5 job arrives last. Both
  are asserted in simulation only.
- ``ime_reenc`` reads the old minors from the counter block that the counter cache handed
  over until the page is done, so that block must stay as handed over. The assertion
  ``minors_held`` checks it.
- A write refused under lock or in a drain after its level-1 probe found the node on chip
  leaves that pin taken at level 1 until reset. Neither state is followed by a write-back,
  so nothing waits for it, but it holds an entry of the pin table.
- A metadata read whose address has a write in the memory master's write table waits at
  the head of its queue and holds all later metadata requests until that write's B. A port
  that was not the last one granted waits two extra cycles for its first request.
- The memory master's data-port readies depend combinationally on the write table's
  decision, and the read-data lane RAMs of ``ime_mem_mst_rdata`` are not driven straight
  from flops.
- A write waiting on its line stops W beats for every line once the host slave's write
  queue is full. The specification allows it, but it costs throughput.
- ``ime_line_dp`` in the small build builds write lines one at a time from a row RAM. Its
  unit bench reaches 0.100 lines a cycle of back-to-back writes against a 4-cycle memory,
  where the former flop staging reached 0.118. The top-level write figures did not change.
- On the small build, two lines that finish one cycle apart can wait up to four more
  cycles for the single multiplier. No test checks the read budget in that case.
- ``ime_axi_slv`` picks its next line with its own picker rather than ``ime_rr_arb``.
- The bench's performance monitor counts ``l1_probes_refused_on_chip`` from the raw level-1
  probe rather than the registered one that is answered, so that diagnostic figure
  overcounts. No check uses it.
- ``ime_reenc.sv`` has about 610 lines of logic outside its assertions, a little above the
  size at which a module is split. Its lock scan is the part to move out.
- ``.ci/run`` took 2,174 s in its last full run here, against the half hour aimed at.
  ``make test`` takes 1,221 s of it, with the crash sweeps at every cycle on the large
  build and the coverage counters.
