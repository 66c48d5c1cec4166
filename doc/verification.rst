Top-level verification
======================

The top-level testbench drives ``ime_top_large`` and ``ime_top_small`` from the outside
only. Every port of the engine is connected to a behavioral model: a host AXI4 master, a
persistent memory behind the memory port, the non-volatile record port, the key source,
an APB4 master, and the power-fail input. A transaction-level reference model, written
from the interface specification without reference to the RTL, predicts every response,
the memory image the engine must leave and the root. Where the model and the RTL
disagree, the specification decides which one is fixed.

The bench is plain SystemVerilog classes driven through one interface (``ime_tb_if``).
The same sources build both configurations, and ``IME_TB_SMALL`` selects the small one.
Every class changes its outputs at the falling clock edge and samples handshakes one time
unit later, so all models see the values of the next rising edge without races.

Bench structure
---------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - File
     - Contents
   * - ``ime_tb_base_pkg.sv``
     - Build selection, bus types, the cycle count, error counting, a seeded random
       source (splitmix64) and the named cover counters
   * - ``ime_tb_crypto.svh``
     - AES-256, the GF(2^128) multiply in GCM bit order, the line encryption and tag, and
       CMAC with K1, written from FIPS 197, SP 800-38D and SP 800-38B
   * - ``ime_tb_image.svh``
     - The sparse preformatted image builder
   * - ``ime_tb_model.svh``
     - The reference model: plaintext image, counters, tree, root, IV record
   * - ``ime_tb_txn.svh``, ``ime_tb_host.svh``
     - Host bursts and the host AXI4 master
   * - ``ime_tb_store.svh``, ``ime_tb_mem.svh``
     - Sparse memory with tamper hooks, the memory AXI4 slave, the record slots
   * - ``ime_tb_ctl.svh``
     - APB4 master, key source and record port model
   * - ``ime_tb_env.svh``, ``ime_tb_tests.svh``, ``ime_tb_tests_*.svh``
     - Start sequences, traffic, end-of-test checks, and the test cases
   * - ``run_top.sh``
     - Runs the cases of one build as parallel processes and sums up their results
   * - ``ime_tb_if.sv``, ``tb_top.sv``
     - Interface with protocol assertions, and the top that runs the tests
   * - ``ime_tb_perf.sv``
     - Performance counters read from the design through hierarchical references
   * - ``tb_crypto_check.sv``
     - The check of the model's crypto against the Python reference

Reference model
---------------

The model keeps the plaintext of every line a test has touched, the counter block of
every built page (major and 64 minors, with the format generation in the top 16 bits of
the major), the tree nodes on the paths of those pages in sparse associative arrays, and
the root. Untouched lines of a built page have a plaintext derived from the line index
and the image seed, so they need no storage.

Host requests are followed at their address handshakes. A write burst is split into runs
of beats on one line exactly as the specification does, and each run becomes a pending
line write on its line, in AW order. The model does not guess when the engine applies a
write. It waits for the write to appear at the memory port and matches the memory data
and user bits against the encryption of the merged plaintext under the line's next
counter (one more minor, or major+1 and minor 0 for a re-encryption, then minor 1 for the
waiting write). A match commits the new plaintext and counter and records the IV. A
memory write that matches nothing is an error, and the model then names the counter it
was written under if one is near, so an IV repeat is reported as such. An OKAY B must
find all of its lines committed and their memory B returned. When a drain or a lock may
refuse lines, the model lets a later pending write match first and expects an error
response for the ones skipped.

Every committed version of a line is kept with the cycle it reached memory. A read run
must return one whole version: not older than the newest write whose B arrived before the
read's AR, and not newer than what memory held when the read data came back. A run that
was refused must carry the poison pattern (every byte 0xDE) on every lane. This follows
the ordering table of the specification, where a read and a write that overlap in time
may be served in either order.

After each test the model folds the tree over its counters, bottom up over the changed
paths, and compares the root with ROOT_LO and ROOT_HI and with the newest record.

Models around the engine
------------------------

The memory model is an AXI4 slave of the build's width with 64 user bits. It answers
reads and writes 100 cycles after the request, returns responses of different IDs out of
order (a random choice among the due responses, keeping order per ID), and stalls every
channel at random (ready low on AW, W and AR, valid gaps on R and B). Storage is sparse,
keyed by line address. A data line of a built page that was never written is created on
first use, encrypted under its first counter. A write is kept only once its B has been
taken, which is also what power loss keeps. Per-line extra latency, error responses and a
tag flipped once on the bus can be set by a test.

The tamper hooks flip a bit of a line, of its tag, of a counter block or of a node, swap
two lines with their tags, and copy lines or the whole memory and put them back later.

The memory model also checks what the memory port promises: one-line INCR bursts of the
bus size with every strobe set, 64-byte alignment, AxCACHE 0b0010, AxLOCK and AxPROT zero,
AxQOS by class, ID bit 10 set exactly for metadata, the tag only on the first beat, zero
WUSER on metadata, data addresses inside the region and metadata addresses inside the
window and inside the region's part of each level, no access to a data line while a write
of it is outstanding, no metadata read while a write to the address is outstanding, two
outstanding writes to one metadata address on one ID only, nothing issued while the engine
is stopped, no data write unless the newest record is OPEN while the engine runs, and no R
beat or B offered while the engine holds RREADY or BREADY low. The last is a check and not
a cover point, because the specification says that the engine takes every response at
once.

The record port keeps two slots that survive reset and power loss. A write is atomic when
transferred. Reads answer after zero to four cycles, and ready drops at random for at most
eight cycles in a row. Each commit is checked for the magic value, a sequence number one
more than the newest valid record, the slot that does not hold that record, a valid state,
the configured region and a stop-loss value from 1 to 8.

The key source offers a key until ``key_ready_o`` takes it. Power loss is a reset of the
engine with ``pf_warn_ni`` high again before the reset ends. The host, memory and record
models drop everything in flight, and the reference model rolls every line back to the
newest version that had its memory B.

The interface carries concurrent assertions on what the engine drives: nothing offered or
taken while ``rst_ni`` is low and on the two edges after it rises, no host ready on the
third, host B and R and memory AW, W and AR held stable until taken, record requests held
until taken, and no X on any handshake or status output.

The reset check starts at the first rising clock edge with ``rst_ni`` low. Verilator
simulates two states and gives every flop a random value at time 0, so the reset
synchronizer at the top can start low. Its output then has no falling edge, and the
engine's flops keep their random values until that first clock edge, where silicon would
hold them in reset from the start because an asynchronous reset acts on its level. The
bench drives ``rst_ni`` low just after time 0, so only the values before the first edge are
left out. Every later reset is checked from its first edge.

Preformatted images
-------------------

Format and recovery sweep the whole region, which is far too long to simulate at 512 GiB.
Most tests therefore start the engine from a CLEAN record over an image built by the
bench. The builder takes the list of counter blocks the test will touch, gives each random
counters (the generation in the major, minors at least 24 below the top unless a test
asks otherwise), and hashes the tree bottom up over their paths. A child that is inside
the region but not built gets a random entry, and a child beyond the region a zero entry,
so a region of any size up to the build maximum costs only the touched paths. The
counter blocks and nodes are written at their metadata addresses and the CLEAN record
with the new root goes into a random slot, the other slot empty or older.

Crypto check
------------

``make crypto-check`` runs the model's AES-256, GCM line encryption, pads, tag mask,
GHASH, tag and user-bit layout, CMAC, header, K1 and the powers of H against vectors from
``dv/common/crypto_ref.py``, which takes its values from Python's cryptography package.
It then dumps every hashed entry of four images (a sparse one over the largest region and
a formatted 64 KiB one, for each build's tree height), has the reference recompute each
CMAC, and compares. The roots of the formatted 64 KiB regions are also compared with the
worked example of the interface specification.

Running the tests
-----------------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Command
     - Runs
   * - ``make test-top-large``, ``make test-top-small``
     - Every test case on that build, seed 1
   * - ``TB_TOP_TEST=top_smoke,top_decerr``
     - The named test cases only
   * - ``TB_TOP_SEED=7``
     - Another seed for the stimulus and for Verilator's random initial state
   * - ``TB_TOP_ARGS=+verbose``
     - More log lines, for example every record commit
   * - ``TB_TOP_ARGS=+perf_writes=8192``
     - More writes in the random write figures
   * - ``TB_TOP_ARGS=+crash_rounds=20``
     - More drain, power cut and recovery rounds in ``top_stress_crash_mix`` (4 otherwise)
   * - ``TB_TOP_ARGS=+sweep_stride=8``
     - Another stride for the crash sweeps (1 otherwise)
   * - ``TB_TOP_ARGS=+sweep_from=120``
     - Start the crash sweeps at that cycle of their window, to repeat one failing trial.
       The drain sweep then skips its measuring trial and counts down from there
   * - ``make crypto-check``
     - The crypto check above
   * - ``make top-large``, ``make top-small``
     - Every case of that build as in ``make test``, ``TOP_PROCESSES`` at a time (3 by
       default), every case held to pass and the known misses listed after the results. The random cases named in
       ``TOP_SEED_CASES`` run again at each seed of ``TOP_SEEDS`` (2 and 6), each as a case
       of its own written ``case@seed``

A check that fails today and stands in the known issues list is named in the Makefile's
``TOP_KNOWN_large`` or ``TOP_KNOWN_small`` as ``case:check``
(``top_perf_random_write:write_rate``). The list reaches the bench as ``+misses=`` from
``make top-large``, ``make top-small`` and the ``test-top`` targets. A named check that
fails and is listed for the running case prints ``MISS <case> <check>: <figure>`` and
counts no error. Unlisted, the same check is an error, and a listed miss that its case
does not report fails the case, so an entry goes once its check passes. Every other check,
a missing result line, a crash, a time-out and the watchdog fail the run as for any case.
``run_top.sh`` lists the MISS lines after the results, and it also fails a MISS line that
is not listed and an entry whose case is not in the run. The tree bench lists whole cases
for its large configuration (``TREE_KNOWN_large``, empty today). A listed case counts as a
known failure only when its own checks fail, and one that passes, stalls or does not run
fails the target.

Each test case starts from a reset with fresh models, keys and memory, and has a cycle
budget. A run ends with a cover report and the line ``N passed, N failed``, and calls
``$fatal`` when a test failed. A cycle watchdog over the whole run ends a hung simulation
as a failure.

``make test`` builds each build's bench once and runs every case in its own process of
that binary, the slowest cases first. A case's stimulus depends only on the seed and the
case name, so a case run alone repeats its run in a longer list. The results, the
``MEASURED`` lines and the cover counts of all processes are summed up, each case's line
gives its wall time, and the known misses are listed after them. A case that
hangs ends at its cycle budget and holds only its own process. ``make test`` prints the
wall time of every target and of the whole run.

Continuous integration runs its six targets in a fresh clone (``.ci/run``). ``make lint``,
``make elab`` and ``make formal`` run beside ``make test``. ``make coverage`` then reads
the coverage files that ``make test`` left, and ``make mutants`` runs last. The mutant rows
and proofs have wall-clock time-outs, so they run only once ``make test`` has ended,
because its builds would otherwise starve them into time-outs. Each step's output is kept
in ``build/ci`` and printed whole when all have ended, with its exit status and wall time,
and a failed step fails the run.

Inside each step the independent parts run side by side, the longest first. Lint and
elaboration runs go ``LINT_JOBS`` at a time, test targets ``TEST_JOBS`` at a time, the
top-level cases ``TOP_PROCESSES`` at a time and the mutant rows ``MUTANT_JOBS`` at a
time, with the eqy proofs started beside the rows. On 8 cores CI uses 2 lint jobs, 4 test
targets with 4 compile jobs each, 5 processes a top-level build and 4 mutant rows. Bench
builds go through ccache where it is installed, with the cache in the build folder, so a
mutant's copy recompiles only the C++ files that its change touches.

The last full run of ``.ci/run`` on an 8-core machine, in a fresh clone with an empty
HOME, took 1,474 s and passed every step. It ran on the final sources except for documents
(the README and the verification document), which ``make doc`` checked afterwards.

.. list-table::
   :header-rows: 1
   :widths: 40 20

   * - Step
     - Wall time (s)
   * - ``make lint``, beside ``make test``
     - 132
   * - ``make elab``, beside ``make test``
     - 91
   * - ``make formal``, beside ``make test``
     - 716 (24 proved)
   * - ``make test``
     - 909
   * - ``make coverage``, after ``make test``
     - 25
   * - ``make mutants``, after ``make coverage``
     - 540 (28 passed, 2 waived)

Inside ``make test`` the large top-level bench took longest (``top-large`` 909 s, then
``test-tree-large`` 800 s and ``top-small`` 567 s).

Features and their top-level cases
----------------------------------

Every feature of the requirements has at least one top-level case on both builds, checked
against the reference model. The table names the cases that aim at each feature. Many
more cases touch it in passing, because every data write at the memory port is matched
against the model's encryption and every case that ends with the invariants checks the
root and the memory. Cases marked (large) run on the large build only.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Feature
     - Cases
     - Checked against the model by
   * - Line encryption and tag, IV of line, major and minor
     - ``top_smoke``, ``top_burst_types``, ``top_many_ids``, ``top_backpressure``,
       ``top_stress_mixed``, and ``make crypto-check`` for the model's own crypto
     - Every memory write matched to the encryption and tag of its plaintext under its
       next counter, read data against the newest version, no IV repeated
   * - Partial and narrow writes by read-modify-write
     - ``top_partial_narrow``, ``top_same_line``, ``top_same_block``,
       ``top_overflow_partial_write``, ``top_same_line_long``
     - Merged plaintext of every line run, atomic against other requests on the line
   * - Burst mapping to lines, ID order, interleaving
     - ``top_burst_types``, ``top_many_ids``, ``top_same_line``, ``top_limit_host_backpressure``
     - Beat lanes, RLAST, per-ID order and the combined BRESP of every burst
   * - Split counters, one increment a write, persist every N
     - ``top_persist_reorder_n1``, ``top_recover_stop_loss``, ``top_pf_after_lower_n``,
       ``top_sweep_pf_traffic_n1`` to ``_n8``, ``top_mem_error_persist``
     - Minor of every write, stored blocks lag by less than N, block exactly N-1 behind
   * - Overflow re-encryption while other pages flow
     - ``top_overflow_with_traffic``, ``top_overflow_partial_write``, ``top_reenc_*``,
       ``top_same_line_overflow``, ``top_stress_crash_mix``, ``top_lock_reenc_inflight``,
       ``top_lock_reenc_reboot``
     - Every line under (major+1, 0), then the waiting write under minor 1, one page at a
       time, read share during the page
   * - Tree, update chains, merging, speculative buffers and root
     - ``top_counter_miss``, ``top_upd_then_veri_same_node``, ``top_upd_miss_only_l1``,
       ``top_merge_*``, ``top_early_counter_fill``, ``top_shutdown_every_level``,
       ``top_drain_path_backlog``
     - ROOT, the newest record and every node written by a shutdown against the tree
       folded over the model's counters
   * - Tamper detection, splice and replay
     - ``top_tamper_line``, ``top_tamper_tag``, ``top_tamper_counter``,
       ``top_tamper_node``, ``top_splice``, ``top_replay``, ``top_replay_after_reboot``,
       ``top_merge_fetched_node_tampered``, ``top_stress_tamper_line``,
       ``top_stress_tamper_node``, ``top_wrong_key``
     - SLVERR with poison on the line, nothing written under the lock
   * - Fault reporting (kind, level, address, count, interrupt)
     - Every tamper case, ``top_mem_error``, ``top_mem_error_counter``,
       ``top_mem_error_node``, ``top_mem_error_write``, ``top_mem_error_persist``,
       ``top_fault_lowest_level``, ``top_fault_irq_before_slverr``,
       ``top_shutdown_meta_error``
     - FAULT_INFO, FAULT_ADDR, IRQ_STATUS.FAULT and ``irq_o`` against the fault the
       case planted, and a chain's lowest failing level with a count of one
   * - Lock until reset, and the lock's record
     - ``top_tamper_*``, ``top_locked_start_stopped``, ``top_locked_shutdown``,
       ``top_locked_format_halted``, ``top_lock_node_fault_stays_open``,
       ``top_boot_after_locked_drain``, ``top_format_locked_running``,
       ``top_lock_record_prompt``, ``top_shutdown_tag_lock``, ``top_lock_reenc_inflight``,
       ``top_lock_reenc_reboot``, ``top_reenc_bus_fault_lines``,
       ``top_reenc_bus_fault_spread``
     - Later requests SLVERR, commands refused, CLOSED record with the model's root after a
       data fault within the drain bound whatever IDLE_CYCLES holds, and no commit after a
       metadata fault
   * - Crash recovery by trial decryption
     - ``top_sweep_pf_traffic_*``, ``top_sweep_cut_drain_*``, ``top_recover_*``,
       ``top_pf_cut_recover``, ``top_lock_transient_tag_recovers``,
       ``top_stress_crash_mix``, ``top_idle_commit_reads``, ``top_lock_record_prompt``,
       ``top_shutdown_meta_error``, ``top_lock_reenc_reboot``, ``top_reenc_bus_fault_lines``,
       ``top_reenc_bus_fault_spread``
     - Recovered counters and rebuilt tree in memory exact, same root, and a write of every
       line written before the crash under the next counter
   * - Record slots, boot outcomes and idle commits
     - ``top_root_idle_commit``, ``top_unwarned_reset_restore_locks``,
       ``top_reset_quiet_then_boot``, ``top_boot_records``, ``top_idle_commit_reads``,
       ``top_config_err_boot_region``
     - Slot, seq, state, root and N of every commit, the slot chosen in serial order, a
       record of another region refused, an idle commit IDLE_CYCLES after the last write
       and chain while reads go on
   * - Format
     - ``top_format_twice_iv_unique``, ``top_reset_midtraffic_then_format``,
       ``top_reset_during_format``, ``top_pf_during_format``, ``top_format_locked_running``,
       ``top_sweep_speed``, ``top_format_refused_after_reset``,
       ``top_format_refused_after_boot``, ``top_format_after_reset_generation``,
       ``top_format_after_reset_last_generation``
     - Every line, counter block and node of the region exact, next generation, no IV
       repeated across formats, FORMAT at generation 0xFFFF refused with nothing written
   * - Orderly shutdown
     - ``top_shutdown_clean``, ``top_shutdown_every_level``, ``top_shutdown_pf``,
       ``top_reset_during_shutdown``, ``top_shutdown_pf_worst``, ``top_shutdown_meta_error``,
       ``top_shutdown_tag_lock``
     - CLEAN record with the model's root, every block and node in memory exact, no record
       after a failed write-back, and the lock's CLOSED record, not CLEAN, after a data-tag
       lock
   * - Power-fail drain and its bound
     - ``top_drain_*``, ``top_sweep_*``, ``top_pf_*``, ``top_reenc_pf_points``,
       ``top_stress_crash_mix``, ``top_pf_stopped``
     - Responses of the lines in flight, CLOSED record with the model's root, drain time
       against 4,096 cycles
   * - Registers and interrupts
     - ``top_registers``, ``top_registers_header``, ``top_key_refused``,
       ``top_pf_stopped``, ``top_config_err_keys``, ``top_config_err_boot_region``
     - CONFIG_ERR only for a START refused for its configuration. Register map, reset values and fields typed from the specification, each
       IRQ_STATUS bit and ``irq_o``
   * - Key load and KEYS_READY
     - Every case, ``top_key_refused``, ``top_reset_ports_first_cycle``, ``top_wrong_key``,
       ``top_keys_ready``, ``top_config_err_keys``
     - Keys taken only in STOPPED, KEYS_READY within 256 cycles and low while a replacing
       key is expanded, a wrong key locks on the first check
   * - Error responses
     - ``top_decerr``, ``top_before_start``, ``top_mem_error``, ``top_illegal_bursts``
     - DECERR beyond the region, SLVERR before RUNNING and for illegal bursts, poison, no
       memory access, exclusive access answered OKAY
   * - Line limits and flow control
     - ``top_limit_*``, ``top_stress_fill_release``
     - Lines issued to memory against the limits, and every burst answered once
   * - Reset alone, in mid-traffic and the first cycle after it
     - ``top_reset_*``
     - Ports quiet in reset, requests after it answered as in STOPPED
   * - Performance figures
     - ``top_perf_seq_read``, ``top_perf_random_write*``, ``top_read_latency*``,
       ``top_reenc_throughput``
     - Model data checks stay on while the figures are taken
   * - Both builds
     - Every case on both, except ``top_drain_worst_large``
     - The same model, sized by the build

Some outcomes that the specification gives have no top-level case yet: a memory error on a
line, counter-block or node write during a format, the saturation of the fault count at
0xFFFF, and a wrong key at a recovery.

Test cases
----------

Every case runs on both builds unless a build is named. Unless the row says otherwise, a
case ends with the invariants below.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Stimulus and check
   * - ``top_registers``
     - Reset values, ID and BUILD, PSLVERR on unlisted addresses, ignored REGION and
       STOP_LOSS values, META_BASE_LO low bits, CMD_REFUSED with its interrupt and RW1C
       clear, START without keys, CONFIG_ERR for META_BASE below the region. No invariants
   * - ``top_registers_header``
     - Reads the register header ``sw/ime_regs.h`` and compares every offset, field shift
       and mask, constant and enumerator with the register map of the interface
       specification, typed into the case, in both directions. Then at the APB port after
       reset, every register's reset value, PSLVERR and a zero read at every unlisted word
       address, writes to read-only registers ignored without PSLVERR, the writable bits of
       each register through the header's masks, STOP_LOSS at every allowed value, write one
       to clear on IRQ_STATUS beside the sticky STATUS.CMD_REFUSED, and address bits 1:0,
       PSTRB and PPROT ignored. After a clean boot, STATUS, ROOT, RECORD_SEQ and GENERATION
       read through the header's fields against the model and the record, and writes to
       REGION and META_BASE refused while RUNNING. CTRL is read and printed only, because
       the specification does not say what a read of it returns
   * - ``top_before_start``
     - Requests in STOPPED before and after the keys get SLVERR with poison, DECERR
       outside the configured region, and nothing reaches memory. Then START and traffic
   * - ``top_smoke``
     - Full-line writes and reads
   * - ``top_burst_types``
     - INCR, WRAP and FIXED bursts of every size, aligned and unaligned, as reads and
       writes, and 4 KiB INCR bursts
   * - ``top_partial_narrow``
     - Mostly writes, most of them with random partial strobes and narrow sizes
   * - ``top_many_ids``
     - 600 bursts on 256 IDs with up to 220 in flight over 64 pages
   * - ``top_backpressure``
     - Random bursts with the host stalling 60 to 70 percent of cycles, memory 60 percent,
       memory latency jitter of 60 cycles and the record port stalled
   * - ``top_same_line``
     - Reads, full writes and partial writes of four lines from 32 IDs at once
   * - ``top_same_block``
     - 300 requests to the 64 lines of one page, 70 percent writes
   * - ``top_same_line_long``
     - 200,000 cycles (``+same_line_cycles``) of random FIXED, INCR and WRAP bursts of
       every size, full and partial, from 256 IDs, over four pages whose minors start at
       zero. Most bursts go to a pair of adjacent hot lines and two more hot lines, which
       change every 20,000 cycles, the rest to their pages. Host, memory and record port
       stall on every channel, with memory jitter of 50 cycles. No line is written more
       than 124 times, so no page overflows
   * - ``top_same_line_overflow``
     - The traffic of ``top_same_line_long`` for 60,000 cycles
       (``+same_line_overflow_cycles``), with every minor of the four pages starting 1 to 40
       below the top and no limit on writes, so hot lines overflow and their pages are
       re-encrypted under the traffic. At least one page must be re-encrypted
   * - ``top_counter_miss``
     - One line in each of twice as many pages as the counter cache holds, written once and
       then read
   * - ``top_decerr``
     - Bursts at and above 2^region_log2 get DECERR, memory outside the region is never
       touched, no fault and no lock
   * - ``top_key_refused``
     - A data key offered while running sets KEY_REFUSED and its interrupt, the state and
       the old key stay, the interrupt clears
   * - ``top_root_idle_commit``
     - Three busy and quiet periods. Commits alternate OPEN and CLOSED, every CLOSED root
       equals the model's, no data write issues without an OPEN record
   * - ``top_mem_error``
     - Memory answers SLVERR on one data line. The read gets SLVERR with poison,
       ``FaultMemError`` with the line index, interrupt, no lock, traffic continues
   * - ``top_tamper_line``, ``top_tamper_tag``
     - A data bit or a tag bit flipped in memory. SLVERR with poison, ``FaultDataTag``
       with the line index, interrupt, LOCKED, later requests SLVERR and no memory write,
       and a CLOSED record with the model's root
   * - ``top_tamper_counter``
     - A minor of another line flipped in an uncached counter block. ``FaultCounter`` with
       the block index, lock as above, and no commit afterwards
   * - ``top_tamper_node``
     - An entry off the path flipped in an uncached node at a random level k.
       ``FaultNode``, level k, the node index, lock, no commit
   * - ``top_splice``
     - Two lines swapped with their tags. ``FaultDataTag`` on the first read
   * - ``top_replay``
     - N = 1. A line, its tag and its counter block copied, the line written twice, the
       copy put back while the counter is cached. ``FaultDataTag``
   * - ``top_reset_first_cycle``
     - Reset once writes reach memory. A read and a write offered from the first cycle
       after reset get SLVERR without memory access, then the boot locks with
       ``FaultOpenRecord``. No invariants
   * - ``top_reset_ports_first_cycle``
     - Reset once writes reach memory, with a host read, an APB access in its access phase
       and a key offered through the reset. A write, an APB read of STATUS and a data key
       start in the first cycle after the synchronized reset ends. The host readies are
       high in the next cycle, the held read and the new write are taken there and get
       SLVERR, the APB read has no wait state and reads STOPPED, the key is taken, and the
       boot locks with ``FaultOpenRecord``. No invariants
   * - ``top_reset_during_reenc``
     - Reset without warning after 1 to 48 lines of an overflowing page have moved, with
       reads and writes of three pages in flight. The boot locks with
       ``FaultOpenRecord``, and FORMAT, reset, boot and traffic follow
   * - ``top_reset_during_format``
     - Reset without warning 300 to 900 cycles into a format sweep. The FORMATTING record
       stays, the next boot sets NEED_FORMAT, and the format that follows passes
   * - ``top_reset_during_recovery``
     - Reset without warning once recovery has read one to seven pages' worth of lines.
       No record is committed, and the next boot recovers
   * - ``top_reset_during_shutdown``
     - N = 8, writes over a 64 KiB region, an idle commit, SHUTDOWN, and a reset without
       warning once one to four write-backs have been issued. No record is committed, the
       CLOSED one stays with the model's root, and the next boot recovers
   * - ``top_read_latency``
     - 64 single reads on cached counters, one at a time. Measures latency
   * - ``top_read_latency_saturated``
     - A sequential read stream on warm counters. Measures latency under saturation
   * - ``top_read_latency_loaded``
     - 300 reads of random lines of eight warm pages of a 64 KiB region, each on an ID of
       its own with RREADY high, each with three other requests to the same pages on other
       IDs, about half of them full-line writes, and at most six queued. Memory answers
       reads from the premise of Limits and flow control to ten cycles later, and writes in
       20 to 60 cycles. Checks the read rule on every line, leaving out cycles in which the
       host takes another line's beat
   * - ``top_read_latency_loaded_16mib``
     - The same in a 16 MiB region, with a quarter of the write limit kept in full-line
       writes to the other pages, so that counter misses and update chains keep the CMAC
       work high
   * - ``top_read_allowance_held``
     - A read held on its ID behind a counter miss whose counter block memory delays 600
       cycles, and a read on another ID whose memory beats interleave with it, four rounds
       alternating which beat comes first, memory at the premise. Each line is checked
       against 16 cycles
   * - ``top_read_allowance_partial``
     - A narrow write and a read whose memory reads interleave beat by beat. The read is
       checked against 16 cycles
   * - ``top_read_allowance_zero``
     - Six single-line reads, each at the head of its ID, answered in order, every line
       within 16 cycles
   * - ``top_read_check_partial_ahead``
     - Eight pages warmed, memory at 87 cycles. A read on ID 2, and two cycles later a
       one-beat narrow write on ID 1 to another page, whose memory beats interleave with
       the read's on the small build, the write's first. The read within 16 cycles
   * - ``top_read_check_held_ahead``
     - The same with a read on ID 5 held behind a counter miss on ID 5, and the read on
       ID 2 whose last beat comes one cycle after the held read's
   * - ``top_read_check_partials_ahead``
     - Six one-beat narrow writes on IDs 1 to 6 to six other pages, then a read on ID 8,
       whose memory read comes right after the writes' six. The read within 16 cycles
   * - ``top_read_check_random``
     - A seeded mix of one-line and multi-line reads on shared IDs, narrow writes and
       full-line writes to warm pages, memory at the premise with beats interleaved on the
       small build. Every counter-hit line at the head of its ID within 16 cycles
   * - ``top_perf_seq_read``
     - Sequential 64-byte reads over 256 warm pages (64 small). Measures lines a cycle
   * - ``top_perf_random_write``
     - Random full-line writes, region at the build maximum, over the largest window whose
       nodes fit every level's cache after one warming pass
   * - ``top_perf_random_write_16mib``, ``top_perf_random_write_uniform``
     - The same over 16 MiB, and uniform over the whole region
   * - ``top_upd_then_veri_same_node``
     - A write whose level-1 node was pushed out of its cache set while its counter block
       stayed cached, then a read miss under the same level-2 node
   * - ``top_upd_miss_only_l1``
     - A write whose chain misses only at level 1, as above
   * - ``top_merge_one_block_aes_loaded``
     - Writes to one page and one level-1 node among a read stream that keeps AES busy
   * - ``top_persist_reorder_n1``
     - N = 1, 40 writes alternating between two lines of one page with memory latency
       jitter, then the block pushed out of the counter cache and read again
   * - ``top_read_then_write_slow_read``
     - A read held 400 extra cycles by memory, then a write of the same line on another
       ID. The read returns the old data
   * - ``top_merge_fetched_node_checked``
     - Four rounds of writes to eight pages under eight level-1 nodes not fetched since
       boot and one level-2 node
   * - ``top_merge_fetched_node_tampered``
     - As above with one of those level-1 nodes tampered. ``FaultNode`` at level 1, lock,
       no commit. No invariants
   * - ``top_merge_aba_release``
     - Three rounds of writes to uncached level-1 nodes A, B, A
   * - ``top_early_counter_fill``
     - A read caches level-1 node 0. Then one write fewer than level 1 has ways (3 small,
       7 large), each under a level-1 node of its own and missing every level up to H-2.
       The specification fixes no set mapping or replacement for the tree caches, and this
       many writes cannot displace node 0 under any of them. The bench waits for every B,
       so that the writes' update chains are older, and then issues a read miss under node
       0. ROOT must not have moved yet, node 0 must not be fetched again, and the read must
       complete before ROOT changes
   * - ``top_overflow_with_traffic``
     - Two lines start at minor 126 and 127. Six writes to one, with reads and writes of
       the page in flight. A page is re-encrypted, no IV repeats
   * - ``top_overflow_partial_write``
     - As above with partial writes waiting on the page
   * - ``top_unwarned_reset_restore_locks``
     - Writes, a copy of memory, more writes, reset without warning, the copy put back.
       The boot locks with ``FaultOpenRecord``. No invariants
   * - ``top_lock_node_fault_stays_open``
     - Writes, a tampered level-1 node, ``FaultNode``, no commit, reset. The boot locks
       on the OPEN record. No invariants
   * - ``top_lock_transient_tag_recovers``
     - A tag flipped on the bus only. ``FaultDataTag``, CLOSED commit with the model's
       root, reset, recovery passes
   * - ``top_reset_quiet_then_boot``
     - Writes, idle commit, reset, recovery, read back
   * - ``top_reset_midtraffic_then_format``
     - Reset in mid-traffic, boot locks on OPEN, FORMAT while locked, reset, boot of the
       formatted region. Every line and node in memory is checked after the format
   * - ``top_format_twice_iv_unique``
     - Boot on blank slots sets NEED_FORMAT, FORMAT, writes, reset, FORMAT again under the
       same keys with the next generation, writes. No IV repeats
   * - ``top_format_refused_after_reset``
     - CLEAN record at generation 0xFFFF (the other slot at 0xFFFE), reset, FORMAT before
       any START. Both slots read, CMD_REFUSED, STOPPED, GENERATION 0xFFFF, no commit and
       no memory access. START then boots the untouched region
   * - ``top_format_refused_after_boot``
     - Boot on a FORMATTING record at generation 0xFFFF sets NEED_FORMAT, and FORMAT is
       refused without reading the slots again, committing or touching memory
   * - ``top_format_after_reset_generation``
     - Record at a random generation, reset, FORMAT before START gives the next generation,
       writes, idle commit, reset, FORMAT again. No IV repeats across the three images
   * - ``top_format_after_reset_last_generation``
     - As above from generation 0xFFFE. The first FORMAT reaches 0xFFFF, the second is
       refused with nothing written, and START recovers the region and reads it back
   * - ``top_shutdown_clean``
     - SHUTDOWN after writes. HALTED, ``drain_done_o``, CLEAN record with the model's
       root, every counter block and node in memory exact, clean boot, read back
   * - ``top_replay_after_reboot``
     - A line, its tag and counter block copied, the line written, shutdown, the copy put
       back, clean boot. ``FaultCounter`` on the next read. No invariants
   * - ``top_drain_worst_large`` (large)
     - The worst mix we can build. One write overflows its page, so that a re-encryption
       runs. 16 writes follow (one for each miss credit) on cached counter blocks whose
       level-1 nodes were crowded out as in ``top_drain_l1_miss_worst``, then 96 writes to
       random pages whose counter blocks and level-1 nodes are cached, and 16 writes to
       pages whose counter blocks are not cached. ``pf_warn_ni`` falls while the
       re-encryption is running and all 16 misses have their line in memory with the read
       of their level-1 node unanswered, so that their chains have not passed level 1. It
       is held back for as long as the 100-cycle memory latency guarantees that, so that
       hot lines reach memory meanwhile. The case fails with these figures if that does not
       happen within 6,000 cycles. Memory and record port as in ``top_drain_worst``. Drain
       within 4,096 cycles, the page completes and the write that overflowed gets SLVERR,
       every line in memory got OKAY, every write counted as a level-1 miss read its
       level-1 node, CLOSED record with the model's root, every written line in memory
   * - ``top_drain_l1_miss_worst``
     - As many writes as update credits, each on a cached counter block under a level-(H-2)
       node of its own, whose level-1 node was crowded out of its cache set by reading
       twice as many other level-1 nodes of the set as it has ways. Each write then holds a
       miss credit, so at most 16 (large) or 4 (small) have chains at once, and more writes
       than that fetching their level-1 node at the same time is an error. ``pf_warn_ni``
       falls once that many have their line in memory while the read of their level-1 node
       is unanswered, and the case fails if that does not happen within 6,000 cycles.
       Memory, record port and drain checks as in ``top_drain_worst_large``, without the
       page
   * - ``top_drain_worst``
     - Four rounds, each over a fresh image of the largest region with pages spread at
       random, so that chains share only the top levels. The counter blocks of one and a
       half times as many pages as update credits are read into the cache, then each of
       those pages gets a write, and as many other pages as the counter cache has MSHRs
       get one too, which miss the tree below the top. ``pf_warn_ni`` falls once a
       quarter, a half, three quarters and all of the credits' worth of lines have been
       written to memory. Memory answers in 96 to 112 cycles with 20 percent ready stalls,
       and the record port stalls up to 8 cycles. Each drain within 4,096 cycles, then the
       checks of ``top_drain_worst_large``
   * - ``top_drain_worst_reenc``
     - As ``top_drain_worst``, with one more write first that overflows its page, so that
       a re-encryption is in progress or waiting when ``pf_warn_ni`` falls. The page is
       re-encrypted completely or not at all. If it had not moved by then, the write that
       overflowed gets SLVERR and never reaches memory
   * - ``top_drain_refused_lines``
     - Three drains, each with one line that has its increment and waits for its memory
       B. In the first, writes on cached counters fill the port and the second line of a
       two-line burst waits for its W beats, which are sent during the drain. In the
       second, a write waits for its counter block, and in the third, a write waits
       behind a slow read of its line. The incremented line gets OKAY, the waiting lines
       SLVERR and never reach memory, every other single-line write in memory got OKAY,
       and the drain checks hold. W beats follow AW order and the port may take no AW
       behind a waiting write, so the three waits cannot share one drain
   * - ``top_drain_full_credits``
     - The load the drain bound reasons about, on pages of the largest region. Writes on
       cached counter blocks and level-1 nodes come first, as many as the update credits
       less the miss credits. One write for each miss credit follows on a cached counter
       block whose level-1 node was crowded out, then one write for each MSHR on a page
       whose counter block is not cached but whose level-1 node is (the neighbour of a hot
       page), then hot writes to fill the write lines. Memory holds the level-1 reads of
       the misses and the counter-block reads of the MSHR writes until ``pf_warn_ni``
       falls, then answers them within 96 cycles, as if they had been issued then.
       ``pf_warn_ni`` falls when every update credit, miss credit, MSHR and write line is
       in use, or after 8,000 cycles. The load is printed as ``MEASURED drain_load`` (the
       credits and MSHRs from ``ime_tb_perf``, the write lines counted at the host port)
       and the case fails if any part of it was not reached. Drain within the bound and
       the checks of ``top_drain_worst_large``
   * - ``top_shutdown_pf_worst``
     - The load of ``top_drain_full_credits``, its held reads answered from the moment
       SHUTDOWN is written, with N = 8 and a write to each of up to eight
       pages under every level, so that counter blocks and nodes on every level are dirty.
       The load is printed and checked as SHUTDOWN is written. The first trial runs
       SHUTDOWN to its CLEAN record with the model's root and counts the shutdown's
       metadata writes. Four more trials from the same seed let ``pf_warn_ni`` fall as
       SHUTDOWN is written, and once a quarter, a half and three quarters of those writes
       have been issued, and print the metadata writes issued during each drain. Each
       drain within the bound, no CLEAN record, and the checks of a drain. The longest
       drain is printed, and the case fails if the load was missed in any trial
   * - ``top_drain_bready_held``
     - 24 writes on cached counters with BREADY held low from before ``pf_warn_ni`` falls
       until 1,000 cycles past the drain bound. ``drain_done_o`` is never high while an
       accepted write burst has no B, it rises only after BREADY is released, and the drain
       stays within the bound plus the hold
   * - ``top_drain_w_held``
     - N = 1, so every increment persists its counter block at once. A one-line full write
       whose W beats are all held back, and on the small build in a second round one whose
       beats stop after one to three of its four, from its AW until 1,000 cycles past the
       drain bound.
       The stored counter block shows whether the line took its increment before
       ``pf_warn_ni``. If it did, the line completes with OKAY once its beats arrive,
       otherwise it gets SLVERR and stays out of memory. ``drain_done_o`` waits for the
       beats and the B as in ``top_drain_bready_held``
   * - ``top_drain_w_held_burst``
     - N = 1. A four-line full write burst whose first three lines have their W beats,
       while the last line's beats are held from its start, and on the small build in a
       second round from one to three beats into it. The first three lines must have reached
       memory with their increments persisted before ``pf_warn_ni`` falls, and the burst
       must have no B. ``drain_done_o`` waits for the held beats and the burst's B, as in
       ``top_drain_bready_held``. The last line completes with OKAY if its increment was
       persisted before ``pf_warn_ni``, and otherwise gets SLVERR, which the burst's B
       carries, and stays out of memory
   * - ``top_boot_after_locked_drain``
     - Three rounds of a lock with writes and reads in flight, ``pf_warn_ni`` within 40
       cycles of it, a power cut at ``drain_done_o`` and a boot. A tag flipped on the bus
       only leaves a CLOSED record with the model's root, and the boot recovers and reads
       back. A data bit flipped in memory leaves such a record too, and two boots fail
       recovery with ``FaultRecovery`` on that line. A tampered level-1 node gives
       ``FaultNode``, the drain commits nothing, the OPEN record stays, and the boot locks
       with ``FaultOpenRecord``
   * - ``top_shutdown_every_level``
     - N = 8, pages chosen so that every level has up to eight nodes on their paths, one
       to six writes a page, so the counter blocks and the nodes of every level are dirty
       on chip. SHUTDOWN, then ``drain_done_o``, HALTED, CLEAN record with the model's root,
       every counter block and node in memory exact, clean boot and read back
   * - ``top_shutdown_pf``
     - The same with 64 more pages. ``pf_warn_ni`` falls once 16 write-backs of the
       shutdown have been issued. Drain within the bound, no CLEAN record, the checks of
       a drain
   * - ``top_locked_start_stopped``
     - Writes, reset before an idle commit, boot locks on the OPEN record. START is
       refused with CMD_REFUSED, the engine stays STOPPED and LOCKED and reads no record
       and no memory
   * - ``top_locked_shutdown``
     - A data-tag lock in RUNNING. SHUTDOWN is refused, the engine stays RUNNING and
       LOCKED, no commit, no memory access, ``drain_done_o`` stays low
   * - ``top_locked_format_halted``
     - A data-tag lock, then a drain to HALTED. FORMAT is refused, the engine stays
       HALTED and LOCKED, no commit and no memory access
   * - ``top_pf_during_format``
     - ``pf_warn_ni`` in the format sweep. HALTED, only the FORMATTING record, the next
       boot needs a format, which then passes
   * - ``top_pf_during_recovery``
     - ``pf_warn_ni`` once recovery has read about a page. Nothing committed, the next
       boot recovers
   * - ``top_pf_while_locked``
     - ``pf_warn_ni`` after a data-tag lock. Drain within the bound, CLOSED record with
       the model's root. No invariants
   * - ``top_pf_after_lower_n``
     - N = 8, writes, STOP_LOSS lowered to 1, ``pf_warn_ni``. Every counter block in memory
       lags by less than the N in the record, and recovery passes
   * - ``top_pf_cut_recover``
     - N = 4 and one counter block exactly N-1 updates behind. The first run measures the
       drain, the next ones cut power at evenly spaced points of it and just after. A cut
       before the CLOSED commit must lock on OPEN at the next boot, a later one must
       recover and read back
   * - ``top_sweep_speed``
     - A 256 KiB region is formatted, written, committed when idle, reset and recovered.
       Prints the format rate, from FORMAT to the CLOSED commit, and the recovery rate,
       from the reset to the CLOSED commit with the key load and register set-up included,
       both in lines a cycle
   * - ``top_illegal_bursts``
     - Reserved burst type, beats wider than the bus, WRAP of another length and unaligned
       WRAP, as reads and writes inside and beyond the region. SLVERR or DECERR on every
       beat with poison, W beats taken before the B, no memory access and no fault. An
       illegal burst that starts in the last line of the region and runs past it gets
       SLVERR. INCR bursts across a 4 KiB boundary wrap within their page. Then 120
       bursts mix them into legal traffic whose AxLOCK, AxCACHE, AxPROT, AxQOS and
       WUSER are random, and an exclusive access is answered OKAY
   * - ``top_mem_error_counter``, ``top_mem_error_node``
     - Memory answers SLVERR to the read of an uncached counter block, or of an uncached
       node at a random level. ``FaultCounter`` with the block index or ``FaultNode`` with
       the level and node index, lock, no commit afterwards
   * - ``top_mem_error_write``
     - Memory answers SLVERR to a data line's write. BRESP SLVERR and ``FaultMemError``
       without a lock, other lines keep working, and the next read of the line fails its
       tag check and locks, with the first fault kept and two counted. The lock's CLOSED
       record holds the model's root with the line's increment
   * - ``top_mem_error_persist``
     - N = 1, and memory answers SLVERR to a counter block's persist write.
       ``FaultCounter`` with the block index, lock, no commit afterwards
   * - ``top_boot_records``
     - A CLEAN record of seq 0 beside a CLOSED one of seq 0xFFFF_FFFF boots the CLEAN one,
       and the first commit is seq 1 in slot 0. Equal seqs boot slot 0. A record of another
       region sets CONFIG_ERR and CMD_REFUSED and touches nothing. An OPEN record at
       generation 0xFFFF locks, and FORMAT is then refused
   * - ``top_wrong_key``
     - A clean boot with another data key locks on the first read with ``FaultDataTag``,
       and with another tree key on the first counter fetch with one ``FaultCounter`` at
       the block index. Requests refused under the lock leave FAULT_INFO as it was
   * - ``top_keys_ready``
     - KEYS_READY after both keys and after each replacing key, measured and checked
       against 256 cycles, then a boot on the replaced keys, and ``irq_o`` one cycle after
       changes of IRQ_ENABLE and IRQ_STATUS
   * - ``top_format_locked_running``
     - A data-tag lock in RUNNING, then FORMAT. STOPPED and LOCKED, every line and node of
       the region exact, and the next boot runs the new region
   * - ``top_pf_stopped``
     - ``pf_warn_ni`` in STOPPED without and with keys. HALTED, ``drain_done_o``,
       DRAIN_DONE in STATUS and IRQ_STATUS with ``irq_o``, no record or memory access, and
       START refused. Then ``pf_warn_ni`` right after START on a CLEAN record. HALTED with
       no commit, and the next boot runs
   * - ``top_stress_crash_mix``
     - A 64 KiB region, a random N and two pages a few writes from overflow. Four rounds
       (``+crash_rounds``) of random traffic ended by ``pf_warn_ni`` at a random cycle, a
       power cut at ``drain_done_o`` and a recovery. One round in four flips a tag on the
       bus under traffic first, so the drain follows a lock and the boot still recovers.
       Each drain is checked as in ``top_reenc_pf_points``, and every written line is
       written again after the last recovery
   * - ``top_idle_commit_reads``
     - IDLE_CYCLES from 100 to 500, four full-line writes to four pages, every B taken,
       then reads of those pages on counter hits with six outstanding and memory answering
       within 60 cycles. The CLOSED record with the model's root comes no earlier than
       IDLE_CYCLES after the last data write's memory B and no later than IDLE_CYCLES plus
       32 cycles after ROOT reaches the model's root. Then a reset with reads in flight,
       recovery, and every line of the four pages read back
   * - ``top_lock_record_prompt``
     - IDLE_CYCLES 0x7FFF_FFFF and 80 random bursts, every B taken. A read of a written line
       with one data bit flipped on the bus gives SLVERR, ``FaultDataTag`` and LOCKED. The
       lock's CLOSED record with the model's root comes within the drain bound. Then reset,
       recovery, and every written line written again and read back
   * - ``top_shutdown_meta_error``
     - N = 8, three writes to each of six pages, every B taken, and an idle commit.
       SHUTDOWN with memory answering SLVERR to one block's write-back. ``FaultCounter``
       with its index, LOCKED, no record after that B and no CLEAN, HALTED and
       ``drain_done_o``. Reset, and recovery with the block three updates behind
   * - ``top_shutdown_tag_lock``
     - A partial write whose W beats arrive in the shutdown, then a read taken before
       SHUTDOWN and answered late, each with a tag flipped on the bus. After the lock no
       CLEAN, the lock's CLOSED record with the model's root, HALTED and ``drain_done_o``,
       then reset and recovery. A read refused without its check expects the CLEAN
       shutdown instead
   * - ``top_fault_lowest_level``
     - Clean boots with empty caches over 64 KiB, a random middle size and 8 MiB. For every
       level k a bit of the level-k entry over the path's child is flipped, with the
       child's fetch on time and 400 cycles late. SLVERR, LOCKED, a count of one, and
       ``FaultCounter`` with the block index for k = 1 or ``FaultNode`` at level k-1 with
       the child's index. No invariants
   * - ``top_fault_irq_before_slverr``
     - A path entry flipped at every level with the child's fetch answered late. ``irq_o``
       is high at the first R beat that carries the SLVERR, and the child's fault is
       logged. No invariants
   * - ``top_config_err_keys``
     - START without keys, then with META_BASE below the region, then three cycles after a
       replacing data key's handshake with KEYS_READY low. Each is refused with CMD_REFUSED
       and no record read, and only the second sets CONFIG_ERR, which the third leaves
       set. A START after KEYS_READY boots and clears it
   * - ``top_config_err_boot_region``
     - A boot of a record of another region sets CONFIG_ERR and CMD_REFUSED, and
       IRQ_STATUS.CMD_REFUSED stays clear once cleared. With the record's region put right,
       START boots to RUNNING with CONFIG_ERR clear, then random traffic
   * - ``top_drain_path_backlog``
     - N = 5, full-line writes to lines 0 to 7 of three pages under one level-1 node of a
       64 KiB region, IDs 0 to 7, 16 bursts outstanding, every B taken, N raised to 7, ten
       more writes, ``pf_warn_ni`` in the next cycle. Round 0 from a clean boot. Rounds 1
       and 2 first hold one counter-block read of another level-1 node's page for 3,000
       cycles while 150 writes go to one hot page, so that the path's speculative buffers
       fill (200 and 400 writes after). The load at the fall is printed. Each drain within
       the bound, CLOSED with the model's root, recovery and read back
   * - ``top_lock_reenc_inflight``
     - Line 0 of page 3 at minor 127, a write to 0x3000 overflows, and line 0x283 is read
       with one data bit flipped on the bus at the page's first read and, in a second
       trial, with the page's last lines in flight. SLVERR on the read and on the
       overflowing write, ``FaultDataTag``, LOCKED, the lock's CLOSED record with the
       model's root, then ``pf_warn_ni``, a drain within the bound and HALTED. No
       invariants
   * - ``top_lock_reenc_reboot``
     - The same two locks with IDLE_CYCLES 64, then reset and START. Recovery brings the
       region back unlocked with the same root, every line of the region reads back as its
       last acknowledged plaintext, the page is whole, and every written line is written
       again
   * - ``top_reenc_bus_fault_lines``
     - Line 0 of page 3 at minor 127 in a 64 KiB region, memory answering in 80 to 120
       cycles, and a write to 0x3000 that overflows. The first memory read of lines j and
       j+1 of the page (j from 8 to 55) each returns one data bit flipped on the bus, and
       memory keeps every line intact. ``FaultDataTag`` on one of the two lines, LOCKED,
       SLVERR on the overflowing write, the lock's CLOSED record with the model's root and
       the page completed. Then reset and START, recovery to RUNNING with the same root,
       and every line of the region read back as last acknowledged
   * - ``top_reenc_bus_fault_spread``
     - The same with one line in each third of the page flipped on its first read

The engine has one reset input, ``rst_ni``, and one clock domain, so a reset of the
engine alone is the only reset there is. Every case starts with one. It lands in
mid-traffic in ``top_reset_first_cycle``, ``top_reset_ports_first_cycle`` and
``top_reset_midtraffic_then_format`` (host traffic in RUNNING), in
``top_reset_during_reenc`` (a re-encryption under host traffic), in
``top_reset_during_format``, ``top_reset_during_recovery`` and
``top_reset_during_shutdown`` (the engine's own sweeps and write-backs), and in every power
cut of the crash sweeps (a drain or a commit in progress). An access in the first cycle
after the reset ends is made by ``top_reset_first_cycle`` on the host port and by
``top_reset_ports_first_cycle`` on the host, APB and key ports. The memory and record
ports are masters, and the engine issues nothing on them before START.

The ``top_upd_*``, ``top_merge_aba_release`` and ``top_persist_reorder_n1`` cases push a
level-1 node or a counter block out of its cache by touching other nodes or blocks in
the same set. They assume a set index of the node or block index modulo the number of
sets, which the specification leaves free. Their data, fault and root checks hold
whatever the caches do, but the condition they aim at shows only in the memory cover
points (a level-1 fetch without a counter fetch). ``top_drain_l1_miss_worst`` and
``top_drain_worst_large`` crowd level-1 nodes out in the same way, and they check at the
memory port that the writes they count did fetch their level-1 nodes, so they fail rather
than pass without the load when the assumption does not hold.

Crash sweeps, recovery and re-encryption
----------------------------------------

These cases check format, boot recovery and re-encryption from the ports, and sweep a
crash over every cycle of a window. They start from a preformatted image of a 64 KiB
region (16 pages, ``region_log2`` = 16) unless a row says otherwise, so that a recovery
sweep of the whole region takes a few thousand cycles.

A boot that must recover is checked the same way everywhere. The newest record before the
boot must be CLOSED and hold the model's root. The boot must end in RUNNING, unlocked, with
a CLOSED commit of the same root and a sequence number one higher. Every counter block and
every node of the region in memory must then equal the model's, because recovery writes the
found counters and the rebuilt tree back. Next, every line written before the crash is
written once more. Its memory write must match the model's next counter, so a counter that
recovery found too low shows up as a repeated IV. The case ends with the invariants below.
A boot is allowed 20,000 cycles plus 2 x (beats a line) + 8 cycles for every line of the
region before it counts as stuck.

A boot that must fail recovery is checked for the fault kind, level and address, LOCKED in
STOPPED, no data line written and no record committed. A second boot after a reset must
fail in the same way.

Crash sweeps
~~~~~~~~~~~~

Every trial of a sweep starts from reset with the same seed, so the trials differ only in
the cycle that the sweep moves. In each trial block 1 is first written N-1 or 2N-1 times,
which leaves its stored copy exactly N-1 updates behind its lines, and the bench checks
that lag in memory after the power cut. The traffic is full-line writes (40 %), partial
writes (20 %) and reads (40 %) over pages 2 to 15 on 32 IDs, all queued at once.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - ``top_sweep_pf_traffic_n1``, ``top_sweep_pf_traffic_n4``,
       ``top_sweep_pf_traffic_n8``
     - N = 1, 4 or 8. 40 bursts are queued, and after 300 cycles a window of 64 cycles
       opens. Trial k drops ``pf_warn_ni`` at cycle k of the window. The drain must end
       within its bound, power is cut at ``drain_done_o``, and the next boot must recover
       as above
   * - ``top_sweep_cut_drain``
     - N = 4. 12 bursts are queued and ``pf_warn_ni`` falls 150 cycles later. The first
       trial measures the drain window W from ``pf_warn_ni`` to ``drain_done_o`` and cuts
       power at ``drain_done_o``. The next trials cut power W+1, W, and so on down to 0
       cycles after ``pf_warn_ni`` falls. After a cut the newest record must be CLOSED, and
       the boot must then recover, or OPEN, and the boot must then lock with
       ``FaultOpenRecord``. The cut in the cycle ``pf_warn_ni`` falls must lock. That
       region is then formatted while locked, booted and written, with no repeated IV

Both builds run every cycle of both windows, 64 trials for each N and W+3 trials of the
drain sweep. Each sweep runs as four cases, ``top_sweep_pf_traffic_n4_part0`` to
``_part3`` and so on, so that ``make top-large`` and ``make top-small`` can give them to
four processes. Part k takes every trial whose index modulo four is k, so the parts take
turns along the window and share its slow and fast trials. Every part of the drain sweep
measures the window first, and the part that holds the cut at cycle 0 checks that it locks
and formats the region. The whole sweep still runs as one case under its base name, and
``TB_TOP_ARGS=+sweep_stride=n`` changes the stride for a local run. The cuts run from the
end of the drain window down, so that a boot that cannot recover stops its part at its
first trial.

Recovery cases
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - ``top_recover_replay_after_reboot``
     - A line written once, its memory copy, tag and counter block saved, the line written
       five more times, a drain and a power cut, the saved copies put back. Every trial of
       the old line matches, so the rebuilt root differs: ``FaultRoot``, level H+1,
       address 0
   * - ``top_recover_tamper_line``
     - A data bit of a written line flipped after the power cut. ``FaultRecovery`` with the
       line index
   * - ``top_recover_tamper_counter``
     - Bit 6 of one minor flipped in a stored counter block after the power cut, which
       moves it by 64, more than any N. ``FaultRecovery`` with that line's index
   * - ``top_recover_tamper_node``
     - An entry flipped in a level-1 and a level-2 node after the power cut. Recovery never
       reads a stored node, so it passes and the rebuilt tree replaces both
   * - ``top_recover_no_trial``
     - A stored counter block saved, one of its lines written N+1 times, the old block put
       back after the power cut. The line matches no trial: ``FaultRecovery`` with its
       index
   * - ``top_recover_root_differs``
     - One bit of the root flipped in the newest record. ``FaultRoot``
   * - ``top_recover_region_sizes``
     - Random traffic, drain, cut and recovery of a 64 KiB and a 256 KiB region
   * - ``top_recover_stop_loss``
     - Drain, cut and recovery for every N from 1 to 8, with block 1 exactly N-1 behind

Re-encryption cases
~~~~~~~~~~~~~~~~~~~

The pages of these cases start near their limits: every minor between 111 and 118 and
every major at the generation followed by 0x1_FFFF_FF00 plus up to 127, with one line of
the page under test at minor 127. Its first write overflows, and no other line can
overflow within a case. The model accepts a line write under (major+1, 0) as that line's
re-encryption once a write waits on the page, and it checks every later write against
(major+1, 1) and up. A drain can refuse the waiting write after the page was handed off,
which the ports do not show, so the model still accepts the page's re-encryption after
that refusal. After ``drain_done_o`` a page must have moved completely or not at all. A
monitor fails the case if lines of two pages are ever between their old and new major at
the same time. Every case that does not lock ends with the
invariants.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - ``top_reenc_traffic_full``
     - Four writes of the hot line, each followed by eight reads and full writes of random
       lines of the page on 32 IDs, with the memory stalling 40 % of cycles on every
       channel and answering with up to 40 cycles of jitter. One page re-encrypted
   * - ``top_reenc_traffic_partial``
     - As above with partial writes among the requests to the page
   * - ``top_reenc_two_pages_at_once``
     - Two pages overflow in the same cycle, with reads and writes of both in flight. Both
       pages are re-encrypted, one after the other
   * - ``top_reenc_two_pages_back_to_back``
     - The second page overflows once the first page's first line has moved, so it waits
       its turn
   * - ``top_reenc_other_page_miss``
     - Reads and writes of three pages not cached since boot, issued once the first line
       has moved. Each must be answered within 20,000 cycles
   * - ``top_reenc_tamper_line``
     - Another line of the page flipped in memory before the overflow. ``FaultDataTag``
       with its index, lock, and no data write under the lock. The page is given up, and
       for the drain bound plus IDLE_CYCLES plus 1,000 cycles after the lock no record is
       committed and the newest record stays OPEN
   * - ``top_reenc_read_error``
     - Memory answers the re-encryption's read of another line of the page with SLVERR.
       ``FaultDataTag`` with its index, lock, SLVERR for the write that overflowed, the
       counter block in memory keeps the old major, and no data write under the lock. No
       record follows the lock, as above
   * - ``top_reenc_giveup_replay``
     - Line 0 of page 3 at minor 127 and line j at minor j in a 64 KiB region, memory
       answering in 80 to 120 cycles, and every read of line 0 returning one data bit
       flipped on the bus. A write to line 0 overflows, line 0 fails both its reads and
       the page is given up after some lines have moved. No record follows and the newest
       record stays OPEN. Memory then puts back the page's 64 lines as they were before
       the move. After reset and START the boot locks with ``FaultOpenRecord`` and touches
       no line, and the writes to the page get SLVERR. A FORMAT under the lock, reset and
       START bring the region back under the next generation, and page 3 is written and
       read back. The bench keeps every IV the engine wrote a line under, with its
       plaintext, across resets, and fails on any IV used twice
   * - ``top_reenc_giveup_drain``
     - The same give-up, then ``pf_warn_ni`` falls 0 to 40 cycles after the lock. The
       drain ends within its bound and commits nothing, and the boot after the power cut
       locks with ``FaultOpenRecord``
   * - ``top_reenc_major_limit``
     - The major's low 33 bits all set and one minor at 127. The overflowing write gets
       SLVERR, ``FaultCounter`` with the block index, lock, and neither a data line nor
       the counter block is written
   * - ``top_reenc_pf_points``
     - ``pf_warn_ni`` 16 cycles after the overflowing write's AW, and after 1, 32, 63 and
       64 lines have moved. No page is left half moved at ``drain_done_o``, the CLOSED
       record holds the model's root, and the boot after the power cut recovers
   * - ``top_reenc_throughput``
     - A read stream over 16 warm pages (32 large), once alone and once with the overflow
       issued first. From the first line read of the page to the write of its last line the
       stream must keep at least three quarters of its rate without re-encryption, because
       its rate is set by the AES pipelines and re-encryption wins at most one grant in
       four. The rate and its fraction are printed as a MEASURED line

Handshake stress
----------------

These cases look for a transfer that is lost, duplicated or reordered when ready and valid
change together on many channels, or when both ends stall at once. They boot over four
adjacent hot pages under one level-1 node and twelve pages spread over a 1 GiB region, with
every minor below 16, and write no line more than 107 times, so no page overflows. As in
every case, the memory keeps RVALID high until RREADY takes the beat. The traffic mixes reads,
full-line writes, partial and narrow writes and bursts over several lines on 48 IDs. A
quarter of the bursts go to one of three hot lines (two of them adjacent), a fifth to the
rest of a hot line's page, and the others to any line of any page.

In a stall phase each of the host's AW, W and AR valid gaps and B and R ready stalls, the
memory's AW, W and AR ready stalls and B and R valid gaps, and the record port's stall takes
0, 20, 45, 70 or 90 percent. In one phase in five every channel takes 70 or 90 percent
together. A phase lasts 200 to 1,500 cycles.

A monitor counts the B and R handshakes at the host port. Each case ends by checking that
every burst was accepted and answered once, with all of its W beats taken before its B,
all of its R beats returned, and no handshake beyond those. Data and responses are checked
against the reference model as in every case. A case that does not lock then ends with the
invariants, whose idle commit shows that no write or chain is still live.

A fill round stops memory on every channel and queues one and a half times as many bursts
as the engine has read and write lines, back to back, with no line written twice or both
read and written. Once the host port has taken nothing for 400 cycles, the case prints the
read and write lines it had accepted and releases memory. Those counts are not checked
there, because the bursts span several lines and memory takes nothing. The line limit
cases below check the limits with one-line bursts.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - ``top_stress_mixed``
     - 700 bursts (400 small, ``+stress_bursts``), half of them writes, under the stall
       phases, with the host keeping up to twice the engine's read and write lines in bursts
       open or queued
   * - ``top_stress_fill_release``
     - Three fill rounds, the first on cold counters, released with every memory stall at
       0, 40 and 80 percent and the host's at half that. The second round lets requests
       meet at their lines
   * - ``top_stress_tamper_line``
     - 200 bursts (100 small) under the stall phases, then a data bit flipped in a line of
       a hot page that no other request touches, and a fill round with one read of that
       line in the middle, released at 40 percent. The read gets SLVERR with poison, and
       the fault log holds exactly one report, ``FaultDataTag`` with the line index. A line
       answered more than 16 cycles before ``irq_o`` rose got OKAY, and every request taken
       from that cycle on gets SLVERR. Then 100 bursts (50 small) under the stall phases
       get SLVERR and write nothing, and the lock's CLOSED record holds the model's root
   * - ``top_stress_tamper_node``
     - As above over the largest region, with an entry off the path flipped in the last
       node of a random level below the top, under which only the target reads.
       ``FaultNode`` with the level and node index, exactly one report. No record is
       committed after the fault, through a quiet period and a power-fail drain, which ends
       HALTED within the bound

Line limits
-----------

These cases bring the host port to the read and write lines of the build (32 and 8 small,
128 and 64 large) and check the count from outside. They boot over 16 pages (4 small), or
32 (8 small) for the backpressure case, and read line 63 of each page so that every
counter is cached. After that every other line is touched at most once, as a one-line INCR
burst of the bus size.

A monitor samples two counts every cycle, after the host and memory models have taken that
cycle's handshakes. The first is the one-line bursts accepted and not yet answered (the
last R beat or the B taken). The second is those of them whose line has been issued at the
memory port. A line issued to memory and not yet answered to the host is in flight under
any reading of the specification, and the specification says that a line waiting for RREADY
or BREADY holds its slot. The second count must therefore never pass the limit, and each
filling phase must bring it to exactly the limit, with AR or AW offered and refused there.
The first count may pass the limit, because the specification lets an address be accepted
before its line is split off and gives no bound for that, so it is printed and not checked.
Each phase prints both maxima and the cycles refused at the limit as a ``MEASURED`` line.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - ``top_limit_reads``
     - Three times the read lines in one-line reads on rotating IDs, queued at once, with the
       host always ready and no gaps. Memory takes every request at once and answers after
       1,200 to 1,600 cycles, out of order. Reads issued to memory reach exactly the limit
       and never pass it, AR is refused at the limit for at least 200 cycles, and every
       burst is answered once with the model's data
   * - ``top_limit_writes``
     - The same with full-line writes and the write lines. Every write gets one OKAY B after
       its memory B, and none is lost or doubled
   * - ``top_limit_host_backpressure``
     - The read and write rates of a stream with nothing stalling are measured first. Then
       twice the read and write lines are queued on eight IDs a channel while the host holds
       RREADY and BREADY low for 3,000 cycles, with memory answering in 100 to 200 cycles
       out of order. Both limits must be held at once, exactly. Then RREADY and BREADY go
       low for 400 to 2,000 cycles and high for 20 to 200, each on its own, while four times
       the limits in more bursts are kept queued, so that many lines of one ID wait behind
       each other. Every burst is answered once, and the model's data check finds any
       reorder within an ID. Afterwards both limits must be reached again against the slow
       memory, and the two rates must come back to at least 90 % of the first figures. The
       specification gives no figure for the recovery, so the 90 % is the bench's own
       choice

The cases below follow the rules of the interface specification, section Limits and flow
control, for when a line stops counting and for the addresses the port takes ahead of their
lines. The host holds RREADY or BREADY low by a count of the R beats or B responses it may
still take, so a case can release exactly one line. A monitor counts every cycle the lines
that the rules still count and that are seen to have started, because memory has taken
their access. A read line counts until its last R beat is taken and a write line until its
burst's B is taken, except that in a burst with more lines than the write limit a line
stops counting once memory has answered its write. That count must never pass the limit.
The cases use fresh lines on cached counters, so every line is issued to memory exactly
once. They pass on both builds.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - ``top_limit_read_release``
     - The read limit and 16 more one-line reads, with RREADY held low and memory answering
       in 100 to 150 cycles out of order. Once nothing has moved for 600 cycles, exactly
       the limit and four more AR handshakes have been taken, exactly the limit of reads has
       been issued to memory, and AR is still offered. Then three times the host takes one
       line's beats. On the small build it first takes all but the last beat, after which
       nothing may move for 400 cycles. After the last beat exactly one more AR and one more
       memory read follow. Then RREADY is released and every burst is answered once with the
       model's data
   * - ``top_limit_write_release``
     - The same with full-line writes, BREADY held low and one B taken at a time, and
       memory writes counted
   * - ``top_limit_write_slow_w``
     - Bursts of two to four full lines, three times the write limit in lines, with W beats
       offered in one cycle of ten, BREADY held low, and memory answering in 20 to 30
       cycles, so that most lines finish long before the last W beat of their burst. Once
       nothing has moved for 1,500 cycles the counted write lines must be exactly the limit
   * - ``top_limit_long_burst``
     - Half the write limit in one-line writes holds slots with BREADY low, then one burst of
       exactly the write limit in lines follows, with W beats in one cycle of two and memory
       at 60 to 80 cycles. With BREADY still low only the free half of its lines may be
       issued. On the small build a second round sends a burst of twice the limit (16
       lines) instead, whose finished lines stop counting, so all of its lines must reach
       memory with BREADY low. No legal burst of the large build has more lines than its
       limit, because an INCR burst stays inside 4 KiB (64 lines). Then BREADY is released
       and every burst gets OKAY

Invariants
----------

- No IV repeats under a data key. Every data write at the memory port is matched to its
  counter, and the set of used (line, major, minor) triples, together with the first
  counter of every built line, is kept for the whole test, across formats and reboots.
- Every line reads back its last written plaintext. After the traffic has settled, every
  line the test touched is read again and must equal the model's newest version.
- The root equals the tree folded over the model's counters. Once nothing is live the
  bench waits for the idle commit and compares ROOT_LO and ROOT_HI, the newest record
  and RECORD_SEQ with the model.
- Memory holds what the engine should leave: each touched line is the encryption of its
  newest plaintext under its counter with the right tag, and each counter block in memory
  has the model's major and lags the model's minors by fewer than N updates in total.
  After a shutdown or a format the counter blocks and every node must be exact.

Cover points
------------

The bench counts named cover points over a run and prints them, with the number never
hit, before the summary line.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Counted when
   * - ``host_<dir>_<burst>_size<n>``
     - A read or write burst of each type and size is accepted
   * - ``host_<dir>_unaligned``, ``host_<dir>_several_lines``
     - An unaligned burst, a burst over more than one line
   * - ``host_line_write_full``, ``host_line_write_partial``
     - A write run covers the whole line, or part of it
   * - ``host_same_line_<dir>_after_<dir>``
     - A burst is accepted while another on the same line is open
   * - ``host_b_out_of_order_across_ids``, ``host_r_out_of_order_across_ids``
     - A response arrives for a burst other than the oldest open one
   * - ``host_r_interleaved_across_ids``
     - R beats of two bursts interleave at a line boundary
   * - ``host_rresp_<resp>``, ``host_bresp_<resp>``
     - Each response kind is seen
   * - ``host_request_stalled_by_engine``, ``host_r_stalled_by_host``,
       ``host_b_stalled_by_host``
     - A valid waits for ready on the host port
   * - ``mem_aw_stalled``, ``mem_w_stalled``, ``mem_ar_stalled``
     - A request waits for ready on the memory port
   * - ``mem_response_out_of_order``
     - Memory answers a later request before an earlier one
   * - ``mem_data_read``, ``mem_data_write``, ``mem_meta_read_level<k>``,
       ``mem_meta_write_level<k>``
     - Data lines, counter blocks (level 0) and nodes of each level are read and written
   * - ``record_commit_<state>``, ``idle_commit``
     - A record of each state is committed, an idle commit follows a quiet period
   * - ``page_reencrypted``
     - The model sees a page complete its re-encryption
   * - ``drain_done``, ``pf_cut_OPEN``, ``pf_cut_CLOSED``, ``reset_with_traffic``
     - A drain completes, a power cut lands before or after the drain's commit, a reset
       hits open traffic

Measured targets
----------------

Each figure is printed on a line starting with ``MEASURED`` and the make target's name.

.. list-table::
   :header-rows: 1
   :widths: 26 54 20

   * - Figure
     - How it is measured
     - Limit
   * - Sequential reads
     - ``top_perf_seq_read``. One read of every page first warms the counter cache. Then
       one 64-byte read per line in address order, each on its own ID, no stalls, 100-cycle
       memory. Lines completed per cycle between the 10 % and 90 % points of the stream
     - 0.75 (large)
   * - Random writes
     - ``top_perf_random_write``. Region at the build maximum, window 64 MiB (large) or
       8 MiB (small), the level-1 cache lines times 32 KiB. One read under every level-1
       node of the window warms the tree caches. 4,096 full-line writes (1,024 small) to
       random lines, 256 IDs. B responses per cycle between the 10 % and 90 % points
     - 0.07 (large)
   * - Random writes, 16 MiB and uniform
     - ``top_perf_random_write_16mib`` and ``top_perf_random_write_uniform``. The same over
       a 16 MiB window, and uniform over the whole region without warming
     - reported only
   * - Read latency
     - ``top_read_latency`` and ``top_read_latency_saturated``. For every line, cycles
       from the handshake of its last memory R beat to the handshake of its first host R
       beat, with RREADY high and every read on its own ID. The worst case is compared.
       ``top_read_latency_loaded`` and ``top_read_latency_loaded_16mib`` count only
       cycles without another line's beat on the host R channel, with memory at the
       premise, and check every line, as do ``top_read_allowance_*`` and
       ``top_read_check_*`` with other lines checked just ahead
     - 16 (both)
   * - Drain time
     - Every case that drains. Cycles from the first edge with ``pf_warn_ni`` low to
       ``drain_done_o`` high, the longest of the case printed as ``MEASURED drain_cycles``.
       From ``pf_warn_ni`` on, memory answers in order after 64 cycles without stalls
       (``top_drain_worst*`` as given there), the slowest answer is checked against the
       128 cycles the bound assumes, and the record port stalls at most 8 cycles
     - 4,096 (both), and under 3,900 in the ``top_drain_*``, ``top_shutdown_*`` and
       ``top_pf_*`` cases of the large build
   * - Drain phases
     - Every case that drains, for its longest drain, as ``MEASURED drain_phases``. See
       below
     - reported only

The 3,900 cycles are the margin that the architecture keeps under the 4,096 of the
requirements. A case whose host holds W beats or BREADY adds the hold to both limits.

The drain phases are laid end to end, so they add up to the drain. The first phase runs
until memory answers the last read of a level-1 node, the second until the last chain
ends (at the root or where it merges), the third until memory gives the last write B, and
the commit runs from there to ``drain_done_o``. Hash queueing counts the cycles of the
chain phase in which a tree level's hash request waited for the AES. The line also gives
the chains that had left the counter cache when ``pf_warn_ni`` fell, the chains that
ended in the drain, the longest life of those chains counted from the counter cache, and
when the record port was asked and took the record. Memory answers come from the memory
model and the chains from ``ime_tb_perf``. The worst drains measured on the present
sources, with ``make test-top-large`` or ``make test-top-small`` and ``TB_TOP_TEST`` set
to the case (``COVERAGE=0``), split as follows (cycles):

.. list-table::
   :header-rows: 1
   :widths: 30 8 10 12 10 10 8 12

   * - Case
     - Build
     - Level-1 reads
     - Chains (hash queueing)
     - Memory B
     - Commit
     - Drain
     - Premise or load
   * - ``top_drain_l1_miss_worst``
     - large
     - 1,939
     - 1,877 (87)
     - 151
     - 14
     - 3,981
     - premise met
   * - ``top_drain_worst_large``
     - large
     - 1,683
     - 1,641 (131)
     - 0
     - 7
     - 3,331
     - premise met
   * - ``top_drain_full_credits``
     - large
     - 1,553
     - 1,308 (72)
     - 161
     - 8
     - 3,030
     - load not reached
   * - ``top_shutdown_pf_worst``
     - large
     - 0
     - 0
     - 3,614
     - 7
     - 3,621
     - load not reached
   * - ``top_drain_worst_reenc``
     - small
     - 0
     - 1,932 (188)
     - 0
     - 8
     - 1,940
     - no premise checked

Where level-1 misses are held, their phase is close to the number of misses times the
memory latency (16 times about 97 cycles in ``top_drain_full_credits``, whose reads are
answered within 96 cycles of ``pf_warn_ni``), which suggests that the level-1 fetches of
a drain are answered one after another. Hash queueing stays under a tenth of the chain
phase in every case. The longest drain of ``top_shutdown_pf_worst`` falls a quarter of the
way through the write-backs and spends all of its time waiting for metadata write B
responses. 429 metadata writes were issued in that drain (see the known issues).

The table above was measured before the drain-cost counter, the cut to 8 miss credits on
the large build, the level-1 pin counts and the stop of the flush sweeps at ``pf_warn_ni``.
On the sources with all of them and the fold into full speculative buffers, ``make test``
gives the following (cycles):

.. list-table::
   :header-rows: 1
   :widths: 30 8 10 12 10 10 8 12

   * - Case
     - Build
     - Level-1 reads
     - Chains (hash queueing)
     - Memory B
     - Commit
     - Drain
     - Premise or load
   * - ``top_drain_l1_miss_worst``
     - large
     - 182
     - 1,676 (81)
     - 0
     - 12
     - 1,870
     - premise met
   * - ``top_drain_worst_large``
     - large
     - 49
     - 2,791 (391)
     - 125
     - 7
     - 2,972
     - premise met
   * - ``top_drain_worst_reenc``
     - large
     - 0
     - 2,782 (452)
     - 110
     - 7
     - 2,899
     - no premise checked
   * - ``top_drain_path_backlog``
     - large
     - 0
     - 807 (43)
     - 0
     - 7
     - 814
     - 10 chains live at the fall
   * - ``top_drain_full_credits``
     - large
     - 103
     - 1,327 (88)
     - 123
     - 7
     - 1,560
     - load not reached
   * - ``top_shutdown_pf_worst``
     - large
     - 114
     - 1,727 (80)
     - 136
     - 7
     - 1,984
     - load not reached
   * - ``top_drain_l1_miss_worst``
     - small
     - 165
     - 957 (29)
     - 0
     - 10
     - 1,132
     - premise met
   * - ``top_drain_worst_reenc``
     - small
     - 0
     - 1,932 (188)
     - 0
     - 8
     - 1,940
     - no premise checked
   * - ``top_drain_path_backlog``
     - small
     - 0
     - 624 (28)
     - 0
     - 4
     - 628
     - 8 chains live at the fall

With one round of level-1 misses the level-1 phase is about two memory latencies, and the
chains take the rest. In ``top_drain_path_backlog`` the writes to a few pages fold at the
full buffers of their path, so few chains are left live when ``pf_warn_ni`` falls. Before
the fold the same traffic held all 64 credits on the large build and did not drain within
4,096 cycles. The shutdown's drain no longer waits for write-backs, because the
levels stop their sweeps when ``pf_warn_ni`` falls.

The random-write cases also print the bench's performance counters over the same window,
one ``MEASURED`` line each, named after the case and the window (for example
``test-top-large.random_write_64MiB.l9_busy``). They are read through hierarchical
references from ``ime_tb_perf``, sampled at the falling edge, and describe the design
without checking it. Shares are of cycles, except the AES use figures, which are of
pipeline input slots (cycles times pipelines). The other cases leave the counters off.

Coverage
--------

Every bench build counts line and branch coverage (Verilator's ``--coverage-line``), and
every run of a bench, unit or top-level, writes its own coverage file into ``build/cov``.
``make test`` clears that folder first. ``make coverage`` merges the files of each build,
the top-level cases of that build and the unit runs in its configuration (a bench that
instantiates both builds counts for both), keeps the files under ``rtl/``, and reads the
line and branch figures with ``lcov``. The target is 90 percent of lines and of branches on
each build, and a miss fails the target unless ``COVERAGE_KNOWN`` in the Makefile names it
and the known issues list carries it. The per-file figures are left in
``build/cov/large.files.txt`` and ``build/cov/small.files.txt``. When no coverage file is
there, ``make coverage`` runs ``make test`` first. ``COVERAGE=0`` builds the benches without
coverage, and ``make mutants`` does so for its copies.

Every exclusion is in ``dv/coverage/exclusions.vlt``, a Verilator configuration file that
every bench build reads, each with its reason. Today it excludes only the testbench code
under ``dv/`` and the macro models under ``syn/``, so every line of ``rtl/`` counts.

``make coverage`` also reads the cover report of each top-level build. A cover point that
no case hits fails the target unless ``dv/coverage/unhit_cover.tsv`` lists it with its
reason.

``make coverage`` measured these figures after the last full ``make test``. Every cover point of the
top-level bench was hit on both builds (101 on the large build and 85 on the small one), so
``dv/coverage/unhit_cover.tsv`` is empty.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Build
     - Lines
     - Branches
   * - Large
     - 98.1 percent, 4,570 of 4,658
     - 96.2 percent, 28,567 of 29,682
   * - Small
     - 98.1 percent, 4,546 of 4,636
     - 96.0 percent, 25,344 of 26,389

Mutants
-------

``make mutants`` checks that the unit testbenches catch one-line faults. The table
``dv/mutants/table.tsv`` holds one row a fault: the unit, the file and line, the old and new
text, and the make target that must catch it. These are deliberate test bugs. Each is applied
to a copy of the tree and never to the product, and the row is killed when its target fails
in that copy (an assertion, a mismatch or the cycle watchdog). A build error or a wall-clock
time-out is reported and never counts as a kill.

``scripts/mutants.py draw`` picks the lines with ``shuf`` from a seeded source, 30 rows
across the units by a fixed share, half in control logic. Reset branches, loop headers,
port connections, declarations and assertions are never drawn, nor a line that carries or
once carried a row. The fault is the first operator of a fixed list that fits the line. The
table is committed before any run, and rows are only ever added. A row whose code moved to
another line or file follows it (``scripts/mutants.py relocate``), and a row whose line is
gone, or which does not build, moves to ``dv/mutants/removed.tsv`` with its reason, after
which the unit's share is drawn again.

A row that survives its test needs a new test or a proof. ``dv/mutants/proofs.tsv`` names
the make target that proves a row equivalent with eqy, and ``make mutants`` starts those
targets with the rows and reads a target's result for every survivor it names: rows 16 and
17 by ``make eqy-ctr-cache``, row 21 by ``make eqy-root-ring`` and row 38 by ``make
eqy-line-dp-pad``, which uses Yosys's ``equiv_`` passes instead of eqy. At most two rows may be
waived with a written reason instead, and rows 10 and 23 are. A proved row counts as passed
and a waived one as skipped in the closing line.

After the storage rework of the units, rows 14, 19, 28 and 31 lost their lines and moved to
``dv/mutants/removed.tsv``, and rows 33 to 36 were drawn for their units. Row 35 makes the
recovery tree's store read wait for a metadata read, which hangs the sweep. It first ran out
of wall-clock time, because every later case of ``test-recover`` waited out its own cycle
budget, so a sweep that runs past its budget now ends the run. The proof of row 21 now
leaves the per-slot age compare of the reworked root buffer out of the matching, since its
slots differ between the two rings.

When the large build's write side of the line data path moved onto line-store rows, rows 3
and 5 lost their lines with the old write side and moved to ``dv/mutants/removed.tsv``, and
rows 37 and 38 were drawn for the unit. Row 38 sets the write side's AES request to ones
before every field of it is assigned, so it cannot change the port, and Yosys's
equivalence checker proves it equivalent on both builds. Row 29 followed the AES pad ports' ready to its new line when the
class grant became registered, with the same fault of an OR for the AND.

Row 31 turned the sweep's metadata handshake in ``ime_recover`` into valid or ready. It
survived ``test-recover`` once the memory master registered its metadata ports behind
two-entry buffers, because the sweep's port was then never refused in that bench. The
bench now has a case, ``recover_meta_stalls``, that puts a one-entry slice opening in 30
percent of cycles between the sweep and the memory master, fails unless the port refuses
some requests, and kills the row.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs at the formal configuration
(``ime_pkg::CfgFormal``: two tree levels, two-entry speculative buffers, 3-bit minors). Most
proofs take one unit and replace its neighbours by free inputs held to the protocol of the
interface specification, section Metadata chains. The AES and GHASH results are free inputs
as well. Every property of those proofs holds for any hash values, and so in particular for
a hash that is equal for equal inputs and differs otherwise. Because the units only move
hashes and compare them for equality, each hash, entry and data value in the proof tops
carries one free bit and zeros above it, which still gives every outcome of every compare.

``fv_meta_path`` joins the metadata path instead: ``ime_ctr_cache``, both tree levels,
``ime_pverify`` and ``ime_root``, wired as in ``ime_top``. There a hash must be a function
of its message, or no check could ever pass, so the proof top answers each hash job with the
parity of its 80-byte message under a free constant mask. That value is equal for equal
messages and takes either value for different ones. Memory answers with free data, so any
fetched node or counter block may have been tampered.

Each property sits in a checker module ``dv/formal/ime_<unit>_props.sv`` with its small
auxiliary state. Under ``FORMAL`` the checker states it as an immediate assertion, and
otherwise as a concurrent assertion. ``dv/formal/bind_<unit>.sv`` binds the checkers into
every instance of the unit. ``test-tree``, ``test-csr``, ``test-ctr-cache``, ``test-axi-slv``,
``test-root`` and both top-level builds compile the binds, so every property also runs in ``make test``.
A checker watches one node, chain or line. In a proof that is a free constant, so the proof
covers all of them, and in simulation the checker picks the next one the unit meets. The
proof tops ``dv/formal/fv_<proof>.sv`` hold the environment assumptions, and the
SymbiYosys file of the same name chooses the engine.

.. list-table::
   :header-rows: 1
   :widths: 22 14 40 24

   * - Proof
     - Unit
     - Property
     - Engine and depth
   * - ``fv_release_checked``, task ``order``
     - ``ime_pverify``
     - Releases leave in seq order from seq 0. Nothing is released in or after the cycle
       that shows the lock, and the lock stays until reset
     - abc pdr, unbounded
   * - ``fv_release_checked``, task ``checked``
     - ``ime_pverify``
     - A chain is released only after its end record, and after a check and an expect
       record for every announced pair that are equal and not marked bad. An early release
       also needs a trusted end and a level-0 pair
     - abc bmc3, 11 cycles
   * - ``fv_pop_in_order``
     - ``ime_tree_lvl_buf``
     - The speculative buffer appends in chain order, pops in append order, and pops an
       entry only after a release of its seq or a later one
     - abc bmc3, 20 cycles
   * - ``fv_tree_level``, tasks ``level1`` and ``level2``
     - ``ime_tree_lvl``
     - A fetched node is not written back, not given a trusted update and not hit as cached
       before the release of the chain that its check record names
     - abc bmc3, 12 cycles
   * - ``fv_write_reaches_root``
     - ``ime_root``
     - A speculative UPD from level H is not the root before its release, and in the cycle
       after the release of it or a later chain the root holds it or a newer chain's entry
     - abc bmc3, 14 cycles
   * - ``fv_faults_latched``
     - ``ime_csr``
     - A locking fault report sets LOCKED until reset. FAULT_INFO and FAULT_ADDR read the
       first fault after reset and the saturating count of all reports, and
       IRQ_STATUS.FAULT stays set until it is cleared
     - abc pdr, unbounded
   * - ``fv_drain_bound``
     - ``ime_mode``
     - A warning in RUNNING or SHUTTING_DOWN starts the drain in the next cycle. The drain
       spends at most the commit time and two cycles in which no write holds a counter
       without its B, every chain has ended and the host has taken every B. Then
       ``drain_done_o`` is set, and it stays with HALTED until reset
     - abc pdr, unbounded
   * - ``fv_axi_slv_once``
     - ``ime_axi_slv``
     - Each write burst answered OKAY at its AW handshake gives one LineWrite request for each
       run of its beats on the watched line, and no LineWrite goes out without one owed. Once
       no write burst is open, every owed LineWrite has gone, unless a drain has started or
       the line's merge read failed. A held line request stays as it is, and a request takes
       a free slot in range
     - abc bmc3, 14 cycles
   * - ``fv_minor_step``
     - ``ime_ctr_cache_update``
     - A write answered in the fourth stage of the counter cache writes the row it read with
       its own minor one up and the rest of the block unchanged, and is answered with that
       counter. A write hit without an answer is parked on the overflow list or refused in
       a drain and writes nothing. The data row otherwise changes only by a fill from the
       fetch store or a commit (major one up, minors zero), and no minor is written above
       the configured width
     - smtbmc yices, k-induction at depth 4, unbounded
   * - ``fv_minor_pipe``
     - ``ime_ctr_cache_pipe``
     - A write hit in the fourth stage reads the newest block of its row, that is the last
       block the stage decided to write there, so no increment is lost to a stale read
     - abc scorr, dc2 and pdr, unbounded
   * - ``fv_minor_admit``
     - ``ime_ctr_cache_issue``
     - The entry admits no operation while an older operation in the pipeline that changes
       the same set is in one of its four stages
     - smtbmc yices, k-induction at depth 2, unbounded
   * - ``fv_meta_path``, task ``checked``
     - ``ime_ctr_cache``, both ``ime_tree_lvl``, ``ime_pverify``, ``ime_root``
     - Every property of the counter cache, pipeline, tree level, buffer and verifier
       checkers on the joined path, the verifier's record protocol included
     - abc bmc3, 14 cycles

Each bounded proof and each unbounded one has a ``cover`` task beside it, which must reach
the case its properties are about within the same depth: a release of a chain with an
announced pair, a pop, a chain ending on a node that is still unverified, the release of a
speculative root update, a drain that completes, a read of the fault log after two
reports, a level-1 fetch on the joined path, a LineWrite of the watched line followed by
the close of its burst at the host slave, an answered write, a parked write and a page
commit in the counter cache's fourth stage, a second write hit on one data row of the
pipeline, and an admitted request at its entry. A cover that is not reached fails
``make formal`` like a failed proof, so assumptions that leave nothing to check cannot pass
unnoticed.

Assumptions
~~~~~~~~~~~

``fv_release_checked`` gives every record a seq within the verifier's window ahead of its
head, at most one end record and one due, check and expect record of each level per chain,
no due after the chain's end record, and an end record only once every pair that has a check
or expect record is announced. ``fv_pop_in_order`` drives the buffer as its level does:
intake seqs grow, nothing is appended to a full buffer, a merge hits a valid entry whose
hash job has not been submitted, fetch data and check results come only for entries that
wait for them, releases grow in seq order up to the newest intake, and a pop comes only when
the buffer offers one. ``fv_tree_level`` offers chains in seq order inside the verifier's
window and holds an offered chain until it is taken. Memory and the hash port answer only
requests that are outstanding, in any order, after any delay and with any data and error
bit. The next seq is released only when the level has emitted or ended that chain if it took
it, has sent its check record without the bad mark if it fetched the node, and has sent its
expect record if it announced a pair. Early releases, which a level ignores, are not
driven, and probes are not exercised (``probe_valid_i`` and the
returned pins are zero). ``fv_write_reaches_root`` offers chains from level H in seq order
inside the window, gives each the entry of its own seq with the top bit set, releases a
chain taken at the root only after the root's end record for it, and keeps start, root load,
commits and the record port idle. ``fv_faults_latched`` leaves every input of ``ime_csr``
free. ``fv_drain_bound`` assumes what ime_root and the rest of the engine give the drain: the
record commit is answered within 24 cycles, and once the drain has nothing left to wait for,
no write takes a counter. Chains may become live again and ime_root is busy during the
commit, but the bound counts only the cycles in which the drain has nothing to wait for. The
other inputs are free. The simulation checkers assert both assumptions, with 64 cycles for
the commit.

``fv_axi_slv_once`` leaves the host port free, apart from AXI4 rules: a held AW, AR or W
stays as it is, and no INCR burst crosses a 4 KiB boundary. The region size is a free
constant up to the formal maximum, and running, lock, accept and the line requests' ready
are free, the drain never falling once set. The counter cache and ``ime_line_dp`` are free
inputs that answer only what is outstanding: a write answer for a LineWrite that has none
yet, a finished LineRead or LineRmwRead for a request of that slot, and a finished LineWrite
only after its write answer, each with a free response and held until taken. Data are
zero, because no property reads them, and the re-encryption line locks stay idle.

``fv_minor_once``, which ``make formal`` does not run yet (see below), drives
``ime_ctr_cache`` as the host slave, the tree and the verifier do.
Line requests are held until taken and stay within the host slave's slots: at most two
LineRead requests and two requests of write slots (LineWrite or LineRmwRead) wait for their
counters. Memory answers outstanding reads in any order and after
any delay, with a free major bit and free 3-bit minors for the lines in use, and write
answers come at any time. Hash jobs are answered in any order with a zero hash, and memory
answers carry no error, because the cache only moves hashes and reports errors. End records
come for chains that the cache has sent, at most one a chain, on any of the three end ports.
Releases go in seq order, each once its chain has been sent and has ended and, for a VERI
chain, has sent its check record. Probe answers follow a taken probe, re-encryption answers
follow a hand-off, and the lock, drain, record state, flush and stop-loss interval (1 to 8,
fixed once set) are otherwise free, the first two never falling once set.

The requests use lines 0 and 1 of pages 0 to 3, which all fall in level-1 node 0. This is
enough for the property, because the cache decides on a line through its page (set, tag and
MSHR) and its own minor only. Two lines of one page give the writes of another line that
change the block between two writes of the watched line, and four pages over the single
two-way set of the formal configuration give eviction, write-back and a fetch again. The
watched line is any of them.

``fv_minor_step`` leaves every input of ``ime_ctr_cache_update`` free: the operation, its
second-stage decision, the way state, the data row read for it, the fetch store's row, the
drain, and the re-encryption and commit hand-offs. It assumes only that both rows hold
minors within the configured 3 bits. Without it, a row with minor 127, the top of the 7-bit
field, is raised to 0, because the stage parks a write only at the configured top (7). For
the store it holds as long as every row that a write hit reads was written by the fourth
stage, which a valid tag implies, because the proof's own ``minors_in_range`` shows that
increments, commits and fills write no minor above 7 when the rows they read hold none.
That step from the tag is not proved. For the fetch store it rests on the tree's check,
because a fill copies only a block whose check has passed, and no proof covers that part.

``fv_minor_pipe`` replaces the entry, MSHRs, waiting lists, hash loader and memory around
``ime_ctr_cache_pipe`` by free inputs. It assumes what ``fv_minor_admit`` proves: an
operation enters only while no operation that changes its set is in the four stages. Line
requests use lines 0 and 1 of pages 0 to 3 with any op and slot, and fetched blocks carry a
free major bit and two free 3-bit minors. Page commits, and the hash loader's and write-back
reads of the data store, are free. Storage starts at zero as in ``fv_meta_path``, and the
watched row is a free constant. ``fv_minor_admit`` leaves every input of
``ime_ctr_cache_issue`` free apart from set indices within the set count. With the single
set of the formal configuration, this means that nothing is admitted while a write, fill,
sweep or commit is in the stages.

``fv_meta_path`` keeps the same line requests, limits and re-encryption answers in task
``checked``, without flush and with the record always open, and raises the lock from the
verifier's lock and from every unit fault but a memory error, as the register block does.
Each of the three memory ports answers outstanding reads in any order and after any delay,
with a free counter block (a major bit and two minors) at level 0 and three free entry bits
at the levels. The hash ports answer outstanding jobs in any order with the parity described
above. The verifier's own record assumptions, which ``fv_release_checked`` makes, are
assertions here, because the levels and the root produce those records. Tasks ``reach`` and
``drain`` put a source of level-0 chains in place of the counter cache, so that UPD chains
enter level 1 from the first cycles. The source sends consecutive seqs, holds a chain until
it is taken, keeps no more chains live than the verifier's window of four, gives a VERI
chain a fetched child and its level-0 check record with a free hash, and uses children in
three level-1 nodes. In task ``drain`` no chain is offered once the drain has started, and
every memory and hash port must answer at least every two cycles while it has an
outstanding request.

Storage starts at zero in both proofs: after reading the design, every register that the
RTL does not reset and that is not a free constant of a checker or of the mask gets an
initial value of zero. The tools can then drop the register bits that the proof top holds
at zero, which ABC's signal correspondence did for ``fv_minor_once`` (5,149 registers to
1,081). It narrows the proofs to runs whose RAMs and FIFO storage start at zero. The unit
and top-level benches start from random initial values (``--x-initial unique``), so
simulation still exercises other starting contents.

Bounded depths
~~~~~~~~~~~~~~

The depths are those that ``make formal`` can afford, since the solver time grows about
threefold a cycle beyond them. Each is chosen to reach past the shortest case of its
property, which the cover task finds.

- The verifier takes end and due records through one register and pair records through
  two. The first release of a chain with a pair is reached at cycle 5. With a window of
  four chains, 11 cycles reach the release of a chain whose slot an earlier, released chain
  has used, which is the shortest case in which one chain's records could let another pass.
- The buffer reaches its first pop at cycle 3. In 20 cycles its two entries can be appended,
  merged and popped several times over, which covers every order of those steps on a full
  buffer.
- A tree level reaches a chain that ends on a node it fetched for an earlier chain at cycle
  9, and 12 cycles leave three more for memory, hash and release delays. The bound does not
  reach a buffer pop inside the whole level, which is why the buffer has its own proof, and
  it does not cover long memory delays, which the ``test-tree`` cases and the Murphi models
  do.
- The root releases a speculative update at cycle 4 at the earliest. In 14 cycles the
  two-entry root buffer can fill, stall a chain and drain twice.
- The host slave hands the first LineWrite of a line to the counter cache at cycle 9 and
  closes its burst at cycle 14 at the earliest, with finished lines held until taken, which
  its cover task shows at depth 15. The proof itself is bounded at 14 cycles (0 to 13),
  because ABC had not finished cycle 14 after 12 minutes. It therefore checks that no
  LineWrite goes out without an accepted write line, for one or two short bursts, a partial
  write up to its merge read and a drain or lock in any cycle, and it checks the held
  request and the slots. It does not reach a write burst that closes after its LineWrite,
  so the rule that every owed LineWrite has gone once no burst is open is checked only in
  simulation, by the same checker in ``test-axi-slv`` and both top-level builds.
- On the joined path level 1 fetches its first node at cycle 9, after the counter cache's
  first miss and VERI chain, which the cover task shows. The fetched node's check record
  comes at cycle 15 and the first counter for a write at cycle 21, so the 14 cycles of task
  ``checked`` check the path's start-up and its first fetches only. Those cycle figures
  were measured before the counter cache's current pipeline, which alone gives its first
  write counter at cycle 31 in ``fv_minor_once``, so no answered write and no finished drain
  lie within this bound. The solver time grows
  about threefold a cycle at this depth.

What is not proved
~~~~~~~~~~~~~~~~~~

These items of the acceptance list still have no closed proof:

- every accepted write raises its minor exactly once. The property is split at the port
  between ``ime_axi_slv`` and ``ime_ctr_cache``. The host slave's share (one LineWrite for
  each accepted write line, none for a refused one) is ``fv_axi_slv_once``, bounded at 14
  cycles. The counter cache's share (one write answer and one raised minor for each
  LineWrite it takes) is ``fv_minor_once`` with the checker ``ime_ctr_cache_props``, and it
  has not closed. Its cover task now reaches the first counter for a write at cycle 31 and
  the first raised minor at cycle 37 (``sby`` cover at depth 40, 100 s). ABC's BMC took
  300 s to reach cycle 23, ABC's PDR gave no result in about 45 minutes, and no
  strengthening invariants for k-induction over the cache's MSHRs, waiting lists and stores
  have been written. ``make formal`` therefore does not run it. ``fv_minor_step`` proves
  the increment step of that share without a bound, on the fourth stage alone: each write
  answered there raises the addressed minor by exactly one in the row it read.
  ``fv_minor_pipe`` and ``fv_minor_admit`` add, also without a bound, that the row read is
  the newest one, because the entry admits nothing into a set that an older operation still
  changes. Together they show that each answered write adds exactly one to the newest
  stored minor of its line. Still not proved are that each LineWrite taken reaches the
  fourth stage as an answered write exactly once, through the MSHRs, waiting lists, replays
  and overflow parking, and that the block handed to memory carries every increment (a
  persist reads its row when it leaves the queue). Each part's assumptions about the other
  are asserted in the other's checker, as the table below shows, and both checkers run in
  their unit benches and in both top-level builds;
- a write reaches the root through every level. Task ``reach`` of ``fv_meta_path`` starts
  chains at level 1 from a free source, but no UPD chain reached the root within 22 cycles,
  so ``make formal`` does not run it. ``ime_path_props`` asserts in the top-level bench that,
  once no chain is live at level 0, the root has taken an UPD chain at least as new as the
  watched one;
- the drain bound of the whole engine. Task ``drain`` of ``fv_meta_path`` did not reach a
  drain that ends after an UPD chain within 22 cycles and is not run by ``make formal``.
  ``fv_drain_bound`` covers ime_mode's share, the worst-case drain cases measure the rest,
  and ``ime_path_props`` asserts in the top-level bench that no chain is live at level 0
  after the build's drain bound once the drain has started.

The split of the minor property rests on these assumptions and the checks that discharge
them.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Assumption
     - Made by
     - Asserted by
   * - A held line request stays as it is, its op is one of the three line ops, and a slot
       has one request at a time (at most two reads and two write-slot requests)
     - ``fv_minor_once`` (``ime_fv_host``), ``fv_meta_path``
     - ``ime_axi_slv_props`` (``line_request_held``, ``line_request_slot``), proved in
       ``fv_axi_slv_once`` and run in ``test-axi-slv`` and the top-level bench
   * - A write answer names a slot with a LineWrite waiting for it
     - ``fv_axi_slv_once``
     - ``ime_ctr_cache_props`` (``write_answer_waiting``), in ``fv_meta_path`` task
       ``checked``, ``test-ctr-cache`` and the top-level bench
   * - A finished line comes only for an outstanding request of its slot, a LineWrite only
       after its write answer, and is held until taken
     - ``fv_axi_slv_once``
     - Not asserted. ``ime_line_dp`` finishes a line only after taking its counter, which
       the top-level bench exercises
   * - The data row and the fetch store's row read by the fourth stage hold minors within the
       configured width
     - ``fv_minor_step``
     - ``minors_in_range`` in the same proof for the rows the fourth stage writes. Not
       asserted for the fetch store, whose blocks are filled only after the tree's check
   * - The entry admits no operation into a set that an older operation in the stages
       changes
     - ``fv_minor_pipe``
     - ``ime_ctr_cache_issue_props`` (``admitted_set_clear``), proved in ``fv_minor_admit``.
       ``ime_ctr_cache_pipe_props`` asserts it at the pipeline in ``fv_meta_path`` task
       ``checked``
   * - Memory, hash, end, check and release answers follow the protocol of Metadata chains
     - ``fv_minor_once``
     - The tree level, verifier and root proofs and checkers above, and ``ime_path_props``

Internal signals
~~~~~~~~~~~~~~~~

``ime_tree_lvl_buf_props`` is bound to the ports of ``ime_tree_lvl_buf``, the speculative
buffer inside ``ime_tree_lvl``: ``alloc_i``, ``merge_i``, ``alloc_entry_i.seq``,
``release_valid_i``, ``release_seq_i``, ``pop_i``, ``head_o``, ``tail_o``, ``valid_o`` and
``entries_o[].seq``, and ``fv_pop_in_order`` drives that module's ports.
``dv/formal/bind_path.sv`` binds ``ime_path_props`` into ``ime_top`` and connects it to
the nets between its units: ``chain_valid``, ``chain_ready`` and ``chain`` of level 0 and
of the root, ``chains_live``, ``lock`` and ``mode_state``. ``fv_meta_path`` wires the same
signals itself. Apart from ``ime_ctr_cache_pipe_props`` below, every other checker and
proof top uses only the ports of its unit.
``ime_axi_slv_props`` reads the AW channel, ``ctl_i.region_log2``, ``running_i``,
``lock_i``, ``drain_i``, ``writes_open_o``, the line request port, ``line_done_i`` and
``line_ack_i`` (op, slot and response) of ``ime_axi_slv``. ``ime_ctr_cache_props`` reads
the request port, the counter port, the metadata request port and ``write_answer_valid_o``
with its slot.

``ime_ctr_cache_update_props`` reads the ports of ``ime_ctr_cache_update``, the fourth
stage inside ``ime_ctr_cache_pipe``, and only ``fv_minor_step`` binds it
(``dv/formal/bind_ctr_cache_update.sv``), so it does not run in ``test-ctr-cache`` or the
top-level builds. ``ime_ctr_cache_pipe_props`` is bound into ``ime_ctr_cache_pipe`` by
``fv_minor_pipe`` and ``fv_meta_path`` and reads the pipeline's internal nets: the admitted
operation (``s0_take``, ``s0_op.set``), the fourth stage (``s4_valid_q``, ``s4_act_q``,
``s4_q``), the data store's read data and the store write that the fourth stage decides
(``data_we``, ``data_waddr``, ``data_wdata``). ``ime_ctr_cache_issue_props`` reads the
ports of ``ime_ctr_cache_issue`` and is bound by ``fv_minor_admit`` only. None of the three runs in
simulation.

Running
~~~~~~~

``make formal`` runs the proofs and covers ``FORMAL_JOBS`` at a time (3 by default), each
with a wall-clock limit of ``FORMAL_TIMEOUT`` seconds (900), and prints each result and its
time. Anything but PASS, a time-out included, fails the target. The work folders are in
``build/formal``, with the counterexample trace of a failed proof. As a check of the
checks, two faults were planted in copies of the RTL: an ``ime_pverify`` that passes a chain
without its end record fails ``release_checked`` at cycle 2, and a buffer that pops its
head without a release fails ``pop_after_release`` at cycle 2. For the counter cache's
store share, a fourth stage that also clears minor 0 when it raises minor 3 fails
``write_raises_one`` at step 1, a pipeline that reports no stage as busy fails
``write_reads_newest`` at step 7, and an entry that admits a read into a busy set fails
``admitted_set_clear`` at step 1. A pipeline that reports only its first two stages as busy
still passed a 16-cycle bounded check of ``fv_minor_pipe``, so that property alone does not
show the wait on the last two stages to be needed.

``make formal`` passed all 16 runs in 303 s of wall time with ``FORMAL_JOBS=2`` in the last
``.ci/run``, beside ``make test``. Each time below includes reading and preparing the
design, which takes most of it in the shorter runs. On a machine loaded far beyond its
cores the conversion of a tree level for abc has taken more than 900 s, and preparing
``fv_meta_path`` took 19 minutes, so ``make formal`` can time out there. With
``fv_axi_slv_once`` added, ``make formal FORMAL_JOBS=2`` passed all 18 runs in 182 s of
wall time on a shared machine, where ``fv_axi_slv_once`` took 141 s (prove) and 109 s
(cover). With the three proofs of the counter cache's store share added, ``make formal
FORMAL_JOBS=2`` passed all 24 runs in 219 s of wall time on a shared machine, and the table
gives their times from that run. The other runs took less than before there, and the table
keeps their earlier times. A second run on the final sources, with the machine more loaded,
passed all 24 in 370 s, where ``fv_minor_pipe`` took 182 s to prove.

.. list-table::
   :header-rows: 1
   :widths: 50 14 14

   * - Run
     - Result
     - Time (s)
   * - ``fv_meta_path.checked``
     - PASS
     - 164
   * - ``fv_meta_path.checked_cover``
     - PASS
     - 116
   * - ``fv_tree_level.level1``
     - PASS
     - 32
   * - ``fv_tree_level.level2``
     - PASS
     - 25
   * - ``fv_tree_level.level2_cover``
     - PASS
     - 75
   * - ``fv_release_checked.order``
     - PASS
     - 75
   * - ``fv_release_checked.checked``
     - PASS
     - 23
   * - ``fv_release_checked.checked_cover``
     - PASS
     - 12
   * - ``fv_pop_in_order.prove``
     - PASS
     - 16
   * - ``fv_pop_in_order.cover``
     - PASS
     - 4
   * - ``fv_write_reaches_root.prove``
     - PASS
     - 30
   * - ``fv_write_reaches_root.cover``
     - PASS
     - 5
   * - ``fv_faults_latched.prove``
     - PASS
     - 10
   * - ``fv_faults_latched.cover``
     - PASS
     - 3
   * - ``fv_drain_bound.prove``
     - PASS
     - 8
   * - ``fv_drain_bound.cover``
     - PASS
     - 4
   * - ``fv_axi_slv_once.prove``
     - PASS
     - 141
   * - ``fv_axi_slv_once.cover``
     - PASS
     - 109
   * - ``fv_minor_step.prove``
     - PASS
     - 2
   * - ``fv_minor_step.cover``
     - PASS
     - 1
   * - ``fv_minor_pipe.prove``
     - PASS
     - 74
   * - ``fv_minor_pipe.cover``
     - PASS
     - 2
   * - ``fv_minor_admit.prove``
     - PASS
     - 1
   * - ``fv_minor_admit.cover``
     - PASS
     - 0

Gate-level checks
-----------------

Two targets run the small build's synthesized netlist outside ``make test``.
``make gate-reset`` starts it from unknown state in Icarus with the cells' own models and
checks that every control output is known in reset and for 64 cycles after it, after first
checking that some control output is unknown before reset. ``make gate-test`` runs one
top-level case on the netlist in Verilator, with our own models of the ASAP7 flip-flops and
latches. ``make gate-root`` first runs the ``ime_root`` unit bench on that unit's small
netlist from ``make synth-block BLOCK=ime_root CFG=small``, which shows the cell models
and the netlist conversion on a unit that builds in two minutes. The synthesis document,
Gate-level checks, gives what was run and how long it took.

Status
------

``make crypto-check`` passes with 1,286 comparisons. The top-level bench runs against the
whole engine with ``ime_recover`` and ``ime_reenc`` in place, and every case that fails
stands in the known issues list with its reason.

On both builds the crash sweeps run at every cycle of their windows, each in four parts:
the traffic sweeps for N = 1, 4 and 8 and the drain sweep, whose 2.2 million cycles on the
small build made it the longest case of ``make top-small`` before it was split. The
recovery cases pass on both builds. The re-encryption cases pass on both builds, except
where the known issues list says otherwise.
