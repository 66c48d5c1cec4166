Known issues
============

Each line is one open issue and its reason. A line is removed when its issue is closed.
Top-level cases named here run in ``make test`` beside the passing cases and are reported
there without failing the run, and so do the unit bench cases named here.

Features not built
------------------

- Layout is built for single units only (``make pnr``). No whole build has been placed or
  routed, because the small build alone has 485,206 cells, and only ``ime_root`` of the
  small build has been taken through the flow, where it meets every check (see the
  synthesis document, Layout). The port clock's stand-in latency of 50 ps is less than the
  unit's own clock tree (64 to 132 ps), and the flow added 1,968 hold buffers. The layout of
  ``ime_pverify`` (small) stopped in clock tree synthesis, where the hold repair reached the
  flow's buffer limit with -312.4 ps left on flops loaded straight from input ports.
- ``make gate-test`` (one top-level case on the small build's netlist in Verilator) has not
  passed. With the models of the ASAP7 flip-flops it gets as far as the bench's C++, which
  Verilator took about 30 minutes and 12.8 GB to write from the last small netlist, but the
  compile of those 320 MB of C++ has not finished on this machine. ``make gate-root`` runs
  the same flow on the ``ime_root`` netlist with its unit bench and passes, and ``make
  gate-reset`` passed on the netlist of the last whole small build.
- With the level-1 pin count beside each cache tag, ``top_drain_worst_large`` and
  ``top_drain_full_credits`` drain in 4,328 and 4,743 cycles against the bound of 4,096,
  and ``top_shutdown_pf_worst`` in 6,388, while ``top_drain_l1_miss_worst`` stays at
  3,981 (one seed each, ``test-top-large``). Writes whose level-1 node is on chip no
  longer take a miss credit, so more increments and counter fills owe AES passes when
  ``pf_warn_n`` falls. The drain-cost counter in the counter cache is meant to bound
  this, and the first two cases are listed as known failures of ``top-large`` until it is
  in. On the formal configuration, whose 2-bit counts the tree bench overruns by raising
  the update credits to 16, about 17 probes a seed of a cached node are still answered
  off chip. The counts add 1,280 flip-flops with their adders to the small build's level
  1 (256 lines of 5 bits) and 14,336 to the large build's (2,048 lines of 7 bits), and
  ``make synth-block`` has not been run on the level since.
- ``rtl/ime_tree_lvl.sv`` still holds 623 lines of logic, above the house limit of about
  600, after its central operation choice moved into ``ime_tree_lvl_op``. Most of what is
  left is the wiring of its eight submodules and the types they share. The node store
  (``ime_tree_lvl_store``) is at 565 after its victim choice and flush sweep moved out.
- Metadata still moves one node or counter block per request between ``ime_mem_mst`` and its
  owners. The four-beat transfer of the small build, with each beat written into its RAM
  row as it arrives, is not built, and neither is the owner-side interface that would let
  ``ime_mem_mst`` read write data from the owner's RAM as the bus takes it.
- The Murphi model of one level's pipeline (``ime_level_pipe``) still describes the
  speculative buffer with node data in its entries. It does not follow the buffer rows of
  the node store, so it checks neither the row copies nor the entry mask of a filling row.
- No proof shows that every accepted write raises its minor exactly once. ``fv_minor_once``
  is built but does not close. PDR gave no result in about 45 minutes, and bounded checking
  stalls at cycle 12 while the first write is answered at cycle 21, so ``make formal`` does
  not run it. The property runs as a checker in ``test-ctr-cache`` and in both top-level
  builds.
- The proof over the metadata path from level 0 to the root (``fv_meta_path``) is bounded
  at 14 cycles, which covers start-up and the first fetches but no answered write. Its tasks
  ``reach`` and ``drain`` reach no root update and no finished drain within 22 cycles and
  are not run by ``make formal``. Both new proofs start RAM and FIFO storage at zero. The
  drain bound over the whole path is checked in simulation only, by ``ime_path_props``.

Failing cases and missed targets
--------------------------------

- The small build's cell target of under 200,000 is missed. The last whole small build has
  485,206 standard cells (``make synth-small``). Its largest units are ``u_aes`` 95,002,
  ``u_ctr_cache`` 39,052, tree level 1 38,609, ``u_ghash`` 34,114, ``u_axi_slv`` 33,358 and
  ``u_mem_mst`` 31,632, and the seven tree levels take 181,956 together against 50,000.
  Through ``make synth-block`` on the small build the units stand at: ``ime_tree_lvl`` level 1 35,554 against 10,000 and a middle level 24,799
  (before its registered store ports); ``ime_ctr_cache`` 39,304 against 10,000 (hierarchy
  kept); ``ime_axi_slv`` 33,865 against 9,000; ``ime_aes`` 72,336 against 56,000;
  ``ime_ghash`` 33,613 against 30,000; ``ime_mem_mst`` 32,324 against 5,000;
  ``ime_recover`` 16,800 against 7,000; ``ime_pverify`` 10,550 against 4,000; ``ime_root``
  6,247 against 3,000; ``ime_line_dp`` 19,107 against 7,000; ``ime_reenc`` 7,338 against
  4,000.
- ``ime_csr``, ``ime_mode`` and the top's glue take 5,229 cells together in the last whole
  small build (2,646, 360 and 2,223), against 5,000.
- Four modules still have more than 600 lines of logic, not counting comments and blank
  lines: ``ime_mem_mst`` 697, ``ime_reenc`` 655, ``ime_tree_lvl`` 613 and
  ``ime_tree_lvl_store`` 610. ``ime_top`` has 877, nearly all of them instance connections.
- The large builds of ``ime_recover`` and ``ime_reenc`` have not been synthesized on their
  own, so their clock is checked only in the whole large build.
- ``ime_line_dp`` grew on the small build from 12,853 to 19,107 cells when its write side
  became one design for both builds. The registers that now drive the plaintext RAM, the
  fault line RAM and the line store's write pins, and a one-line skid stage that lets the
  store be read every cycle, add about 1,900 flip-flops. The large build's unit fell from
  81,108 to 44,954 cells.
- ``ime_mem_mst`` still carries whole lines on its ports. The 9:1 metadata request mux and
  line register, the 3:1 data write mux and line register and the shared answer buses
  remain, because the owner-side interface is not built. Its data-port readies depend on
  the intake queue's head, the write table and W ready through 24 to 25 levels of logic, and
  its per-port answer valids are decoded from a slot RAM's output.
- ``ime_pverify`` keeps an input register for each level pair's RAM write pins, eight 64-bit
  compares and a pool and queue per level, about 7,000 cells on the small build. Reaching
  4,000 needs the tree levels to compare and send a match bit, which changes their ports.
- ``ime_root`` keeps its root buffer in flops, because a release may pop several entries
  into the root register in one cycle and the root is needed the cycle after it.
- ``ime_aes`` keeps the round-key hold muxes (3,840 AO22 cells on the small build) and a
  9:1 request mux 512 bits wide, which its 640-bit hash port sets. With the flow's speed
  script in place of its area script, the unit grows from 72,336 to 98,923 cells.
- ``test-line-dp`` case ``test_close_pair`` fails on the small build. Two lines that finish
  one cycle apart share the single multiplier, and the second takes 13 cycles against the
  unit bench's budget of 10. At the top level this happens only when the beats of two lines
  interleave, and no top-level case measures that latency.
- The whole large build misses 480 MHz at the slow corner before placement by 826.5 ps on
  1,043 endpoints (``make synth-large``). Every failing path starts at the read data of
  the memory master's read-slot RAM, from which each port's answer valid is decoded, and
  ends in the answer paths of the tree levels, the counter cache, the line data path and
  ``ime_recover``. The run before missed by 3,680.7 ps, at the tree level's store pins,
  which now come from registers.
- The 14 S-box sets of ``ime_aes`` take about half of its cells, 204 to 272 cells an S-box
  against the 128 gates of the network. The flow's ABC area script maps with no delay
  target, so ABC copies shared gates of the network to cut depth. The same script with a
  delay target of one clock period gives 130 to 143 cells an S-box and 68,462 cells for the
  unit, still above its budget because of the round-key registers and their muxes. Keeping
  the S-box as its own module or keeping its nets did not help. The flow's script has not
  been changed.
- ``ime_ghash``'s two-level Karatsuba multiplier alone maps to about 24,300 cells, so the
  unit cannot reach 30,000 with its present request and power logic.
- ``ime_ctr_cache`` keeps the 512-bit overflow block in flops, because ``ime_reenc`` reads
  the old minors from the block handed over without a clock. Its 512-bit hash request,
  metadata request, update data path and answer queue keep it far above its budget, and
  getting near it needs beat-wide ports to ``ime_mem_mst`` and ``ime_aes`` on the small
  build. The chain's block RAM has its enables driven by logic.
- Hold slack of the reworked units is down to -30 ps before clock tree synthesis (tree level
  1), which matches a flop that drives a macro pin directly against the macro's 50 ps hold
  requirement. Inside the RAM wrappers, a RAM that spans more than one row of macros still
  decodes its row between the port register and the macro enables.
- Macro pins that are not yet driven straight from a flop: the host slave's reorder RAM
  (read address and enable from the beat decision, write enable from ``line_done``) and its
  write-buffer RAM (write port from the W gather and merge muxes, read port from a mux),
  the line data path's plaintext RAM read address (a mux, because a register would cost a
  cycle between back-to-back read results), the read side's line store write pins (from
  the memory response, because a register would delay reading a line that just arrived),
  ``ime_reenc``'s line store write pins and the read-data lane RAMs of
  ``ime_mem_mst_rdata`` (from a per-slot beat count).
- Random writes on the large build reach 0.0663 lines a cycle against the target of 0.07
  (``top_perf_random_write`` in ``test-top-large``, seed 1), with a mean counter-miss hold
  of 214.1 cycles. None of the 3,273 level-1 probes was answered off chip. The miss path's
  largest parts are memory (106 cycles) and the counter block's CMAC (80 cycles), and
  starting the CMAC header pass when the miss is issued is not built.
- ``top_shutdown_pf_worst`` fails on the large build. It does not reach its load: with
  ``pf_warn_ni`` falling as SHUTDOWN is written, only 10 of the 16 level-1-miss writes and
  14 of the 48 later writes reached memory in each of its five trials. Its drain now also
  exceeds the bound of 4,096 cycles (6,388 with the level-1 pin count, where all 48
  later writes reached memory), and the bench's
  ``drain_within_bound`` assertion stops it. The tree level's registered store ports add a cycle to every store read and two to
  an update chain, the counter cache's replays a cycle, and an AES request to an idle
  arbiter a cycle. On the sources before them its longest drain was 4,081 cycles, and with
  the counter cache's change alone 4,180. Its level-1 reads are held long before
  the drain, so the memory master's age rule for writes may make this state differ from
  one where the reads were recently issued.
- The small build's read latency is 16 cycles from the last memory beat to the first host
  beat, exactly the limit (``top_read_latency`` and ``top_read_latency_saturated`` in
  ``make top-small``).
- The reworked recovery and format are slower on the large build. ``top_sweep_speed`` in
  ``make top-large`` gives 0.189 lines a cycle for recovery at N = 4 and 0.245 for format,
  against 0.432 and 0.456 before. All trials of a line go out back to back through one AES
  request port, and GHASH and the write reads share the line-bank port. No limit applies.
- Random writes on the small build are at 0.0069 lines a cycle over the 16 MiB window and
  0.0033 over the whole region (``top_perf_random_write_16mib`` and
  ``top_perf_random_write_uniform`` in ``make top-small``), below the 0.0088 and 0.0050 of
  the sources before the first rework. No limit applies, and the cause has not been looked
  into.

Specification gaps
------------------

Each point below is left open by the interface specification. The top-level bench takes the
engine's present behaviour or the margin named.

- What a read of CTRL returns (the engine gives 0 without PSLVERR), and whether every access
  to an unlisted register address answers PSLVERR (the engine does so).
- The width of IDLE_CYCLES and the meaning of 0, and whether bits above the field of a
  REGION or STOP_LOSS write make the value out of range.
- An INCR burst that crosses a 4 KiB boundary is not among the illegal bursts answered
  SLVERR.
- When the W beats of a burst accepted ahead of its lines are taken, since the room that
  WREADY waits for is not defined. The specification also does not say that a write burst
  longer than the write limit can occur on the small build only.
- No bound on key expansion or on the rise of KEYS_READY after a key load (the bench waits
  4,000 cycles).
- No latency from a failed check to ``irq_o`` or to the refusal of new requests (the bench
  allows 16 cycles), and no cycle relation between an IRQ_STATUS bit and ``irq_o``.
- The cache set index of the tree levels (see below).
- Whether a memory error on a metadata write (a persist or a write-back) stops all later
  commits as a failed check does, and whether its fault address is the block index while a
  format's error gives address 0. The engine commits nothing after it, and the bench
  assumes the block index.
- The drain table gives BOOTING as "stop, commit nothing", while the text after it says that
  a boot in progress runs to its end and is then drained. The bench accepts either, and the
  engine committed nothing.
- Whether a line's increment stands after its data write gets SLVERR, so that the next read
  fails its tag check as a second fault. The bench assumes it does.
- Which fault is logged when several levels fail at once, as with a wrong tree key. The
  bench accepts ``FaultCounter`` or ``FaultNode``.
- An illegal burst that starts inside the region and runs past its end. The bench decides
  by the start address and avoids the case.
- Whether a request refused under a lock counts in FAULT_INFO, and whether KEYS_READY falls
  while a replacing key is expanded. The bench checks neither.

Other limits
------------

- ``top_drain_w_held_burst`` reaches a drain that waits for held W beats through the first
  three lines of a burst, whose increments are persisted before ``pf_warn_ni``. In every run
  the held line itself had not taken its increment and got SLVERR, so a line that takes its
  increment before its own W beats arrive is never seen.
- ``top_drain_l1_miss_worst`` drains in 3,981 cycles on the large build, 115 cycles inside the
  bound of 4,096. The tree level's registered store ports, the counter cache's replay
  cycle and the registered AES grant each added to it (3,853 before them).
- ``top_drain_full_credits`` holds all 16 miss credits with their level-1 reads unanswered
  and drains in 3,412 cycles on the large build. Only 2 of the 48 later writes reached
  memory while the reads were held, so the case does not show every update credit in use.
- No top-level case covers a memory error during a format, the fault count saturating at
  0xFFFF, or a wrong key at a recovery.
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
- The host slave's hazard table compares lines by a 12-bit tag, so lines a multiple of
  256 KiB apart wait for each other. This costs throughput only.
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
- The line data path's read side assumes that the GHASH read port takes a line in exactly
  four beats on the small build and one on the large build. The assertion
  ``check_leaves_as_told`` fires if that changes.
- The bench's performance monitor counts ``l1_probes_refused_on_chip`` from the raw level-1
  probe rather than the registered one that is answered, so that diagnostic figure
  overcounts. No check uses it.
- Mutant row 7 (the AES dispatch loop bound) is killed by the small build's AES bench only.
  The large build's four pipelines tolerate the extra window entry.
- The 12 response ports of ``ime_aes`` cost about 1,700 buffer cells, because the flow puts
  a buffer on each extra output port that one net drives.
- ``ime_reenc.sv`` has about 610 lines of logic outside its assertions, a little above the
  size at which a module is split. Its lock scan is the part to move out.
- A test binary left in the build folder from an earlier run was once reused by
  ``make test`` after its sources had changed, while ``make lint`` ran beside it. The cause
  was not found. A clean build folder, as CI uses, always builds the benches.
- ``.ci/run`` took 2,272 s in its last full run here, against the half hour aimed at.
  ``make test`` takes 1,351 s of it and ``make mutants`` 887 s.
