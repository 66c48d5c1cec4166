Known issues
============

Each line is one open issue and its reason. A line is removed when its issue is closed.
Top-level cases named here run in ``make test`` beside the passing cases and are reported
there without failing the run.

Features not built
------------------

- SymbiYosys proofs, the coverage target and ``make pnr`` are not built.
- The whole large build has no synthesis result. Its last run stopped on the flow's memory
  check, because tree-level tags were flops; they are now RAMs and a Yosys memory pass finds
  no memory over 4,096 bits, but the flow has not been run again.

Failing cases and missed targets
--------------------------------

- The whole small build has 1,174,348 standard cells against the target of under 200,000
  (``make synth-small``). The seven tree levels take about 645,000 of them, with their
  speculative buffers, chain queues, hash jobs and tags in flops, and ``ime_aes`` 108,000.
  Synthesis gives the breakdown by unit.
- The whole small build misses 480 MHz at the slow corner before placement by 825.5 ps,
  with 39,781 failing endpoints (``make synth-small``). The worst path runs in tree level 1
  from the speculative buffer's head through the victim choice to the node store's write
  address, 62 levels. The mismatch selection of ``ime_pverify``, which was 2,869.7 ps short
  before, has been pipelined. In the first whole run the next paths after the verifier ran
  in tree levels 1 and 3 and from ``ime_mem_mst`` and ``ime_ctr_cache`` into
  ``ime_recover`` (-577.9 ps). No path has been fixed by registering a handshake between
  units yet.
- Random writes on the large build reach 0.0554 lines a cycle against the target of 0.07
  (``top_perf_random_write`` in ``make top-large``). Connecting the level-1 probe raised the
  figure from 0.0224 to 0.0557, and doubling the CMAC slots to 64 raised it to 0.0566 with no
  job waiting for a slot any more. It fell to 0.0554 when the tag arrays of levels 1 to 3
  moved into RAMs and the level-1 probe came to be answered a cycle later. The bench counters show the 16 miss credits exhausted in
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

- ``top_perf_random_write_16mib`` fell slightly after the tag arrays of tree levels 1 to 3
  of the large build moved into RAMs (large 0.0674 to 0.0669 lines a cycle, small 0.0092 to
  0.0088, measured on the same seed before and after). The level-1 probe is now answered
  from the tags of the cycle after it arrives, which is the suspected cause but has not been
  confirmed.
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
  takes 759 cycles (large) and 1,281 (small). The class arbiter does not guarantee the
  share, which falls to one grant in thirteen with read pads, write pads and hashes all
  requesting. In ``top_drain_worst_reenc`` re-encryption won about half the grants, and the
  drains took 2,100 cycles (large) and 1,865 (small).
- No case drains with every update credit in use while every miss credit is held by a
  chain that has not passed level 1, the worst case that the drain bound reasons about. In
  ``top_drain_worst_large`` the 16 misses and 7 other lines are in memory when
  ``pf_warn_ni`` falls (23 of 64 credits, seeds 1 to 3), because memory answers the misses'
  level-1 reads about 100 cycles after they leave and the cached writes behind them reach
  memory more slowly than that. ``top_drain_worst`` reaches the credits' worth of lines in
  memory, but most of its chains run on cached counter blocks and level-1 nodes.
- ``make test`` runs the top-level cases at seed 1 only. ``top_smoke`` and seven more cases
  pass with ``TB_TOP_SEED`` 1 to 8 on both builds.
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
- During SHUTTING_DOWN the engine does not wait for write lines whose W data has not
  arrived. Such a line could still be issued after the flush and before the CLEAN commit.
- A write waiting on its line stops W beats for every line once the host slave's write
  queue is full. The specification allows it, but it costs throughput.
- ``ime_line_dp`` in the small build builds write lines one at a time from a row RAM. Its
  unit bench reaches 0.100 lines a cycle of back-to-back writes against a 4-cycle memory,
  where the former flop staging reached 0.118. The top-level write figures did not change.
- On the small build, two lines that finish one cycle apart can wait up to four more
  cycles for the single multiplier. No test checks the read budget in that case.
- ``ime_rr_arb`` computes its grant with a carry chain across all requesters. It has not
  been timed at wide N, and ``ime_axi_slv`` uses its own picker instead.
- The bench's performance monitor counts ``l1_probes_refused_on_chip`` from the raw level-1
  probe rather than the registered one that is answered, so that diagnostic figure
  overcounts. No check uses it.
- The tag RAM read address of a tree level depends on the cycle's operation through the
  next-state logic (the submit slot search among them), a path that has not been timed at
  480 MHz because no whole large build has been synthesized.
- The early-release search in ime_pverify (the oldest trusted chain behind the head) is the
  deepest logic left in the verifier, 55 two-input levels in a generic Yosys mapping. The
  third whole run put the worst path elsewhere, but the verifier's own worst slack was not
  extracted from it. A cycle-by-cycle
  comparison of the old and new verifier on random records, run once outside the
  repository, is the only check of several mismatches in one cycle, because no top-level
  case drives that.
- ``.ci/run`` takes about 40 minutes here (2,417 s, with synthesis runs beside it), against
  the ten minutes aimed at. ``make test`` takes 1,202 s of it, mostly bench builds and the
  two top-level builds, and ``make mutants``, which runs after it, 1,214 s.
