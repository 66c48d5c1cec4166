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
drains on `pf_warn_n`. The whole small build has been synthesized and timed, and it misses
both the cell target and 480 MHz by a wide margin (see below). The whole large build has
not finished synthesis. SymbiYosys proofs, the coverage target and `make pnr` are not built.
Everything that is not finished or fails is listed in `doc/known_issues.rst`.

## Measured results

Measured by the top-level testbench with a 100-cycle memory model, `make top-large` and
`make top-small` (both run in `make test`), case names in parentheses.

| Figure | Target | Large | Small | Case |
|---|---|---|---|---|
| Sequential 64-byte reads, warm counter cache (lines a cycle) | at least 0.75, large | 0.800 | 0.200 | top_perf_seq_read |
| Last memory beat to first host beat, counter hit (cycles) | at most 16 | 12 | 15 | top_read_latency |
| The same with the AES pipelines saturated (cycles) | at most 16 | 12 | 15 | top_read_latency_saturated |
| Random full-line writes, 512 GiB region, window whose nodes fit every level's cache (lines a cycle) | at least 0.07, large | 0.0554, missed | 0.0167 | top_perf_random_write |
| Random writes over a 16 MiB window (lines a cycle) | none | 0.0669 | 0.0087 | top_perf_random_write_16mib |
| Uniform random writes over the whole region (lines a cycle) | none | 0.0101 | 0.0050 | top_perf_random_write_uniform |
| Longest drain in the worst-case drain cases (cycles) | at most 4,096 | 2,100 | 1,843 | top_drain_worst, top_drain_worst_reenc, top_drain_worst_large |
| Longest drain in any case, a power failure during an orderly shutdown (cycles) | at most 4,096 | 3,795 | 1,782 | top_shutdown_pf |
| Format of a 256 KiB region (lines a cycle) | none | 0.456 | 0.070 | top_sweep_speed |
| Recovery of a 256 KiB region, N = 4, key load included (lines a cycle) | none | 0.432 | 0.208 | top_sweep_speed |

Re-encryption of one page takes 374 cycles on the large build and 850 on the small one with
the AES pipelines to itself, and 744 and 1,281 cycles when it wins one AES grant in four
against a 128-cycle memory (`make test-reenc`). Every page of that bench run under those
conditions, backpressure included, stays within the drain bound's allowance of 1,024 and
1,536 cycles.

Whole small build through the ASAP7 flow's synthesis, timed at the slow corner at 480 MHz
(2,083 ps) before placement, measured by `make synth-small` (the small half of `make synth`):

| Figure | Target | Small |
|---|---|---|
| Standard cells, SRAM macros excluded | under 200,000 | 1,174,348, missed |
| Flip-flops | none | 107,871 |
| SRAM macros | none | 213 |
| Worst setup slack, slow corner | at least 0 | -825.5 ps, missed |
| Worst hold slack, fast corner, before clock tree synthesis | none before layout | -1.6 ps |

The seven tree levels take about 645,000 of those cells. The worst path runs in tree level
1 from the speculative buffer's head through the victim choice to the node store's write
address. The whole large build has not finished synthesis. Unit figures and the
breakdown are in `doc/synthesis.rst`.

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
| `dv/` | Unit testbenches, the top-level bench in `dv/tb/`, the crypto reference generator in `dv/common/`, and the mutant table in `dv/mutants/` |
| `doc/` | Interface specification, architecture, design review, protocol models, verification plan, synthesis and known issues |
| `model/` | Murphi models of the chain protocol |
| `syn/` | ASAP7 flow configuration, constraints and synthesis tops |
| `sw/` | C register header `ime_regs.h` |
| `scripts/` | The mutant draw, run and proof scripts |
