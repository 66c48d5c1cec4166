Synthesis
=========

Both builds are synthesized for the ASAP7 PDK with the stock OpenROAD flow and timed at
480 MHz (2,083 ps) at the slow and the fast corner. We run the flow in place from
``$FLOW_HOME`` and keep only our own files in ``syn/``: the flow configuration, the
constraints, one synthesis top for each unit, the timing report script and the simulation
models of the SRAM macros.

Running
-------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Command
     - What it does
   * - ``make synth``
     - Synthesizes and times both whole builds, ``ime_top_small`` and ``ime_top_large``,
       from the integrated file list with the module hierarchy kept. It prints the unit
       table of each build and the summary, and says whether the small build is under the
       target of 200,000 cells without SRAM macros. ``SYN_BUILDS=small`` or
       ``SYN_BUILDS=large`` runs one build, and its line replaces that build's line in the
       summary.
   * - ``make synth-block BLOCK=ime_aes CFG=small``
     - Synthesizes one unit in the large or small build through its top in
       ``syn/wrappers/<BLOCK>_syn.sv``. BLOCK is ``ime_aes``, ``ime_ghash`` or
       ``ime_line_dp``.
   * - ``make ram-macros``
     - Simulates the RAM wrappers mapped onto the macro models against an array model.
       It is part of ``make test``.

A whole build always keeps the larger modules apart, so that the cell counts and the unit
table come from one netlist. For a unit, ``SYN_HIERARCHY=1`` does the same, so that
``synth_stat.txt`` lists cells by module. ``SYN_CORES`` sets the OpenROAD threads (4 by default). Every run starts from
an empty work folder, so its reports always match the sources it read. On a shared
eight-core machine the units took from 4 minutes (``ime_ghash``, small) to 49 minutes
(``ime_aes``, large), with at most 2.4 GB of memory.

A whole build is synthesized in parallel jobs. The flow's front end elaborates the top
once from the integrated file list, and every unit below ``ime_top``
(``u_aes``, ``g_level[3].u_level`` and so on) becomes a job with the unit's module as its
top. One more job takes the top's own logic, with the units as boxes. Each job runs the
flow's synthesis step unchanged on its part of the elaborated design, in its own folder
under ``build/syn/<build>/jobs/``, and ``SYN_JOBS`` jobs (4 by default) run at a time, the
largest first. The flow then joins the job netlists into one netlist of the whole build
and loads it, so the timing report covers the paths between units as well. The run stops
if a job fails, or if a module of the joined netlist is missing, defined twice or left
unused. ``synth_stat.txt`` holds the statistics of every job followed by the area of the
whole build. ``make synth-block`` runs a unit in one process.

A unit needs its own synthesis top because the configuration struct cannot be set from the
command line. Each top instantiates the unit with ``CfgLarge`` or ``CfgSmall`` picked by a
one-bit ``Small`` parameter, which the flow sets, and brings every port of the unit out
unchanged. The unit's lint and elaboration targets use the same top. A new unit gets a top
in ``syn/wrappers/`` and its file list in ``SYN_LIST_<unit>`` in ``syn/syn.mk``.

Reports
-------

Every run writes to ``build/syn/<name>/``, where the name is ``ime_top_small``,
``ime_top_large`` or ``<unit>_<build>``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``summary.txt``
     - One line: standard cells, flip-flops, SRAM macros, worst setup slack at the slow
       corner, logic levels on that path and worst hold slack at the fast corner
   * - ``units.txt``
     - Standard cells, flip-flops and macros of every unit, largest first
   * - ``timing.rpt``
     - Cell and macro counts, the unit table, setup summary at the slow corner, the ten
       worst endpoints with slack, logic levels, start and end, hold summary at the fast
       corner, and the worst path in full
   * - ``synth_stat.txt``
     - Yosys statistics by cell type and the chip area
   * - ``cell_usage.json``
     - OpenROAD cell usage by type
   * - ``flow.log``, ``report.log``
     - Logs of the synthesis and the timing step. The flow's own logs and netlist are in
       ``orfs/``.

The one-line summary is printed at the end and collected in ``build/syn/summary.txt``, one
line a run. A unit in the table is the instance below the top (``u_aes`` for ime_aes), with
the generate block in front of it where there is one (``g_level[3].u_level`` for level 3
of the tree). Cells of the top's own glue logic count as ``top``.
The target fails if the flow fails, if the netlist has no constrained path, or if a
section of ``timing.rpt``, the area in ``synth_stat.txt``, the summary line or a unit table
is missing.
Negative slack and a missed cell target are results and do not fail the target.

Logic levels count the cells on a path after its launching flop, macro or input port.

Flow settings
-------------

``syn/config.mk`` is shared by every run. The sources are read by the slang frontend, and
``SYNTH_ARGS = -noabc`` removes the generic ABC pass inside Yosys. The flow still maps to
the cell library with its own ABC step against the slow-corner libraries (``CORNER = WC``).
The adder map file is empty, so adders are mapped by ABC like other logic rather than onto
the library's full-adder cells. ABC maps with the flow's area script by default
(``SYN_ABC_AREA=1``), because a whole small build mapped with its speed script had not
finished after more than two hours. ``SYN_ABC_AREA=0`` selects the speed script. The
flow is given ``TERM`` and a short ``TMPDIR``, since ABC can hang without them. Timing uses the corners ``WC`` (SS, 0.63 V, 100 C) and ``BC`` (FF,
0.77 V, 25 C). The fakeram and fakeregfile libraries have one corner only, so the same
library is read at both corners.

The flow stops when Yosys infers an array of more than 4,096 bits (its
``SYNTH_MEMORY_MAX_BITS``, left at that value). Arrays in the RAM wrappers never reach that
check because they become macros, so the stop catches a flop array elsewhere, in a FIFO or
a local table, that breaks the rule that arrays over 4,096 bits are RAMs.

Constraints
-----------

``syn/constraint.sdc`` serves every unit and the top.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Item
     - Value
     - Applies to
   * - Clock ``clk``
     - 2,083 ps
     - ``clk_i``
   * - Input delay, maximum
     - 520.75 ps
     - every input except ``clk_i``
   * - Input delay, minimum
     - 20 ps
     - every input except ``clk_i``
   * - Output delay, maximum
     - 520.75 ps
     - every output
   * - Output delay, minimum
     - -10 ps
     - every output
   * - False path
     - 
     - to every asynchronous set and reset pin

A unit talks to its neighbours flop to flop, so an input or output gets a quarter of the
cycle on its side. A path that runs straight from an input to an output is therefore left
with half a cycle. The minimum values stand for the neighbour's fastest clock-to-output
(20 ps) and its hold time (10 ps).

Only data pins are timed. Before placement the reset is one unbuffered net that reaches
every flop, so recovery and removal at the asynchronous pins would measure a net that does
not exist yet. The constraint file cuts them with
``set_false_path -to [all_registers -async_pins]``. The reset tree is built in layout, and
a layout run must time these checks, so that line has to go there.

Synthesis timing has no wires. The netlist is not placed, so the delays include pin loads
but no wire capacitance, the clock is ideal and hold is checked without clock skew. A path
with little slack here can fail after placement.

SRAM macros
-----------

``ime_ram_1p`` and ``ime_ram_1r1w`` keep their behavioral model in every simulation. When
``IME_ASAP7_SRAM`` is defined, which only the synthesis configuration does, an array of
more than 4,096 bits is built from macros. A smaller array is built from macros as well
when its best tiling has a smaller footprint than flops, which we count at 0.8 um^2 a bit
(the flop with its write enable and its share of the read mux, as measured on a flop array
of 32 x 128 in the small build). A shallow array, 4 x 64 for example, stays in flops. The
single-port wrapper uses the ``fakeram7`` macros and the one-read one-write wrapper uses
the ``fakeregfile`` macros. We use our own define rather than ``SYNTHESIS`` because
``make elab`` reads the design through Yosys, which sets ``SYNTHESIS`` and has no macro
models.

The wrapper picks the macro whose tiling has the smallest footprint, counting the 2 um
placement halo around each macro, and the fewer macros on a tie. The array is split into
rows of macro depth and columns of macro width. The write data is padded with zeros in the
last column, only the addressed row is enabled, and a small register holds the row of the
last read to select the output. The fakeregfile write mask is tied high.

Some examples, each checked by ``make ram-macros`` or in a synthesized unit:

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Array (depth x width)
     - Wrapper
     - Macros
   * - 192 x 128
     - ``ime_ram_1r1w``
     - 4 ``fakeregfile_128x64``, 2 rows of 2
   * - 40 x 128
     - ``ime_ram_1r1w``
     - 2 ``fakeregfile_64x64``, 1 row of 2
   * - 40 x 193
     - ``ime_ram_1r1w``
     - 4 ``fakeregfile_64x64``, 1 row of 4
   * - 256 x 512
     - ``ime_ram_1p``
     - 2 ``fakeram7_256x256``
   * - 300 x 40
     - ``ime_ram_1p``
     - 10 ``fakeram7_64x21``, 5 rows of 2
   * - 64 x 128
     - ``ime_ram_1r1w``
     - 2 ``fakeregfile_64x64``, 1 row of 2
   * - 9 x 512
     - ``ime_ram_1r1w``
     - 12 ``fakeregfile_32x46``, 1 row of 12

We simulate the macros with our own models in ``syn/models/`` rather than the Verilog that
comes with the platform. A read returns the word one cycle after the read enable, the output holds when there is no read,
and a read of the word written on the same edge returns the old word. That is the
behaviour the wrappers promise, so a real macro must be checked for the same-address case
before it replaces these. ``make ram-macros`` builds nine arrays through the macro branch
(row, column and partial tilings of both wrappers) plus one array of exactly 4,096 bits,
runs random traffic with many same-address reads and writes, and compares every read with
an array model. It also checks the macro and tiling that each array picks.

Results
-------

Each figure below was measured by the make target in its row, on sources whose unit tests
passed. Slack is before placement, as explained above. The ime_aes and ime_ghash rows were
mapped with the flow's speed script, before the area script became the default, and the
ime_line_dp rows with the area script.

.. list-table::
   :header-rows: 1
   :widths: 14 8 12 10 7 11 12 10 19

   * - Block
     - Build
     - Standard cells
     - Flip-flops
     - Macros
     - Setup slack, WC (ps)
     - Register to register, WC (ps)
     - Hold slack, BC (ps)
     - Measured by
   * - ime_aes
     - small
     - 112,347
     - 7,516
     - 12
     - +212.9
     - +525.0
     - -6.5
     - ``make synth-block BLOCK=ime_aes CFG=small``
   * - ime_ghash
     - small
     - 33,001
     - 2,195
     - 0
     - +508.5
     - +908.8
     - +26.1
     - ``make synth-block BLOCK=ime_ghash CFG=small``
   * - ime_line_dp
     - small
     - 32,668
     - 5,528
     - 34
     - +288.6
     - +624.3
     - -30.0
     - ``make synth-block BLOCK=ime_line_dp CFG=small``
   * - ime_line_dp
     - large
     - 88,615
     - 11,280
     - 56
     - -544.5
     - -287.8
     - -30.0
     - ``make synth-block BLOCK=ime_line_dp CFG=large``

Before the changes below, the same targets gave 141,421 cells and 12,098 flip-flops for
ime_aes and 42,539 cells and 2,705 flip-flops for ime_ghash in the small build. The
reductions come from these changes:

- The S-box is the depth-16 Boyar and Peralta network of 34 ANDs and 94 XORs. The
  composite-field S-box it replaces mapped to about 370 cells a byte.
- The CMAC message store has 16 slots a pipeline (8,192 bits), so it is built from 12
  ``fakeregfile_32x46`` macros instead of 4,096 flops.
- The multiplier uses two levels of Karatsuba and passes one reduced 128-bit sum between
  its stages.
- Pipeline stages of the multiplier and the GHASH side data run without enable muxes.

The timing step of the ime_aes run stopped on a report script that was being edited
while it ran, so it was run again on the same netlist with the final script through the
flow's ``run`` target. Its worst setup path runs from a hash request (``hash_req_i``)
through the class arbiter and the slot choice to the busy flags of the CMAC slots, 22
levels in the three quarters of a cycle that the input budget leaves. The 12 macros are
the CMAC store. Its 512 hold violations match the width of the store's write data, but we
have not traced them to their endpoints. The macro libraries ask for 50 ps of hold, more
than a flop's clock-to-output at the fast corner or the 20 ps minimum input delay, so a
flop or input that drives a macro pin directly fails. Hold buffers are inserted in layout
after clock tree synthesis.

The read plaintext queue of ime_line_dp keeps only slot and error in flops and the
plaintext in an ``ime_ram_1r1w``, so the large build no longer has a flop array over
4,096 bits, and it synthesizes. In the earlier run its 44 macros were 42
``fakeregfile_128x64`` and two ``fakeregfile_64x64``, and its worst setup path ran from
the tag of a returning memory read (``data_rd_rsp_i``) through the pad check of that slot
to the read address of the ciphertext macros, 20 levels in the three quarters of a cycle
that the input budget leaves. Its worst hold slack, -30 ps, matches an input that drives a macro pin directly
(20 ps against 50 ps of hold), but its violations were not traced either.

Before the changes below, ``make synth-block BLOCK=ime_line_dp CFG=small`` gave 61,755
cells, 10,341 flip-flops and 20 macros (+277.7 ps of setup slack), with 13,180 um2 of
cell and macro area in the Yosys statistics. It now gives 10,521 um2. The changes, each
measured by the same target after it:

.. list-table::
   :header-rows: 1
   :widths: 58 14 14 14

   * - Change
     - Cells
     - Flip-flops
     - Macros
   * - Small-build write pads as rows of one 64 x 128 RAM, lines built one at a time in a
       line register, in place of four flop staging entries
     - 48,561
     - 8,697
     - 22
   * - Line index stored in ``region_log2_max`` - 6 bits (27 in the small build) in the
       fault line RAM and the write side
     - 43,575
     - 8,034
     - 22
   * - Read plaintext queue nine lines deep, so its 4,608-bit array becomes 12
       ``fakeregfile_32x46`` macros
     - 32,668
     - 5,528
     - 34

In the large build the deeper plaintext queue turns 4,096 flops into 12 macros. There the
same target gave 108,571 cells, 15,872 flip-flops and 44 macros (26,833 um2) on the sources
before these changes and gives 88,615 cells, 11,280 flip-flops and 56 macros (24,763 um2)
after them. Both runs miss timing before placement. The worst path, from
``data_rd_rsp_i`` to the read address of the ciphertext macros, ends in one unbuffered
gate driving 40 macro pins, at -509.0 ps before and -544.5 ps after, and the worst
register to register slack went from -243.5 ps to -287.8 ps (40 and 160 violating
endpoints). The +85.2 ps of the earlier large run, with 114,399 cells, was measured before
the synthesis runs mapped with the flow's area script. We have not traced the register
to register paths.

The 40 x 40 fault line RAM alone had mapped to about 9,400 cells in a run with the
hierarchy kept, most of them its 40-way read mux, and the four-line plaintext array to
about 13,300. The twelve ``fakeregfile_32x46`` macros of the plaintext queue have 989 um2
of library area against about 1,920 um2 for the flops they replace, and a 2,516 um2
footprint with their placement halos. The worst setup path of the small build still runs
from the tag of a returning memory read (``data_rd_rsp_i``) to the read address of the
ciphertext macros.

Whole builds
------------

The small build was synthesized whole three times with ``make synth-small``, the small
half of ``make synth``, each time on a clean copy of the sources. The first run shows where
the cells were, the second includes the area changes that followed from it, and the third
the pipelined verifier and the tag RAMs of the large build as well, which are the sources
as they stand. Timing is at the slow corner before placement.

.. list-table::
   :header-rows: 1
   :widths: 30 14 12 8 14 8 14

   * - Sources
     - Standard cells
     - Flip-flops
     - Macros
     - Setup slack, WC (ps)
     - Levels
     - Hold slack, BC (ps)
   * - Before the changes below
     - 1,751,111
     - 205,665
     - 148
     - -2,869.7
     - 146
     - -1.6
   * - After the area changes
     - 1,179,620
     - 109,804
     - 213
     - -2,869.7
     - 146
     - -1.6
   * - With the verifier pipelined
     - 1,174,348
     - 107,871
     - 213
     - -825.5
     - 62
     - -1.6

The target of under 200,000 cells is missed by about a factor of six, and 480 MHz by
825.5 ps. The first run spent
491,000 cells on flop arrays inside the RAM wrappers of 4,096 bits or less (the eight
64 x 64 node stores of each small tree level, the five 32 x 128 line banks of
``ime_recover``), 255,000 on the seven speculative buffers and about 92,000 on the found-minor
write of the recovery line sweep. The changes between the runs were:

- The RAM wrappers also map an array of 4,096 bits or less to macros when the macros take
  less area, as described under SRAM macros.
- ``ime_recover`` writes found minors and counts finished lines per AES lane rather than per
  line slot, and the recovery tree decodes its node writes per level.
- ``ime_line_dp`` keeps the small build's write pads in a row RAM and builds lines one at a
  time (see the unit results).

The second run's units, largest first (``units.txt``):

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Unit
     - Cells
     - Flip-flops
     - Macros
   * - ``g_level[1].u_level``
     - 141,417
     - 9,997
     - 16
   * - ``u_aes``
     - 108,421
     - 7,517
     - 12
   * - ``g_level[2].u_level``
     - 105,819
     - 7,743
     - 8
   * - ``g_level[3].u_level``
     - 89,656
     - 6,747
     - 8
   * - ``u_recover``
     - 81,120
     - 8,881
     - 15
   * - ``g_level[4].u_level``
     - 80,354
     - 6,209
     - 8
   * - ``g_level[7].u_level``
     - 77,233
     - 6,694
     - 0
   * - ``g_level[5].u_level``
     - 76,368
     - 5,943
     - 8
   * - ``g_level[6].u_level``
     - 74,814
     - 5,782
     - 8
   * - ``u_ctr_cache``
     - 72,737
     - 11,195
     - 21
   * - ``u_mem_mst``
     - 68,935
     - 6,872
     - 19
   * - ``u_pverify``
     - 58,900
     - 8,614
     - 0
   * - ``u_axi_slv``
     - 40,169
     - 5,506
     - 25
   * - ``u_ghash``
     - 35,271
     - 2,196
     - 0
   * - ``u_line_dp``
     - 28,219
     - 4,423
     - 35
   * - ``u_reenc``
     - 23,734
     - 3,849
     - 30
   * - ``u_root``
     - 11,177
     - 1,448
     - 0
   * - ``u_csr``
     - 2,735
     - 160
     - 0
   * - ``top``
     - 2,514
     - 1
     - 0
   * - ``u_mode``
     - 25
     - 25
     - 0
   * - ``u_rst_sync``
     - 2
     - 2
     - 0

The seven tree levels take about 645,000 cells between them, where the architecture's
budget left about 60,000 for everything outside the AES pipeline and the multiplier. Each
level keeps its speculative buffer, chain queue, hash jobs and tags in flops, with
lookups by node over every entry, and the buffer alone maps to about 36,000 cells a level.
Moving the buffered node data into RAMs, with only tags and state in flops, and sharing one
set of chain and job logic between the upper levels, are the next steps. ``ime_aes`` is
more than twice its budget of 47,000 cells.

The worst path of the first run, -2,869.7 ps over 146 levels, ran inside ``ime_pverify``
from a pair's registered hash through the 64-bit compare and a serial oldest-mismatch
chain to the fault register. 95,017 endpoints failed. Of the 30,000 worst, 25,875 ended in
tree level 3, 3,446 in level 1 (from the buffer head through the victim choice to the node
store's write address, -695.1 ps), 671 in ``ime_pverify``, and a few in ``ime_recover``
from ``ime_mem_mst`` and ``ime_ctr_cache`` (-577.9 ps).
The second run kept the same verifier, so its worst path is the same, and 37,352 endpoints
fail, most of the others having gone with the flop arrays.

After the second run, ``ime_pverify`` registers a pair's match bit and picks the oldest
mismatch with parallel compares. In a generic Yosys mapping its deepest path fell from 233
to 55 two-input levels, and test-tree, the tamper and merge cases and a cycle-by-cycle
comparison with the old verifier agree. In the third run the worst path, -825.5 ps over 62
levels, runs in tree level 1 from the speculative buffer's head pointer through the victim
choice to the write address of the node store macros, and 39,781 endpoints fail. The second
run's unit table above is within a few thousand cells of the third's.

The large build stopped in synthesis on the flow's memory check, because the tag arrays of
tree levels 1 to 3 (32,768, 14,336 and 6,144 bits) were flops. They are now RAMs read a
cycle ahead, and a Yosys memory pass over the large top with ``IME_ASAP7_SRAM`` (the flow's
``mem_dump.py`` with 4,096 bits) finds no memory over 4,096 bits. The whole large flow has
not been run since, so the large build has no cell count or timing.

What was not run
----------------

``make pnr`` is outside this work for now. Nothing has been placed or routed, the reset
tree has not been built or timed, and no gate-level simulation of a synthesized netlist
has been run. Units other than those above have no synthesis top yet.
