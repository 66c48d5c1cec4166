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
drains on `pf_warn_n`, waiting for the B of every accepted write burst. Both whole builds
have been synthesized and timed. The small build misses the cell target by about a factor
of six and meets 480 MHz before placement by 15.5 ps. The large build misses 480 MHz by
3,490.3 ps, and its worst paths end in one unbuffered gate that drives many SRAM macro
pins. SymbiYosys proofs, the coverage target and `make pnr` are not built. Everything that is not finished or fails is listed in
`doc/known_issues.rst`.

## Measured results

Measured by the top-level testbench with a 100-cycle memory model, `make top-large` and
`make top-small` (both run in `make test`), case names in parentheses.

| Figure | Target | Large | Small | Case |
|---|---|---|---|---|
| Sequential 64-byte reads, warm counter cache (lines a cycle) | at least 0.75, large | 0.800 | 0.200 | top_perf_seq_read |
| Last memory beat to first host beat, counter hit (cycles) | at most 16 | 13 | 16 | top_read_latency |
| The same with the AES pipelines saturated (cycles) | at most 16 | 13 | 16 | top_read_latency_saturated |
| Random full-line writes, 512 GiB region, window whose nodes fit every level's cache (lines a cycle) | at least 0.07, large | 0.0557, missed | 0.0161 | top_perf_random_write |
| Random writes over a 16 MiB window (lines a cycle) | none | 0.0688 | 0.0088 | top_perf_random_write_16mib |
| Uniform random writes over the whole region (lines a cycle) | none | 0.0099 | 0.0050 | top_perf_random_write_uniform |
| Read and write lines in flight, host always ready and with RREADY and BREADY held low | 128 and 64 large, 32 and 8 small | 128, 64 | 32, 8 | top_limit_reads, top_limit_writes, top_limit_host_backpressure |
| Longest drain in the worst-case drain cases (cycles) | at most 4,096 | 3,795 | 1,848 | top_drain_worst, top_drain_worst_reenc, top_drain_worst_large, top_drain_l1_miss_worst |
| Drain of a power failure during an orderly shutdown (cycles) | at most 4,096 | 3,717 | 1,825 | top_shutdown_pf |
| Format of a 256 KiB region (lines a cycle) | none | 0.456 | 0.070 | top_sweep_speed |
| Recovery of a 256 KiB region, N = 4, key load included (lines a cycle) | none | 0.432 | 0.209 | top_sweep_speed |

Re-encryption of one page takes 407 cycles on the large build and 851 on the small one with
the AES pipelines to itself, and 797 and 1,316 cycles when it wins one AES grant in four
against a 128-cycle memory (`make test-reenc`). Every page of that bench run under those
conditions, backpressure included, stays within the drain bound's allowance of 1,024 and
1,536 cycles.

Whole builds through the ASAP7 flow's synthesis, timed at the slow corner at 480 MHz
(2,083 ps) before placement, measured by `make synth-small` and `make synth-large` (the two
halves of `make synth`):

| Figure | Target | Small | Large |
|---|---|---|---|
| Standard cells, SRAM macros excluded | under 200,000, small | 1,209,809, missed | 2,989,420 |
| Flip-flops | none | 119,035 | 241,355 |
| SRAM macros | none | 213 | 621 |
| Worst setup slack, slow corner | at least 0 | +15.5 ps | -3,490.3 ps, missed |
| Worst hold slack, fast corner, before clock tree synthesis | none before layout | -1.9 ps | -1.9 ps |

The seven tree levels take about 635,000 of the small build's cells, `ime_mem_mst` 123,000
and `ime_aes` 106,000. The small build's worst path runs from the memory master's read-data
slot into the recovery line sweep. The large build was run on the sources before the last
changes to `ime_tree_lvl` and `ime_axi_slv`, and its worst path ends in one unbuffered gate
that drives the read address of 128 node-store macros of tree level 1. Unit figures and the history of the runs are in `doc/synthesis.rst`.

## Running

```
.ci/run                       # the CI command: make lint and make elab beside make test, then make mutants
make test-top-small TB_TOP_TEST=top_smoke   # one top-level case
make top-large TOP_PROCESSES=3              # every top-level case of one build, in parallel
make eqy-ctr-cache eqy-root-ring            # equivalence proofs of surviving mutants
make model                    # Murphi protocol models (needs Debian's rumur package)
make synth-block BLOCK=ime_aes CFG=small    # ASAP7 synthesis of one unit
make synth                    # ASAP7 synthesis of both whole builds
```

`make test` runs every unit testbench and the top-level bench on both builds and prints
each target's wall time. The top-level cases that fail today run beside the passing ones
and are reported without failing the run; each is named in `doc/known_issues.rst`. The
tools are Verilator 5, slang, Yosys with its slang frontend, eqy, and Python 3 with the
`cryptography` package, which provides the independent AES, GCM and CMAC values.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog sources and their `.f` file lists (`common.f` first) |
| `dv/` | Unit testbenches, the top-level bench in `dv/tb/`, the crypto reference generator and the code the unit benches share in `dv/common/`, and the mutant table in `dv/mutants/` |
| `doc/` | Interface specification, architecture, design review, protocol models, verification plan, synthesis and known issues |
| `model/` | Murphi models of the chain protocol |
| `syn/` | ASAP7 flow configuration, constraints and synthesis tops |
| `sw/` | C register header `ime_regs.h` |
| `scripts/` | The mutant draw, run and proof scripts |
