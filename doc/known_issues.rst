Known issues
============

Each line is one open issue and its reason. A line is removed when its issue is closed.
Top-level cases named here run in ``make test`` beside the passing cases and are reported
there without failing the run.

Features not built
------------------

- SymbiYosys proofs, the coverage target and ``make pnr`` are not built. The proofs that
  design review rows 2, 7 and S3 name (``fv_pop_in_order``, ``fv_write_reaches_root``,
  ``fv_drain_bound`` among them) are therefore missing, and those rows rest on simulation
  and the Murphi models alone.

Failing cases and missed targets
--------------------------------

- The whole small build has 1,209,809 standard cells against the target of under 200,000
  (``make synth-small``), and 1,170,843 in its smallest run, which missed timing. The
  seven tree levels take 634,682 of them, with their speculative buffers, chain queues,
  hash jobs and tags in flops, ``ime_mem_mst`` 123,376 and ``ime_aes`` 106,385, more than
  twice its budget of 47,000. The S-boxes of ``ime_aes`` are already the compact Boyar and
  Peralta network. Synthesis gives the breakdown by unit.
- The whole small build meets 480 MHz at the slow corner before placement by 15.5 ps only
  (``make synth-small``). The worst path runs from the read-data slot register of
  ``ime_mem_mst`` into the fault flags of the recovery line sweep, 47 levels. Placement
  adds wire delay, so layout may fail it, and ``make pnr`` is not built. Hold slack is
  -1.9 ps on 1,024 endpoints before clock tree synthesis, in both builds. Those endpoints
  have not been traced. The macro libraries ask for 50 ps of hold, which a flop that drives
  a macro pin directly can miss.
- The whole large build misses 480 MHz at the slow corner before placement by 3,490.3 ps,
  with 13,433 failing endpoints (``make synth-large``, run on the sources before the last
  changes to ``ime_tree_lvl`` and ``ime_axi_slv``). Its worst path ends in one gate that
  drives the read address of 128 node-store macros of tree level 1, which takes 4.1 ns of
  it, because synthesis put no buffer on that net. The other failing paths are not known,
  because the report lists the ten worst endpoints only, and all ten are such macro pins.
  The build has 2,989,420 standard cells, 241,355 flip-flops and 621 macros.
- ``u_mem_mst`` has 17,512 flip-flops in the small build, of 119,035, most of them in the
  two-entry buffers that register the ready of every metadata port. A one-entry register
  would save 5,040 of them (nine ports of 560 bits) at no cost on the small build's
  128-bit bus, but it halves the rate of a lone streaming port on the large build, so the
  buffers were kept on both builds.
- The small build's read latency is 16 cycles from the last memory beat to the first host
  beat, exactly the limit (``top_read_latency`` and ``top_read_latency_saturated`` in
  ``make top-small``). The registered read slot of ``ime_line_dp`` took the last cycle of
  margin.
- Random writes on the large build reach 0.0557 lines a cycle against the target of 0.07
  (``top_perf_random_write`` in ``make top-large``). Connecting the level-1 probe raised the
  figure from 0.0224 to 0.0557, and doubling the CMAC slots to 64 raised it to 0.0566 with no
  job waiting for a slot any more. It fell to 0.0554 when the tag arrays of levels 1 to 3
  moved into RAMs and the level-1 probe came to be answered a cycle later, and it has moved
  by a few thousandths with later changes. The bench counters show the 16 miss credits exhausted in
  55 percent of cycles, because the eight level-1 pin slots are full and refuse probes for
  nodes that are cached (3,413 of 5,300 probes). More pin slots, or one pin shared by every
  probe of a node, have not been tried. The architecture's performance section gives the
  breakdown.
- ``top_same_line_long`` (200,000 cycles of random same-line and same-block traffic) passes
  on both builds at seed 1, but it did not reproduce the hang that ``top_same_line`` showed
  on the large build before re-encryption was built (a line whose minor overflowed waited
  for a re-encryption that never came, and its write queue blocked a FIXED burst).
  ``top_same_line_overflow`` runs the same traffic over pages whose minors start near the
  top, and three or four pages are re-encrypted under it.

- Random writes on the small build fell slightly when write slots came to be held until the
  host takes the B, from 0.0162 to 0.0161 lines a cycle in ``top_perf_random_write`` and
  from 0.0089 to 0.0088 in ``top_perf_random_write_16mib`` (``make top-small``, seed 1
  before and after). A slot is now held about two cycles longer, from its line_done to the
  B handshake. The eight write slots of the small build seem to bound its rate, but this
  has not been confirmed. The large build's figures did not change.
- The longest drains measured are on the large build, 3,795 cycles in
  ``top_drain_l1_miss_worst``, where 16 chains that miss level 1 are live, and 3,717 in a
  power failure during an orderly shutdown (``top_shutdown_pf``), both in
  ``make top-large``. Both are within the 4,096-cycle bound but much closer to it than
  ``top_drain_worst`` and ``top_drain_worst_reenc`` (2,101). The shutdown case is not built
  to be the worst, so a shutdown drain may come closer still, and so may a drain with
  every update credit in use beside the 16 misses (see Other limits).

Specification gaps
------------------

- The specification gives no figure for how fast other pages must keep flowing during a
  re-encryption. ``top_reenc_throughput`` requires a quarter of the undisturbed read rate,
  which is the bench's own choice.
- After a lock in the middle of a re-encryption, lines already moved are under the new
  major while the stored counter block may still hold the old one. The specification does
  not say what the record and the next recovery do in that case.
- The specification does not say whether the CLOSED commit of a recovery waits for the B
  responses of the written-back counters and nodes. The cases check memory only once the
  memory port is idle.
- The specification counts a write line in flight until the host takes its burst's B, which
  a burst with more lines than the write limit cannot meet. The host slave holds a line's
  slot until the B only if the line finishes after the last W beat of its burst, and frees
  it at once otherwise, so a multi-line burst with slow W beats can have more lines issued
  and unanswered than the limit. The limit cases use one-line bursts only.
- A full-line write takes its increment when its counter is known, which may come before
  all of its W beats. The drain rule answers SLVERR for a line still waiting for W data,
  and the specification should say which of the two wins when both hold.

- The drain allowance of a re-encryption holds while it wins at least one AES grant in
  four. The specification does not say whether that means a quarter of all grants or a
  quarter of the cycles in which a pipeline has room, and ``test-reenc`` uses the second.
  Under the first, a page's 128 jobs on the small build's single pipeline take about 2,560
  cycles, above the 1,536 allowed.

- The specification bounds the lines in flight but not the addresses the host port may
  accept ahead of them before their lines are split off. With one-line bursts it accepts
  five reads and three writes beyond the limits on both builds (37 and 11 small, 133 and 67
  large, ``top_limit_reads`` and ``top_limit_writes``). An interconnect that counts
  outstanding transactions needs that bound. The limit cases check the lines issued to
  memory instead.
- The specification does not say when a line stops counting toward the limits. The limit
  cases take the handshake of its last R beat or of its B, from the rule that a stalled
  RREADY or BREADY holds slots.

Other limits
------------

- The drain bound counts 1,024 cycles (large) and 1,536 (small) for one re-encryption while
  re-encryption wins one AES grant in four. ``test-reenc`` checks every page under that
  share with memory answering within 128 cycles, backpressure included, and the longest
  takes 797 cycles (large) and 1,316 (small). The class arbiter does not guarantee the
  share, which falls to one grant in thirteen with read pads, write pads and hashes all
  requesting. In ``top_drain_worst_reenc`` re-encryption won about half the grants, and the
  drains took 2,101 cycles (large) and 1,848 (small) in ``make top-large`` and
  ``make top-small``.
- No case drains with every update credit in use while every miss credit is held by a
  chain that has not passed level 1, the worst case that the drain bound reasons about. In
  ``top_drain_worst_large`` the 16 misses and 7 other lines are in memory when
  ``pf_warn_ni`` falls (23 of 64 credits, seeds 1 to 3), because memory answers the misses'
  level-1 reads about 100 cycles after they leave and the cached writes behind them reach
  memory more slowly than that. ``top_drain_worst`` reaches the credits' worth of lines in
  memory, but most of its chains run on cached counter blocks and level-1 nodes.
- ``make test`` runs the top-level cases at seed 1 only. ``top_smoke`` and seven more cases
  pass with ``TB_TOP_SEED`` 1 to 8 on both builds, and so does ``top_reenc_pf_points``,
  which failed on the large build at seeds 2, 4 and 5 before the drain waited for the host's
  B responses. The drain cases
  ``top_drain_l1_miss_worst`` and ``top_drain_worst_large`` pass at seeds 1 to 3. No other
  case has been run at another seed.
- The fill rounds of ``top_stress_fill_release`` do not check how many lines the engine
  takes before it refuses. They printed 12 to 21 read lines and 10 to 20 write lines
  accepted. The limits themselves are checked by the ``top_limit_`` cases.
- No case holds BREADY low or holds back the W beats of an accepted burst during a drain,
  which the specification says delays ``drain_done_o`` by as long.
- No case boots after a drain while locked. ``top_pf_while_locked`` and
  ``top_stress_tamper_node`` check the record that the drain leaves.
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
- ``ime_recover`` writes format pads into one RAM bank per counter index and relies on
  ``ime_aes`` returning at most one Ctr5 block of each index a cycle, which its issue order
  guarantees today. An assertion checks it.
- A write refused under lock or in a drain after its level-1 probe found the node on chip
  leaves that pin taken at level 1 until reset. Neither state is followed by a write-back,
  so nothing waits for it, but it holds an entry of the pin table.
- ``ime_mem_mst`` holds a metadata write while a read of its address is in flight, from the
  read's grant until its line returns, and the held write also holds the other ports'
  writes for up to one read latency.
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
- No case makes the engine hold RREADY or BREADY low toward memory, and the bench's cover
  points ``mem_r_stalled_by_engine`` and ``mem_b_stalled_by_engine`` are not hit on either
  build.
- The early-release search in ime_pverify (the oldest trusted chain behind the head) is the
  deepest logic left in the verifier, 55 two-input levels in a generic Yosys mapping. No
  path of ``ime_pverify`` is among the ten worst of the last whole small run, but its own
  worst slack was not extracted. A cycle-by-cycle
  comparison of the old and new verifier on random records, run once outside the
  repository, is the only check of several mismatches in one cycle, because no top-level
  case drives that.
- ``.ci/run`` takes about 25 minutes here (1,522 s), against the ten minutes aimed at.
  ``make test`` takes 830 s of it, mostly bench builds and the two top-level builds, and
  ``make mutants``, which runs after it, 692 s.
