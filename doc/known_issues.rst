Known issues
============

Each line is one open issue and its reason. A line is removed when its issue is closed.
A top-level check named here is listed in the Makefile as a known miss of its case
(``case:check``) and reported as a ``MISS`` line, and every other check of that case still
fails the run. A unit bench case named here runs and is reported without failing its
target.

Features not built
------------------

- Layout is built for single units only (``make pnr``). No whole build has been placed or
  routed, because the small build alone has 451,270 cells, and only ``ime_root`` of the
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
  gate-reset`` passes on the netlist of the last whole small build.
- The level-1 pin counts beside the cache tags are kept in flip-flops, 1,280 on the small
  build's level 1 (256 lines of 5 bits) and 14,336 on the large build's (2,048 lines of 7
  bits), with a write multiplexer for each line and six read multiplexers over all lines.
  Their changes are applied a cycle late to one line each, which took ``make synth-block
  BLOCK=ime_tree_lvl CFG=small LEVEL=1`` from 62,264 cells and +378.8 ps at 32 levels to
  53,853 cells and +449.8 ps at 14 levels, but the small level 1 is still about 15,000
  cells above its size before the counts (38,728 with ``SYN_HIERARCHY=1``, now 56,050).
  Keeping the counts in a RAM would remove most of it. On the formal configuration, whose
  2-bit counts the tree bench overruns by raising the update credits to 16, about 17 probes
  a seed of a cached node are still answered off chip.
- ``rtl/ime_tree_lvl.sv`` still holds 625 lines of logic, above the house limit of about
  600, after its central operation choice moved into ``ime_tree_lvl_op``. Most of what is
  left is the wiring of its eight submodules and the types they share. The node store
  (``ime_tree_lvl_store``) is at 565 after its victim choice and flush sweep moved out.
- Metadata still moves one node or counter block per request between ``ime_mem_mst`` and its
  owners. The four-beat transfer of the small build, with each beat written into its RAM
  row as it arrives, is not built, and neither is the owner-side interface that would let
  ``ime_mem_mst`` read write data from the owner's RAM as the bus takes it.
- Three counterexamples of the level pipeline model have no test of their own. No tree
  bench or top-level case lands an update in each cycle of a hash job's row reads (design
  review row R7), because the design reads a node in one store read and the small build's
  four-cycle job read is not built. ``pipe_pin_apply`` and ``pipe_grant_yields`` drive the
  earlier forms of their cases, not a speculative write whose copy reads a row that a pop
  evicts, nor two trusted writes to a cached node with the hash port granted between them.
- No closed proof shows that ``ime_ctr_cache`` raises the minor exactly once for each
  LineWrite it takes. ``fv_minor_once`` is built but does not close. Its first counter for
  a write now comes at cycle 31, bounded checking with ABC reaches cycle 23 in 300 s, and
  PDR gave no result in about 45 minutes, so ``make formal`` does not run it.
  ``fv_minor_step``, ``fv_minor_pipe`` and ``fv_minor_admit`` prove, without a bound, the
  store's share: each write answered in the fourth stage raises the addressed minor of its
  row by exactly one, and that row is the newest one. That each LineWrite reaches that
  stage as an answered write exactly once (MSHRs, waiting lists, replays, overflow parking)
  and that a persisted block carries every increment are not proved. Their checkers are
  bound in the proofs only, not in the unit or top-level benches. The fourth stage parks a
  write only at the configured top minor, so it relies on the fetch store never holding a
  larger minor, which rests on the tree's check of a fetched block and is not proved. The
  host slave's share is proved only to 14 cycles (``fv_axi_slv_once``). They reach no write
  burst that closes after its LineWrite, so a missing LineWrite is caught only in
  simulation. Both checkers run in their unit benches and in both top-level builds.
- The minor-once checkers leave out INCR write bursts that cross a 4 KiB boundary, whose
  lines the interface specification wraps within the starting page. ``fv_axi_slv_once``
  assumes no such burst, and ``ime_axi_slv_props`` stops checking at the first one, so
  their line requests are checked only by the top-level bench's reference model.
- The proof over the metadata path from level 0 to the root (``fv_meta_path``) is bounded
  at 14 cycles, which covers start-up and the first fetches but no answered write. Its tasks
  ``reach`` and ``drain`` reach no root update and no finished drain within 22 cycles and
  are not run by ``make formal``. Both new proofs start RAM and FIFO storage at zero. The
  drain bound over the whole path is checked in simulation only, by ``ime_path_props``.

Failing cases and missed targets
--------------------------------

- The small build's cell target of under 200,000 is missed. The last whole small build has
  451,270 standard cells and meets 480 MHz by 11.6 ps (``make synth-small``). Its largest
  units are ``u_aes`` 62,718, tree level 1 56,565, ``u_mem_mst`` 36,813, ``u_ctr_cache``
  36,739, ``u_axi_slv`` 30,935 and ``u_ghash`` 28,919, and the seven tree levels take
  189,630 together against 50,000. What holds the units above their budgets is mostly the
  whole-line ports of the small build (a node, counter block, line or CMAC message moves as
  one 512-bit value between units), which the four-beat transfer would remove.
  Through ``make synth-block`` on the small build the units stand at: ``ime_tree_lvl``
  level 1 53,037 against 10,000 and level 4 23,676; ``ime_ctr_cache`` 36,191 against
  10,000; ``ime_axi_slv`` 33,865 against 9,000 (hierarchy kept); ``ime_aes`` 62,692
  against 56,000; ``ime_mem_mst`` 38,049 against 5,000; ``ime_recover`` 16,800 against
  7,000; ``ime_pverify`` 10,795 against 4,000; ``ime_root`` 5,273 against 3,000;
  ``ime_line_dp`` 19,107 against 7,000; ``ime_reenc`` 8,498 against 4,000, of which its
  re-reads of failed lines take 1,132.
- ``ime_csr``, ``ime_mode`` and the top's glue take 5,009 cells together in the last whole
  small build (2,492, 304 and 2,213), against 5,000.
- Four modules have more than 600 lines, not counting blank lines and lines that hold only
  a comment: ``ime_ctr_cache`` 719, ``ime_reenc`` 649, ``ime_tree_lvl`` 625 and
  ``ime_aes`` 605. ``ime_top`` has 909, nearly all of them instance connections.
- The large build of ``ime_recover`` has not been synthesized on its own, so its clock is
  checked only in the whole large build.
- ``ime_line_dp`` grew on the small build from 12,853 to 19,107 cells when its write side
  became one design for both builds. The registers that now drive the plaintext RAM, the
  fault line RAM and the line store's write pins, and a one-line skid stage that lets the
  store be read every cycle, add about 1,900 flip-flops. The large build's unit fell from
  81,108 to 44,954 cells.
- ``ime_mem_mst`` still carries whole lines on its ports. The 9:1 metadata request mux and
  line register, the 3:1 data write mux and line register and the shared data answer bus
  remain, because the owner-side interface is not built. Its data-port readies depend on
  the intake queue's head, the write table and W ready through 25 to 28 levels of logic. On
  the small build the read lines of the answer buses come straight from the lane RAMs of
  the read-data gather, and a metadata answer passes one 2:1 mux (the write answer's index
  and tag) on its way out. Each metadata port has its own answer and its own tag register.
  Giving each port its own read ID range took the small unit from 32,324 to 34,966 cells
  (``make synth-block BLOCK=ime_mem_mst CFG=small``), because it has 170 read slots where
  the shared pools had 72, each with its beat count, error flag and busy flag. A metadata
  answer for each port then took it to 38,049 cells (49,281 on the large build), of which
  4,302 are buffers in front of the nine answer ports, because every port's copy of the
  line's data bits leaves the unit on its own output.
- ``ime_recover_tree`` writes a fetched block into its bank RAMs straight from the metadata
  answer, with no register between. The bank write address is the answer's tag through the
  answer's tag mux in ``ime_mem_mst`` and the fill-or-entry mux of the unit, the write
  enables are the answer's valid and write flag through an OR, and the write data comes
  from the read-data gather (its lane RAMs on the small build) through the same two muxes.
  These macro pins are therefore driven by logic that starts in another unit. Registering
  the fill costs a cycle on every recovery fill and has not been done.
- ``ime_pverify`` keeps an input register for each level pair's RAM write pins, eight 64-bit
  compares and a pool and queue per level, about 7,000 cells on the small build. Reaching
  4,000 needs the tree levels to compare and send a match bit, which changes their ports.
- ``ime_root`` keeps its root buffer in flops, because a release may pop several entries
  into the root register in one cycle and the root is needed the cycle after it.
- ``ime_aes`` keeps a 9:1 request mux 512 bits wide, which its 640-bit hash port sets. With
  the flow's speed script in place of the area script, the unit grew from 72,336 to 98,923
  cells (before the clock gates and our area script).
- The key schedule's state and held key (256 bits each) and the two E_K(0) registers of
  ``ime_aes_keyexp`` keep their hold multiplexers. The schedule state and held key load in
  the cycle the key arrives, and ``ime_csr`` decodes the key's valid in that same cycle, so
  a clock gate with its enable from a flop would need a cycle and a 256-bit staging
  register.
- The netlist with clock gates has been through ``make gate-reset`` (it passes on the last
  small build), but not through ``make gate-test`` or layout. Clock-tree synthesis must
  balance the eight gated branches of the two units.
- The read rule of the interface specification (Limits and flow control) holds with no
  allowance for other lines, except that a read behind two failed read-side lines that
  each meet a failed write at the host slave can be offered one cycle later. The offer time
  (12 cycles on both builds) and the wait of a line for lines ahead of it are argued stage
  by stage from the RTL, not proved. No top-level case puts a line's pads one to four
  cycles late, which is where the premise's slack goes, and that path is reached only in
  ``test-line-dp``. A line that finds the plaintext queue full also waits in the arrival
  queue, which is argued not to happen at the premise, not proved.
- A read line's partial tag starts again at the beat its slot's counter numbers 0 and is
  answered at RLAST, so a burst with more or fewer beats than a line fails its check,
  because the released line is the one the memory master gathered from those same
  counted beats. That is read from the RTL, and no case sends a surplus or short burst.
  Such a burst is reported as a tag failure, not as a memory error, and the interface
  specification's Memory port section says nothing of it.
- Read beats win the GHASH multipliers in every cycle, so in a drain up to 128 beats of
  reads already in flight on the small build go ahead of the writes that hold increments
  and of a moving page. The drain bound's terms do not count multiplier time.
- Whether lines that missed the counter cache can all be released to the check together
  when their chain passes, and then hold a counter-hit line, was not checked in the RTL.
  Every read-rule case ran with no counter misses among its measured lines.
- The read rule is measured on lines answered OKAY. Under a lock the lines in flight are
  answered SLVERR, and no case measures how soon.
- The memory premise of the read rule (75 cycles large, 80 small) is a derived worst case
  that no case reaches. On the large build it is loose, because it lets every pipeline be
  full of first passes at once, which one grant a cycle rules out.
- Waiting lines are read from the line store in arrival order, so with a memory faster
  than the premise a line late for its pads holds up every line that arrived after it. In
  ``test-line-dp``, whose memory answers in 2 to 120 cycles, the large build's mean read
  latency rose from 12 to 14 cycles to 25 to 28 (the small build's fell from 15 to 11 or
  12). The top-level cases all run memory at or above the premise.
- The read check costs the large build cells: ``ime_line_dp`` grew by 1,008 cells (its
  192-entry arrival queue is in flops) and ``ime_mem_mst`` by 2,135, in ``make
  synth-block`` runs. The host slave keeps a partial write's 512-bit read data in flops for
  the cycle before its merge, a wide value outside a RAM.
- The whole large build misses 480 MHz at the slow corner before placement (``make
  synth-large``). Its best run of this round missed by 220.2 ps on 31 endpoints, all in
  tree levels 1 to 3 (the set decode of the tag flops on the victim's path), before the
  level-1 pin counts. The last finished run missed by 694.2 ps on 15,549 endpoints, at the
  pin counts of level 1 and on the memory master's answer ID. Both were fixed for the small
  build after it, and the run on those sources did not finish its level-1 job in 45
  minutes, so the large build's clock on the final sources is not known. The level-1 pin
  counts of the large build are 2,048 lines of 7 bits in flip-flops, with read multiplexers
  over all of them, which also makes that job slow.
- Every run maps with our ABC area script, which takes the clock period as its delay
  target. ABC then maps each unit of a whole build as if its inputs arrived at the clock
  edge, so a path through two units can be mapped loosely in both. On the same sources the
  small build had 451,125 cells and -51.1 ps with our script against 510,578 cells and
  +237.4 ps with the flow's (``make synth-small``). The failing path ran from the register
  block's region size through ``ime_recover`` and ``ime_aes``, and ``ime_recover`` now keeps
  its own copy of the region size.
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
  (``top_perf_random_write`` in ``make top-large``, known miss ``write_rate``), with a mean counter-miss fill latency
  of 214.1 cycles and a peak of 295 (``mshr_fill_latency_mean`` and ``_peak``). The drain
  bound takes the large build's miss credits from 16 to 8, one level-1 miss a speculative
  buffer entry, and the level-1 pin counts keep writes whose node is on chip from taking
  one (0.0352 with 8 miss credits and no counts, 0.0518 with 16). What holds the figure is
  the counter-miss path, whose largest parts are memory (about 106 cycles) and the counter
  block's CMAC (about 80 cycles). Starting the CMAC header pass when the miss is issued,
  and handing the filled row to the cache by pointer, are not built.
- ``top_drain_full_credits`` and ``top_shutdown_pf_worst`` miss their load premise on
  both builds (known miss ``drain_load``). They do not reach every update credit, miss
  credit, MSHR and write slot in use when ``pf_warn_ni`` falls. The later hot writes never
  reach memory while the level-1 reads of the misses are held, and in a trial with the
  misses sent first only about 8 chains queued behind them before increments stopped.
  Each case prints the load it reached (``MEASURED drain_load``), which on the large build
  is at best 8 of 64 update credits, all 8 miss credits, all 16 MSHRs and 24 of 64 write
  slots. The drain-cost limit of 4,400 passes is smaller than what every credit, miss
  credit and MSHR would owe together (about 4,700), so that load cannot be reached as
  specified, and the specification does not say which load bounds the drain. Every other
  check of the two cases (bound, margin, memory premise, status, record and data) fails the
  run. ``top_drain_path_backlog`` reaches every update credit on one tree path.
- Random writes over a 16 MiB window at seed 1 are 0.0794 lines a cycle on the large build
  and 0.0068 on the small one (``top_perf_random_write_16mib`` in ``make top-large`` and
  ``make top-small``), against 0.0797 and 0.0069 before the fold into full buffers and the
  counter cache's chain slots held until release. On the small build seeds 2 and 3 give
  0.0071 and 0.0067, against 0.0070 and 0.0065 before, and the large build has not been run
  at other seeds, so the change has not been told apart from the spread of the stimulus.
- ``make synth-block BLOCK=ime_ctr_cache`` meets 480 MHz by only 53.3 ps on the small build
  and 28.7 ps on the large one. The worst path of both runs from the input ``lock_i`` to
  the output ``req_ready_o`` through 26 and 29 levels of the issue stage, which takes a page
  commit under lock. The flop-to-flop slack is +728.7 and +483.7 ps.
- When ``pf_warn_ni`` falls during a shutdown, the tree levels stop their flush sweeps and
  the counter cache its sweep, and a step already taken still lands. In
  ``top_shutdown_pf_worst`` the drain fell from 3,666 to 1,984 cycles on the large build.
  The bench prints how many metadata writes were issued after ``pf_warn_ni`` but does not
  check it.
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

No point of the interface specification is known to be left open. Decided points that
the engine does not meet are listed under Failing cases and missed targets.

Other limits
------------

- The drain bound's term for chains that wait at a node whose job is out (260 cycles large,
  290 small) follows from versions on one path climbing one job a level apart, so the last
  chain waits a whole level only once. That is argued, not proved. Where chains from
  different children meet a job out at every level, the term could reach one level a
  level, which gives a bound of 4,324 cycles large and 4,136 small, above 4,096. No case
  has shown such a drain, and the longest measured is under 3,000 cycles.
- The counter cache holds each chain slot until the verifier releases its chain, which
  keeps new chains inside the verifier's window on the shipped builds, where the chain
  slots equal the window (128 large, 32 small). The formal configuration has 16 chain
  slots against a window of 4, so the rule does not hold there.
- Software that resets the engine soon after the fault interrupt cannot tell from the
  registers whether the lock's CLOSED record has been committed or whether none will come
  (after a metadata failure or a given-up page). Waiting for RECORD_SEQ to change covers the first case only.

- Every line of a moving page is read once more after a failed check, but only once. A
  bus fault that hits both reads of one line is taken as a bad line in memory, so the page
  is given up, no record follows, and the next boot locks with ``FaultOpenRecord``. The
  region must then be formatted, and its data is lost although memory holds it intact.
- A FORMAT while the region is locked in RUNNING right after a given-up page is meant to
  commit its own FORMATTING and CLOSED records under the next generation, past the bar on
  every other record. No case runs it. After a failed counter-block or node check the
  format waits for chains that never end, as before.
- The fault log reports only a page's first failed check. A line that fails its second read
  and gives the page up is not reported, and no register shows that the page was given up,
  so software cannot tell a given-up page, after which no record will come, from a lock
  whose CLOSED record is still on its way.
- After a failed counter-block or node check or a given-up page, ``drain_done_o`` may rise
  before a page write already offered to memory has its B, because that drain waits for the writes that hold
  increments and for metadata writes. This was found by reading the specification and was
  not checked in the RTL or by a case.
- A page whose every line fails its check once is derived to end within about 800 cycles on
  the large build and about 1,930 on the small build (interface specification,
  Re-encryption), beyond the 1,536 cycles of a page whose lines pass. The small figure
  takes its 21 cycles a line partly from a measurement, not from the stage timing alone.
  ``test-reenc`` measures at most 1,002 and 1,504 cycles over seeds 1 to 12 (970 and 1,472
  at seed 5, which ``make test`` runs), with one AES grant in four and memory at 128 cycles.
  Its GHASH model takes a job every cycle on both builds, while the small build's one
  multiplier takes four beats a job, so its small figures fall short of the small build's
  own. A copy of the bench with a four-beat GHASH model, not kept, gave 1,773 cycles.
- A ``pf_warn_ni`` within a few cycles of a lock during a shutdown's write-backs may let a
  write-back already taken by a tree level reach memory after ``drain_done_o``, because
  the drain after a metadata failure waits for the metadata writes already issued but not
  for the write-backs to stop. No case reaches that cycle.
- A ``pf_warn_ni`` while the shutdown's CLEAN or CLOSED commit is offered to the record
  port withdraws the request, against the rule that a request is held until it is
  transferred (the assertion ``commit_stable``). No case reaches that cycle.
- The lock's CLOSED record may be committed after a chain has ended and before its check
  has been judged in ``ime_pverify``, so the record's root need not hold that chain's
  update. With honest memory a reset before the chain passes then makes the next recovery
  fail with ``FaultRoot`` and loses an acknowledged write. If the chain's check fails
  after the record, and memory puts back the written line and its counter block before
  the next boot, recovery passes at the old minor and the next write of the line uses
  the same IV again. A page committed under lock is exposed the same way, because the
  record waits for its chain to end, not to pass. Committing a CLOSED record only when
  every started chain has passed would close it. This was found by reasoning from the
  specification, and no case runs it.
- An increment that waits for the OPEN record and the page it hands over are kept from
  an idle CLOSED commit only by the counter cache's pending and idle flags and the
  re-encryption busy flag, read from the RTL. No case runs IDLE_CYCLES at 0 with a single
  overflowing write right after an idle commit.
- A START written in the cycle in which ``pf_warn_ni`` is first sampled low in STOPPED
  sends the engine to HALTED, and ``ime_root`` still reads both record slots. Nothing is
  committed.
- A failed chain's fault is reported once no lower pair of that chain is open in
  ``ime_pverify``, and the counter cache holds its waiting lists until then. That every
  announced pair compares, under lock as well, is checked by simulation assertions and
  not proved. If one never did, the fault would not be logged and those requests would
  wait until reset.
- ``top_drain_path_backlog`` fills the path's speculative buffers by holding one
  counter-block read for 3,000 cycles while writes go to a hot page, which depends on
  timing. On the small build at seed 2 its second round does not become speculative (7 of
  16 credits) and its third does. Writes to three pages under one node from a clean boot,
  without that step, merge at level 1 and hold 9 of 64 credits at the fall.
- Once, in a variant of the backlog case's first step that is not in the bench (a hold of
  1,500 cycles and 80 writes, large build), ``ime_root_props`` reported a released chain
  that did not reach the root. It was not seen again and has not been analysed.
- ``top_shutdown_pf_worst`` checks the record and memory after each drain, but not the
  response of each write line in flight, which only ``top_drain_full_credits`` checks.
- Other known lists do less than the top-level and tree lists. ``COVERAGE_KNOWN`` and ``dv/coverage/unhit_cover.tsv`` (both empty) do not fail when a
  listed figure is met or a listed cover point is hit. A waived mutant row that survives
  counts as skipped whatever the cause, so its waiver would also hide a time-out, a failed
  build or a line that has gone.

- ``top_drain_w_held_burst`` reaches a drain that waits for held W beats through the first
  three lines of a burst, whose increments are persisted before ``pf_warn_ni``. In every run
  the held line itself had not taken its increment and got SLVERR, so a line that takes its
  increment before its own W beats arrive is never seen.
- The drain bound's per-level figures (100 cycles large, 110 small) and the climb of a
  level-1 miss through every level below the top node are estimates, checked only against
  the measured drains.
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
- The host slave's hazard table compares lines by a 12-bit tag, so lines a multiple of
  256 KiB apart wait for each other. This costs throughput only.
- A host read of a page under re-encryption waits until its line has moved, and a waiting
  stream head holds the requests behind it.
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
- Mutant row 7 (the AES dispatch loop bound) is killed by the small build's AES bench only.
  The large build's four pipelines tolerate the extra window entry.
- The 12 response ports of ``ime_aes`` cost about 1,700 buffer cells, because the flow puts
  a buffer on each extra output port that one net drives.
- A test binary left in the build folder from an earlier run was once reused by
  ``make test`` after its sources had changed, while ``make lint`` ran beside it. The cause
  was not found. A clean build folder, as CI uses, always builds the benches.
- ``make test-top-large`` and ``test-top-small`` read the bench's RTL list from
  ``build/ime.f`` before they bring it up to date. After a checkout that removes an RTL
  file named there, make finds no rule for the missing file, builds nothing and runs the
  old bench binary. Deleting ``build/ime.f`` forces the rebuild.
- A top-level case gives other figures when it runs after other cases in one process
  than when it runs alone (35 against 38 cycles in ``top_read_latency_loaded`` at one
  seed). The host, memory and record-port models draw random numbers in every cycle out of
  reset, also between one case's set-up and its own reset, and the record port's stall
  count is not reset between cases. ``make test`` runs every case in a process of its
  own, so its runs repeat.
- ``top_read_latency_loaded_16mib`` keeps about 12 percent of its writes on the other pages
  on the small build and 43 percent on the large build, and the large build's pipelines
  hash about a fifth of the time in it. No load was found that keeps the large build's
  pipelines busier with hashes while reads are measured.
- ``top_reenc_bus_fault_spread`` drew the same first line at seeds 3, 4 and 5. How the
  case seed reaches its draws was not looked into.
