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
the library's full-adder cells. Timing uses the corners ``WC`` (SS, 0.63 V, 100 C) and ``BC`` (FF,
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
passed. Slack is before placement, as explained above.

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

- The S-box is the Boyar and Peralta network of 32 ANDs and 83 XORs. The composite-field
  S-box it replaces mapped to about 370 cells a byte.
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

What was not run
----------------

``make synth`` has no result for either whole build yet. A run of the small build with
the changes above had been mapping module by module for two hours on a shared eight-core
machine, and had reached the first tree level, when these figures were written. The large
build has several times as many modules, and its run was stopped in its generic synthesis
because it could not finish in the time left. The 200,000-cell target of the small build is therefore not measured, and
neither is 480 MHz in the whole builds. The figures above cover single units. ime_aes and
ime_ghash in the large build were not run again after the changes.

``make pnr`` is outside this work for now. Nothing has been placed or routed, the reset
tree has not been built or timed, and no gate-level simulation of a synthesized netlist
has been run. Units other than those above have no synthesis top yet.
