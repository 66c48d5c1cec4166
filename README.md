# Esbjerg-IME

Esbjerg-IME is an inline memory encryption and integrity engine for byte-addressable
persistent memory. Every 64-byte line is encrypted with AES-256 in counter mode and
carries a 64-bit GCM tag in the memory's spare ECC bits. Split counters (a 49-bit major
and 64 seven-bit minors a page) are protected by an 8-ary CMAC tree whose 64-bit root stays
on chip. Two builds come from one configuration struct: a large one (512-bit AXI4, for a
CXL memory expander) and a small one (128-bit AXI4, for an edge SoC), both for 480 MHz on
ASAP7 in one clock domain.

```
           APB4         key port        root record port      pf_warn_n   drain_done
             |              |                   |                  |           ^
  +----------v--------------v-------------------v------------------v-----------+------+
  |  ime_csr ---------> ime_aes (AES-256 pipelines, CMAC)      ime_mode   ime_root     |
  |                       ^  ^  pads        ^ hashes                        ^ level H+1 |
  |                       |  |              |                               |           |
host  ime_axi_slv --> ime_ctr_cache --> ime_tree_lvl 1 --> ... --> ime_tree_lvl H      |
AXI4 =>   ^  |           |  level 0        |  check, expect, end records      |         |
  |       |  v           v                 v                                  v         |
  |   ime_line_dp <--> ime_ghash        ime_pverify (in-order release) <------+         |
  |       |               ^  ^                                                          |
  |       |    ime_reenc -+  +- ime_recover    (page re-encryption, format, recovery)   |
  |       |        |                |          share the AES, GHASH and memory ports    |
  |       +--------+-> ime_mem_mst <+--- counter blocks and tree nodes                  |
  +------------------------------|------------------------------------------------------+
                                 v
                   memory AXI4, tag in 64-bit xUSER
```

## Features

- AES-256-GCM per line with a 96-bit IV of line index, major and minor; the tag is the
  first 64 bits of the GCM tag, carried in WUSER and RUSER.
- One GF(2^128) multiplier array with stored powers of H, so a line takes four multiplies.
- 8-ary tree of 64-bit CMAC entries over the counter blocks, a cache and a speculative
  buffer per level, in-order chains checked by a parallel verifier, and merging of updates
  at busy nodes.
- Counter blocks persisted every N updates (N from 1 to 8 at run time), a two-slot root
  record with OPEN, CLOSED, CLEAN and FORMATTING states, idle commits, and a power-fail
  drain.
- Format with a generation in every major, and boot recovery that tries minors up to N
  ahead over several counter blocks at once, rebuilds the tree and compares the root.
- Re-encryption of a page under the next major on minor overflow, its 64 lines pipelined,
  while other pages keep flowing.
- Failed checks answer SLVERR with poison data, log the address and kind, raise an
  interrupt and lock the region until reset.

Large build: four AES pipelines and multipliers, 128 reads and 64 writes outstanding, a
128 KiB counter cache and 256 KiB of tree caches. Small build: one of each, 32 and 8
outstanding, 16 KiB and 32 KiB.

## Status

All twelve units are built and wired into `ime_top` on both builds: `ime_axi_slv`, `ime_csr`,
`ime_ctr_cache`, `ime_aes`, `ime_ghash`, `ime_line_dp`, `ime_tree_lvl`, `ime_pverify`,
`ime_root`, `ime_mem_mst`, `ime_recover` and `ime_reenc`, with the mode block `ime_mode`.
The engine formats a region, recovers from a CLOSED record by trial decryption, starts from
a CLEAN record, re-encrypts a page on minor overflow while other pages keep flowing, and
drains on `pf_warn_n`, waiting for the B of every accepted write burst.

Work reaches the counter cache through update credits, miss credits and one drain-cost
counter in AES passes, and a tree level whose speculative buffer is full folds further
updates into the newest version of their node, so chains on one tree path climb together
instead of one after another. On the large build every drain case whose host does not hold
W beats or BREADY stays under 3,000 cycles, and the two full-credit cases, which do not
reach their load, report that as a known miss. A page that is moving when the region
locks completes and is committed, the lock's CLOSED record follows as soon as nothing is
live, and host reads do not hold back the idle commit. Level-1 nodes are pinned by a
count beside their cache tags. Read answers are steered by memory ID, so no RAM output
decides an answer valid. Round keys and the powers of H sit behind clock gates, and every
synthesis run maps with an ABC area script of ours that takes the clock as its delay
target.

The small build misses its cell target (see below), and the whole builds are listed with
their last timing in `doc/known_issues.rst` and `doc/synthesis.rst`. SymbiYosys proofs run
in `make formal`, and `make coverage` measures line and branch coverage on both builds.
`make pnr` lays out single units, and `make gate-reset` checks the small build's netlist
from unknown state. Everything that is not finished or fails is listed in
`doc/known_issues.rst`.

## Measured results

Measured by the top-level testbench with a 100-cycle memory model unless the row says
otherwise, `make top-large` and `make top-small` (both run in `make test`), case names in
the last column.

| Figure | Target | Large | Small | Case |
|---|---|---|---|---|
| Sequential 64-byte reads, warm counter cache (lines a cycle) | at least 0.75, large | 0.800 | 0.200 | top_perf_seq_read |
| Last memory beat to first host beat, counter hit (cycles) | at most 16 | 12 | 12 | top_read_latency |
| The same with the AES pipelines saturated (cycles) | at most 16 | 12 | 12 | top_read_latency_saturated |
| The same under mixed reads and writes, memory at the premise of the interface specification, other lines' beats not counted (cycles) | at most 16 | 12 | 12 | top_read_latency_loaded, top_read_latency_loaded_16mib |
| The same with held reads and partial writes' reads checked just ahead, memory at the premise, beats interleaved on the small build (cycles) | at most 16 | 12 | 12 | top_read_allowance_held, top_read_allowance_partial, top_read_check_partial_ahead, top_read_check_held_ahead, top_read_check_partials_ahead, top_read_check_random |
| Random full-line writes, 512 GiB region, window whose nodes fit every level's cache (lines a cycle) | at least 0.07, large | 0.0671, missed | 0.0187 | top_perf_random_write |
| Mean counter-miss hold at that load (cycles) | at most 230 mean | 214.0 | 209.4 | top_perf_random_write |
| Random writes over a 16 MiB window (lines a cycle) | none | 0.0794 | 0.0068 | top_perf_random_write_16mib |
| Uniform random writes over the whole region (lines a cycle) | none | 0.0096 | 0.0033 | top_perf_random_write_uniform |
| Read and write lines in flight, host always ready and with RREADY and BREADY held low | 128 and 64 large, 32 and 8 small | 128, 64 | 32, 8 | top_limit_reads, top_limit_writes, top_limit_host_backpressure |
| Addresses accepted beyond the line limits, each direction | exactly 4 | 4 | 4 | top_limit_read_release, top_limit_write_release |
| Longest drain in the worst-case drain cases that reach their load (cycles) | at most 4,096, and under 3,900 large by the architecture's margin | 2,972 | 1,940 | top_drain_worst, top_drain_worst_reenc, top_drain_worst_large, top_drain_l1_miss_worst |
| Drain with the full-credit load, which the cases do not reach (cycles) | at most 4,096 | 1,560 and 1,984, load not reached | 1,115 and 1,194, load not reached | top_drain_full_credits, top_shutdown_pf_worst |
| Drain after writes to a few pages on one tree path (cycles) | at most 4,096 | 814 | 628 | top_drain_path_backlog |
| Drain of a power failure during an orderly shutdown (cycles) | at most 4,096 | 180 | 163 | top_shutdown_pf |
| Reads of other pages during a re-encryption, share of the undisturbed rate | at least three quarters | 0.910 | 0.882 | top_reenc_throughput |
| Format of a 256 KiB region (lines a cycle) | none | 0.244 | 0.075 | top_sweep_speed |
| Recovery of a 256 KiB region, N = 4, key load included (lines a cycle) | none | 0.189 | 0.187 | top_sweep_speed |

Re-encryption of one page takes 532 cycles on the large build and 853 on the small one with
the AES pipelines to itself, and 673 and 1,275 cycles when it wins one AES grant in four
against a 128-cycle memory (`make test-reenc`). Every page whose lines pass stays within
the drain bound's allowance of 1,024 and 1,536 cycles. A page whose every line fails its
check once and is read again takes up to 1,002 and 1,504 cycles over seeds 1 to 12 there,
but that bench's GHASH model is faster than the small build's, whose derived figure is
about 1,930 cycles (see `doc/known_issues.rst`). A page given up because a line fails both
of its reads is followed by no record until reset, so the next boot locks on the OPEN
record and the region must be formatted.

Coverage of `rtl/` from every unit and top-level run of `make test`, measured by
`make coverage`, against a target of 90 percent of lines and of branches on each build:

| Build | Lines | Branches |
|---|---|---|
| Large | 98.2% (5,046 of 5,140) | 95.9% (32,550 of 33,924) |
| Small | 98.1% (5,081 of 5,179) | 95.8% (28,921 of 30,179) |

Units of the small build, through `make synth-block BLOCK=<unit> CFG=small`, timed at the
slow corner at 480 MHz (2,083 ps) before placement, each from a run on the unit's current
sources:

| Unit | Standard cells | Budget | Setup slack (ps) |
|---|---|---|---|
| `ime_tree_lvl`, level 1 | 53,037 | 10,000 | +435.6 |
| `ime_tree_lvl`, level 4 | 23,676 | 50,000 for seven levels | +562.0 |
| `ime_aes` | 62,692 | 56,000 | +657.9 |
| `ime_mem_mst` | 37,620 | 5,000 | +450.0 |
| `ime_ctr_cache` | 36,191 | 10,000 | +53.3 |
| `ime_axi_slv` | 30,013 | 9,000 | +667.2 |
| `ime_ghash` | 29,716 | 30,000 | +666.6 |
| `ime_recover` | 16,800 | 7,000 | +194.5 |
| `ime_pverify` | 10,795 | 4,000 | +1,012.6 |
| `ime_root` | 5,273 | 3,000 | +651.5 |
| `ime_line_dp` | 19,540 | 7,000 | +486.7 |
| `ime_reenc` | 8,496 | 4,000 | +367.6 |

The last whole builds, through `make synth-small` and `make synth-large` (the two halves of
`make synth`), on the sources before the fold into full speculative buffers and the changes
to the lock, the records and the fault log, which have not been synthesized whole:

| Figure | Target | Small | Large |
|---|---|---|---|
| Standard cells, SRAM macros excluded | under 200,000, small | 451,270, missed | 1,452,414 |
| Worst setup slack, slow corner, before placement | at least 0 | +11.6 ps | -694.2 ps, missed |
| Worst hold slack, fast corner, before clock tree synthesis | none before layout | -2.3 ps | -2.3 ps |

The large build's figures are from its last finished run, on sources before the pin counts
were applied a cycle late, the counter cache's cost room was registered and the memory
master's answers were registered per port. Its run on the final sources had not finished
its level-1 job after 45 minutes and has no result. The best large figure of this round,
-220.2 ps, came before the pin counts.

Layout of single units through `make pnr` and the gate-level checks are described in
`doc/synthesis.rst`, with their results.

Unit figures and the history of the runs are in `doc/synthesis.rst`.

## Running

```
.ci/run                       # the CI command: lint, elab, formal and test, then coverage and mutants
make test-top-small TB_TOP_TEST=top_smoke   # one top-level case
make top-large TOP_PROCESSES=3              # every top-level case of one build, in parallel
make coverage                 # line and branch coverage of the last make test
make formal                   # SymbiYosys proofs at the formal size
make eqy-ctr-cache eqy-root-ring eqy-line-dp-pad   # equivalence proofs of surviving mutants
make model                    # Murphi protocol models (needs Debian's rumur package)
make synth-block BLOCK=ime_aes CFG=small    # ASAP7 synthesis of one unit
make synth                    # ASAP7 synthesis of both whole builds
make pnr-block BLOCK=ime_root CFG=small     # ASAP7 layout of one unit
make gate-reset               # the small build's netlist from unknown state, in Icarus (about 3 minutes)
make gate-root                # the ime_root unit bench on its netlist (about 2 minutes)
make gate-test                # one top-level case on the small netlist (has not finished here)
```

`make test` runs every unit testbench and the top-level bench on both builds, with line and
branch coverage counted, and prints each target's wall time. The cases that fail today run
beside the passing ones and are reported without failing the run; each is named in
`doc/known_issues.rst`. The tools are Verilator 5 with `verilator_coverage`, slang, Yosys
with its slang frontend, SymbiYosys, eqy, lcov, and Python 3 with the `cryptography`
package, which provides the independent AES, GCM and CMAC values.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog sources and their `.f` file lists (`common.f` first) |
| `dv/` | Unit testbenches, the top-level bench in `dv/tb/`, the crypto reference generator and the code the unit benches share in `dv/common/`, the SymbiYosys proofs in `dv/formal/`, the coverage exclusions in `dv/coverage/`, the gate-level benches in `dv/gate/`, and the mutant table in `dv/mutants/` |
| `doc/` | Interface specification, architecture, design review, protocol models, verification plan, synthesis and known issues |
| `model/` | Murphi models of the chain protocol |
| `syn/` | ASAP7 flow configuration, constraints, synthesis tops, and the synthesis and layout report scripts |
| `sw/` | C register header `ime_regs.h` |
| `scripts/` | The mutant draw, run and proof scripts, and the coverage summary |
