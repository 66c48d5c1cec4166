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
       ``syn/wrappers/<BLOCK>_syn.sv``. BLOCK is ``ime_aes``, ``ime_ghash``,
       ``ime_line_dp``, ``ime_ctr_cache``, ``ime_tree_lvl`` (the level in ``LEVEL``, 1 by
       default), ``ime_pverify``, ``ime_root``, ``ime_mem_mst``, ``ime_recover`` or
       ``ime_reenc``.
   * - ``make synth-report-small``, ``make synth-report-large``
     - Times a whole build's netlist from its last ``make synth-small`` or
       ``make synth-large`` again and writes its reports anew, after a change to the report
       script.
   * - ``make ram-macros``
     - Simulates the RAM wrappers mapped onto the macro models against an array model.
       It is part of ``make test``.
   * - ``make pnr``
     - Lays out every unit in ``PNR_UNITS`` (``BLOCK:CFG`` pairs) one after the other and
       collects their summary lines in ``build/pnr/summary.txt``. It fails on the first
       unit that misses.
   * - ``make pnr-block BLOCK=ime_root CFG=small``
     - Takes one unit through the whole flow, from synthesis to the routed and filled
       layout, and checks its layout report.
   * - ``make gate-reset``
     - Starts the small build's synthesized netlist from unknown state in Icarus and checks
       that every control output is known in reset and after it.
   * - ``make gate-test``
     - Runs one top-level case (``GATE_TEST``, ``top_smoke`` by default) on the small
       build's synthesized netlist in Verilator.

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
       corner, every failing setup endpoint and every failing hold endpoint counted by
       unit (with flop and macro endpoints apart, the worst slack and the start of the
       worst path of each unit), the worst setup path of each failing unit in full, and
       the worst path in full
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
the library's full-adder cells. ABC maps with our area script (``syn/abc_area.script``) by
default (``SYN_ABC_AREA=1``), because a whole small build mapped with the flow's speed script
had not finished after more than two hours. ``SYN_ABC_AREA=0`` selects the speed script. The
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

Clock gates
-----------

Wide registers that load seldom and hold otherwise are clocked through ``ime_clk_gate``, so
they need no hold multiplexer in front of every bit. In simulation, lint and ``make elab``
the wrapper is a latch that is transparent while the clock is low, followed by an AND with
the clock. Under ``IME_ASAP7_CLKGATE``, which only ``syn/config.mk`` sets, it is the
library's integrated clock gate ``ICGx1_ASAP7_75t_R`` (a latch_posedge_precontrol cell). We
instantiate the cell by name because the platform keeps ``ICG*`` out of mapping. Its test
enable (``SE``) is tied low at every instance. Every gate's enable comes straight from a
flop, so the enable has the whole cycle to settle before the latch closes at the rising
edge.

.. list-table::
   :header-rows: 1
   :widths: 34 20 12 34

   * - Register
     - Module
     - Bits
     - Enable flop
   * - Round keys 0 to 14 of the data key
     - ``ime_aes_keyexp``
     - 1,920
     - ``shift_q[0]``
   * - Round keys 0 to 14 of the tree key
     - ``ime_aes_keyexp``
     - 1,920
     - ``shift_q[1]``
   * - H
     - ``ime_ghash``
     - 128
     - ``h_valid_i``, which is ``zero_enc_valid_q`` of ``ime_aes_keyexp``
   * - H^2 to H^5
     - ``ime_ghash``
     - 4 x 128
     - ``step_load_q[0]`` to ``step_load_q[3]``
   * - L*H
     - ``ime_ghash``
     - 128
     - ``step_load_q[4]``

The power registers of ``ime_ghash`` used to load on the product's valid. Their enable flops
are set a cycle earlier, from the stage before the multiplier's output. The one difference
is a new H that arrives together with a power product. The product is then written into its
register, where the old design dropped it, and the restarted sequence overwrites it before
``powers_ready_o`` rises.

The key schedule's state (``roll_q``), the held key and the two E_K(0) registers still have
hold multiplexers. The first two load in the cycle the key arrives, and its valid is decoded
in ``ime_csr`` in that same cycle, so an enable from a flop would cost a cycle and a
256-bit staging register. E_K(0) loads on a decode of the zero pass's result.

``make elab`` allows no latch except the wrapper's. The check picks that latch by its source
file, because Yosys reads the wrapper flattened into its parent. ``make test-clk-gate`` runs
a gated register against a plain register with a load enable, under random enables and a
random test enable, in Verilator and in Icarus. It runs both the latch form and the cell
form, the latter on our model of the cell in ``dv/gate/asap7_icg_cells.sv``, which the
Verilator gate-level checks read beside the flop models. The Icarus reset check reads the
platform's own cell Verilog, which has the ICG. Neither gate-level check has been run on a
netlist with clock gates yet. Layout has not been run with them either, and clock-tree
synthesis must balance the gated branches against the rest of the tree.

Each row below was measured with ``make synth-block BLOCK=<unit> CFG=small SYN_CORES=2``,
one run at a time, beside other builds on the machine. The ``ime_ghash`` row before the gates
was mapped with the flow's area script, so its change holds both this section's and the next
section's. Its flip-flops fell by 379 more than the gates explain, and we have not traced
which ones went.

.. list-table::
   :header-rows: 1
   :widths: 14 26 12 10 8 13 13

   * - Unit
     - Sources
     - Cells
     - Flip-flops
     - ICG cells
     - Setup slack, WC (ps)
     - Hold slack, BC (ps)
   * - ``ime_aes``
     - no gates, flow's ABC script
     - 72,336
     - 8,073
     - 0
     - +714.7
     - -2.3
   * - ``ime_aes``
     - no gates, our ABC script
     - 67,316
     - 8,073
     - 0
     - +720.0
     - -2.3
   * - ``ime_aes``
     - gates, our ABC script
     - 62,692
     - 8,071
     - 2
     - +657.9
     - -2.3
   * - ``ime_ghash``
     - no gates, flow's ABC script
     - 33,613
     - 3,178
     - 0
     - +689.4
     - +27.0
   * - ``ime_ghash``
     - gates, our ABC script
     - 29,361
     - 2,799
     - 6
     - +671.9
     - +12.1

The gates took the AO22 cells of ``ime_aes`` from 7,109 to 3,331, which is the round keys'
hold multiplexers. Both units keep 480 MHz. The flow times each gate's enable as a setup
check at the cell's ``ENA`` pin. On the netlists of the two gated runs, ``report_checks`` to
those pins (loaded as in ``syn/report.tcl``) gives +1,929.9 ps for an enable from a flop in
the unit and +1,507.4 ps for ``h_valid_i``, which enters ``ime_ghash`` as a port and so
carries the port's input budget.

Mapping the S-box
-----------------

The flow passes the period of ``constraint.sdc`` to Yosys's ``abc`` as ``-D 2083`` in every
run. A unit run shows it in its log, and each job of a whole build runs the flow's own
synthesis step with the same configuration and SDC file. Yosys however puts the delay target
only where a script names ``{D}``, and only in a script given inline (a ``+`` followed by
the commands). A script file is sourced by ABC as it stands. The flow's area script is a
file and names no ``{D}``, so its ``map -B 0.9`` maps for the least depth and copies shared
gates of the S-box network to cut it.

``syn/config.mk`` therefore sets ``SYNTH_SCRIPT`` to ``syn/synth.tcl``, which runs the
flow's own ``synth.tcl`` and, when the area script is chosen, hands ``abc`` our
``syn/abc_area.script`` inline in its place. Our script has the flow's steps with
``map {D} -B 0.9``, so ABC maps to the clock period and recovers area within it. The flow's
files are not changed. The whole builds use the same setting.

.. list-table::
   :header-rows: 1
   :widths: 40 14 12 14 20

   * - ``make synth-block BLOCK=ime_aes CFG=small SYN_CORES=2``
     - ABC script
     - Cells
     - Cells a S-box
     - Slack WC (ps)
   * - as it stands
     - flow's
     - 72,336
     - not separable
     - +714.7
   * - as it stands
     - ours
     - 67,316
     - not separable
     - +720.0
   * - with ``SYN_HIERARCHY=1``
     - flow's
     - 98,378
     - 254
     - +655.3
   * - with ``SYN_HIERARCHY=1``
     - ours
     - 67,514
     - 131
     - +581.5

The S-box figures are one round's 16 S-boxes (4,065 cells against 2,090) divided by 16,
the same in all 14 rounds. The rounds' S-boxes take 56,910 cells with the flow's script and
29,260 with ours. The flat unit gains less than the unit with its hierarchy kept. We have
not looked into why. The same four runs without the clock gates of the section above were
measured on the same sources, one after the other.

In a whole build the delay target has a cost at unit boundaries. ABC maps each unit as its
own job and takes the unit's inputs to arrive at the clock edge and its outputs to be
needed at the next one, so a path that starts in one unit and ends in another can get the
relaxed mapping twice. The two small builds below were run on the same sources, once with
our script and once with the flow's (``SYNTH_SCRIPT`` unset in a copy of ``syn/config.mk``).
Our script saves about 59,000 cells, and its one failing path runs from the register block
through ``ime_recover`` and ``ime_aes``.

.. list-table::
   :header-rows: 1
   :widths: 34 14 14 38

   * - ``make synth-small``, same sources
     - Cells
     - Slack WC (ps)
     - Failing endpoints
   * - our area script
     - 451,125
     - -51.1
     - 3, in ``u_recover`` (from ``u_csr/region_q``)
   * - the flow's area script
     - 510,578
     - +237.4
     - none

Results
-------

Each figure below was measured by the make target in its row, on sources whose unit tests
passed. Slack is before placement, as explained above. The ime_aes and ime_ghash rows were
mapped with the flow's speed script, before the area script became the default, and the
ime_line_dp rows with the area script. The ime_aes and ime_ghash rows are from sources
older than the whole builds below, whose unit tables give the current figures.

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
     - 22,439
     - 3,850
     - 35
     - +476.6
     - +812.7
     - -30.0
     - ``make synth-block BLOCK=ime_line_dp CFG=small``
   * - ime_line_dp
     - large
     - 88,237
     - 10,711
     - 56
     - +338.2
     - +338.2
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
the synthesis runs mapped with the flow's area script.

The read side now reads its RAMs from a registered slot, so the macro addresses come
straight from flops and a read line takes one cycle more. The unit rows in the table above
are from that version, which meets timing on both builds. Its worst large path runs
between two flops of the slot choice, and the worst small path from the GHASH request
ready (``ghash_rd_req_ready_i``) to a ciphertext macro.

The 40 x 40 fault line RAM alone had mapped to about 9,400 cells in a run with the
hierarchy kept, most of them its 40-way read mux, and the four-line plaintext array to
about 13,300. The twelve ``fakeregfile_32x46`` macros of the plaintext queue have 989 um2
of library area against about 1,920 um2 for the flops they replace, and a 2,516 um2
footprint with their placement halos.

Storage rework of the units
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The units below were rebuilt so that wide values live in RAMs and are referred to by row,
as the architecture's section on storage, widths and clock describes. Each row was measured
with ``make synth-block BLOCK=<unit> CFG=<build>``, with ``SYN_HIERARCHY=1`` where the
last column says so, on a machine loaded by other builds. The "before" rows were run on the
sources before the rework through the same unit top. Slack is at the slow corner before
placement, and hold at the fast corner before clock tree synthesis.

.. list-table::
   :header-rows: 1
   :widths: 22 10 12 12 10 8 12 10 14

   * - Unit
     - Build
     - Sources
     - Standard cells
     - Flip-flops
     - Macros
     - Setup slack (ps)
     - Hold slack (ps)
     - Budget, small
   * - ``ime_tree_lvl`` level 1
     - small
     - before
     - 117,081
     - 10,259
     - 16
     - +325.2
     - +10.0
     - 10,000
   * - ``ime_tree_lvl`` level 1
     - small
     - after
     - 35,554
     - 4,096
     - 29
     - +103.5
     - -30.0
     - 10,000
   * - ``ime_tree_lvl`` level 4
     - small
     - after
     - 24,799
     - 3,451
     - 8
     - +415.6
     - +15.6
     - 50,000 for seven levels
   * - ``ime_mem_mst``
     - small
     - before
     - 121,173
     - 17,496
     - 19
     - +404.7
     - -1.9
     - 5,000
   * - ``ime_mem_mst``
     - small
     - after
     - 52,480
     - 6,607
     - 19
     - +430.2
     - -2.0
     - 5,000
   * - ``ime_mem_mst``
     - large
     - after
     - 86,552
     - 12,912
     - 12
     - +305.6
     - -1.9
     -
   * - ``ime_aes``, hierarchy kept
     - small
     - before
     - 104,030
     - 7,517
     - 12
     - +292.0
     - -14.1
     - 56,000
   * - ``ime_aes``, hierarchy kept
     - small
     - after
     - 92,421
     - 7,892
     - 12
     - +192.2
     - -2.3
     - 56,000
   * - ``ime_ghash``, hierarchy kept
     - small
     - after
     - 34,700
     - 3,179
     - 0
     - +642.9
     - +27.0
     - 30,000
   * - ``ime_recover``
     - small
     - before
     - 69,647
     - 8,879
     - 15
     - +320.4
     - not taken
     - 7,000
   * - ``ime_recover``
     - small
     - after
     - 16,800
     - 1,675
     - 27
     - +194.5
     - not taken
     - 7,000
   * - ``ime_reenc``
     - small
     - before
     - 24,366
     - 3,856
     - 30
     - +734.9
     - not taken
     - 4,000
   * - ``ime_reenc``
     - small
     - after
     - 7,175
     - 525
     - 31
     - +342.3
     - not taken
     - 4,000
   * - ``ime_pverify``
     - small
     - after
     - 11,725
     - 2,427
     - 24
     - +1,302.3
     - not taken
     - 4,000
   * - ``ime_pverify``
     - large
     - after
     - 37,172
     - 5,480
     - 30
     - +935.5
     - not taken
     -
   * - ``ime_root``
     - small
     - before
     - 10,766
     - 1,448
     - 0
     - not taken
     - not taken
     - 3,000
   * - ``ime_root``
     - small
     - after
     - 8,813
     - 1,128
     - 0
     - +733.9
     - not taken
     - 3,000
   * - ``ime_root``
     - large
     - after
     - 11,340
     - 1,426
     - 0
     - +717.4
     - not taken
     -
   * - ``ime_ctr_cache``
     - small
     - second
     - 41,725
     - 6,096
     - 35
     - +183.1
     - not read
     - 10,000
   * - ``ime_ctr_cache``
     - large
     - second
     - 105,878
     - 12,420
     - 160
     - -173.1
     - not read
     - 10,000
   * - ``ime_axi_slv``
     - small
     - before
     - 39,803
     - 5,536
     - 25
     - +586.5
     - not read
     - 9,000
   * - ``ime_axi_slv``
     - small
     - second
     - 33,865
     - 4,573
     - 25
     - +541.1
     - not read
     - 9,000
   * - ``ime_axi_slv``
     - large
     - second
     - 99,388
     - 14,117
     - 17
     - +447.8
     - not read
     - 9,000
   * - ``ime_line_dp``
     - small
     - before
     - 22,439
     - not read
     - not read
     - not read
     - not read
     - 7,000
   * - ``ime_line_dp``
     - small
     - second
     - 12,853
     - 2,107
     - 60
     - +375.6
     - -30.0
     - 7,000
   * - ``ime_line_dp``
     - large
     - before
     - 88,237
     - not read
     - not read
     - not read
     - not read
     - 7,000
   * - ``ime_line_dp``
     - large
     - second
     - 81,108
     - 9,499
     - 56
     - +451.1
     - -30.0
     - 7,000
   * - ``ime_reenc``
     - small
     - second
     - 7,338
     - 669
     - 31
     - +346.9
     - not read
     - 4,000
   * - ``ime_aes``
     - small
     - second
     - 82,996
     - 8,050
     - 12
     - +327.8
     - not read
     - 56,000
   * - ``ime_ghash``
     - small
     - second
     - 33,613
     - 3,178
     - 0
     - +689.4
     - not read
     - 30,000

Rows marked "second" were measured after the second rework, which moved the counter
cache's fetched blocks into a fetch store, read its write-backs and hash messages from its
data store as they leave and registered its store pins, and gave the host slave the line
limits of the specification and a shared round-robin arbiter, and kept the line data path's
lines in the re-encryption line store, now ``ime_line_store``. The ``ime_aes`` and
``ime_ghash`` rows of that kind are the unchanged units with the two-job AES window.
Every reworked unit meets 480 MHz on its own except the large counter cache, and every one
still misses its cell budget. The large builds of ``ime_tree_lvl``, ``ime_aes``,
``ime_recover`` and ``ime_reenc`` were not synthesized, so their clock on the large build
is not checked. What each unit changed:

- ``ime_tree_lvl`` keeps its speculative versions in buffer rows of the node store, so the
  buffer is a table of node, seq and state in flops. A fetched child's expected entry is
  read from the store rather than kept in the chain queue, and tag arrays over 256 bits are
  RAMs. The remaining node-wide registers are the hash request, fill and write-back
  registers, and the chain queue's new entries are still flops. Level 1's worst path runs
  from ``meta_rsp_valid_i`` through the operation decision to a store macro's read
  address, so a macro pin is still driven by logic.
- ``ime_mem_mst`` has no payload buffer per metadata port. A port's ready is one bit of a
  registered one-hot, taken requests go through one queue of addresses, and a write's line
  passes one register into a RAM row of the write table. What remains above its budget is
  the 9:1 request mux, the line register, the read-address compare and the read-data lane
  RAMs, which need the owner-side interface that the architecture describes.
- ``ime_aes`` expands both keys with one iterative schedule of four S-boxes into the
  round-key registers (key store and schedule 19,834 to 13,478 cells), picks each stage's
  round key by a one-hot select carried down the pipeline, and picks the granted job by an
  AND-OR over the one-hot grant. Its S-boxes mapped to 216 to 286 cells each, against the 128
  gates of the network, because the flow's ABC area script maps without a delay target (see
  the section on mapping the S-box for the fix). The S-box alone with ``map -D 2083`` maps
  to 130 cells. The figure was measured with the
  small build's issue window at one job, and the window is back at two. Across four runs of unchanged
  S-box sources one round's 16 S-boxes gave 3,458 to 4,000 cells.
- ``ime_ghash`` carries the nine Karatsuba partial products through its stages and reduces
  once. Its multiplier is 23,678 cells, close to its gate count, and the rest is registers
  with enable muxes.
- ``ime_recover`` moves lines through slot rings in line order, keeps GHASH answers in a
  ring RAM, and shares one node store between counter blocks and tree nodes. ``ime_reenc``
  keeps its lines and both pad sets in ``ime_line_store``, whose interface the read side of
  ``ime_line_dp`` could use.
- ``ime_pverify`` keeps check and expect values in RAMs indexed by the chain's slot, and its
  early-release search is two log-depth trees (27 levels, 55 before). ``ime_root`` keeps two
  copies of the record slots instead of separate record, root and state registers. Its root
  buffer stays in flops, because one release pops several entries into the root register in
  one cycle.

Third rework of the units
~~~~~~~~~~~~~~~~~~~~~~~~~

Each row below was measured with ``make synth-block BLOCK=<unit> CFG=<build>`` on a machine
loaded by other builds, "third" on the sources after the changes listed under the table and
"second" on the sources before them. The ``ime_aes`` small row marked "second" is the same
sources as the row of that name above, run again beside the new one, and shows how far two
runs of unchanged sources differ.

.. list-table::
   :header-rows: 1
   :widths: 22 10 12 12 10 8 12 10 14

   * - Unit
     - Build
     - Sources
     - Standard cells
     - Flip-flops
     - Macros
     - Setup slack (ps)
     - Hold slack (ps)
     - Budget, small
   * - ``ime_tree_lvl`` level 1
     - small
     - third
     - 35,424
     - 4,326
     - 30
     - +387.0
     - -30.0
     - 10,000
   * - ``ime_tree_lvl`` level 4
     - small
     - third
     - 24,228
     - 3,665
     - 9
     - +567.7
     - -2.3
     - 50,000 for seven levels
   * - ``ime_ctr_cache``, hierarchy kept
     - small
     - third
     - 39,304
     - 6,225
     - 35
     - +185.4
     - not read
     - 10,000
   * - ``ime_ctr_cache``
     - large
     - third
     - 96,662
     - 13,182
     - 160
     - +13.0
     - -30.0
     - 10,000
   * - ``ime_mem_mst``
     - small
     - third
     - 32,324
     - 3,890
     - 20
     - +503.8
     - -2.0
     - 5,000
   * - ``ime_mem_mst``
     - large
     - third
     - 43,642
     - 6,204
     - 15
     - +438.4
     - -1.9
     - 5,000
   * - ``ime_aes``
     - small
     - second
     - 74,827
     - 8,050
     - 12
     - +252.5
     - not read
     - 56,000
   * - ``ime_aes``
     - small
     - third
     - 72,336
     - 8,073
     - 12
     - +714.7
     - not read
     - 56,000
   * - ``ime_aes``
     - large
     - third
     - 220,832
     - 15,675
     - 48
     - +707.3
     - not read
     - 56,000
   * - ``ime_mode``
     - small
     - third
     - 331
     - 26
     - 0
     - +878.2
     - not read
     - 5,000 with ``ime_csr`` and the top
   * - ``ime_mode``
     - large
     - third
     - 366
     - 29
     - 0
     - +864.1
     - not read
     - 5,000 with ``ime_csr`` and the top
   * - ``ime_pverify``
     - small
     - third
     - 10,550
     - 2,312
     - 24
     - +1,104.0
     - -2.3
     - 4,000
   * - ``ime_pverify``
     - large
     - third
     - 35,600
     - 5,258
     - 30
     - +701.5
     - not read
     - 4,000
   * - ``ime_root``
     - small
     - third
     - 6,247
     - 761
     - 0
     - +866.0
     - not read
     - 3,000
   * - ``ime_root``
     - large
     - third
     - 8,567
     - 1,059
     - 0
     - +761.7
     - not read
     - 3,000
   * - ``ime_line_dp``
     - small
     - third
     - 19,107
     - 3,985
     - 60
     - +531.4
     - -30.0
     - 7,000
   * - ``ime_line_dp``
     - large
     - third
     - 44,954
     - 6,774
     - 73
     - +339.7
     - -30.0
     - 7,000

The tree level's first level met 480 MHz on the large build as well with its registered
store ports (+246.6 ps), in a run on the same tree sources before they were joined with the
other changes. The changes:

- ``ime_tree_lvl`` decides its node-store and tag-store operations a cycle ahead and drives
  the macro pins from port registers, keeps the chain queue's hash results in a RAM beside
  its state, and marks the entries of a filling row that updates have written, so an update
  may land in a row that a fetch is still filling. A store read takes a cycle more and an
  update chain two more at every level that hashes it.
- ``ime_ctr_cache`` takes free wait-list entries from a counter and then from a ring of
  returned entries, so no 192-entry search is left, registers the wait list's request RAM
  pins, gives each group of four tag ways its own address, enable and data registers, and
  keeps its MSHRs, waiting lists and replays in ``ime_ctr_cache_miss``.
- ``ime_mem_mst`` answers each class of port on one shared bus with per-port valids, keeps
  each read slot's port and tag in a RAM, and compares reads in flight with writes by a
  12-bit address key, so that a write may wait for a read of another address with the same
  key but never passes a read of its own.
- ``ime_aes`` registers its class grant, so that every request port's ready comes from flops
  and a requester's valid no longer reaches another's ready. A port that streams keeps one
  request a cycle, because the arbiter grants it again in the cycle its request is taken.
  ``ime_mode`` halts the sweep from a flop a cycle after the warning. With the flow's speed
  script (``SYN_ABC_AREA=0``) the new ``ime_aes`` maps to 98,923 cells (+823.9 ps) against
  72,336 with the area script, ``ime_ghash`` to 33,081 (+737.0 ps) against 33,613 and the
  second-rework ``ime_line_dp`` to 11,975 (+648.4 ps) against 13,484 (+378.5 ps), all small.
- ``ime_pverify`` picks its first bad record by a tree of two-way picks, keeps only each
  level's index bits in its check rows and matches a waiting pool entry by slot alone.
  ``ime_root`` keeps its newest record in one register in place of two record-slot copies,
  its expect and end FIFOs as single registers and the newest root beside its buffer.
- ``ime_line_dp`` has one write side for both builds, on rows of ``ime_line_store``, with
  pads taken from every AES pipeline, line indices in a RAM and a one-line skid stage, so
  the store is read every cycle. The fault line RAM's read port, the read plaintext RAM's
  write port and the write side's line store write pins are driven from registers.

Whole builds
------------

Each whole-build run below was made with ``make synth-small`` or ``make synth-large``, the
two halves of ``make synth``, on a clean copy of the sources. Timing is at the slow corner
before placement.

The small build
~~~~~~~~~~~~~~~

The small build was synthesized whole eleven times. The first run shows where the cells
were, and each later run includes the changes that followed from the one before.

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
   * - With the timing changes
     - 1,210,497
     - 118,988
     - 213
     - -0.7
     - 49
     - -1.9
   * - With the tree level's store addresses off the intake decision
     - 1,209,809
     - 119,035
     - 213
     - +15.5
     - 47
     - -1.9
   * - After the storage rework of the units
     - 584,002
     - 71,083
     - 279
     - -51.1
     - 47
     - -2.3
   * - After the second rework of the counter cache, host slave and line data path
     - 537,684
     - 63,405
     - 320
     - -59.3
     - 46
     - -2.3
   * - After the third rework of the units
     - 485,206
     - 60,719
     - 336
     - +156.4
     - 45
     - -2.3

The target of under 200,000 cells is missed by a factor of 2.4. The last run meets 480 MHz
at the slow corner before placement with 156.4 ps to spare and no failing endpoint. The two
runs before it missed by 59.3 ps on 26 endpoints and by 51.1 ps on three, and the eighth
run met it by 15.5 ps. The
fourth run was the third run's sources through the parallel flow (1,170,843 cells,
-752.6 ps). The fifth and sixth, before and after a change to the drain's write-response
wait, gave the same figures within a few cells, the sixth with its worst path 0.7 ps
short on three endpoints. The seventh had the tree level's change without the host
slave's (1,209,292 cells, +15.5 ps), and the eighth, in the table, has both.

The first run spent 491,000 cells on flop arrays inside the RAM wrappers of 4,096 bits or
less (the eight 64 x 64 node stores of each small tree level, the five 32 x 128 line banks
of ``ime_recover``), 255,000 on the seven speculative buffers and about 92,000 on the
found-minor write of the recovery line sweep. The area changes after it were:

- The RAM wrappers also map an array of 4,096 bits or less to macros when the macros take
  less area, as described under SRAM macros.
- ``ime_recover`` writes found minors and counts finished lines per AES lane rather than per
  line slot, and the recovery tree decodes its node writes per level.
- ``ime_line_dp`` keeps the small build's write pads in a row RAM and builds lines one at a
  time (see the unit results).

The worst path of the first two runs, -2,869.7 ps over 146 levels, ran inside
``ime_pverify`` from a pair's registered hash through the 64-bit compare and a serial
oldest-mismatch chain to the fault register. After the second run the verifier registers a
pair's match bit and picks the oldest mismatch with parallel compares. In the third run
the worst path, -825.5 ps over 62 levels, ran in tree level 1 from the speculative buffer's
head pointer through the victim choice to the write address of the node store macros,
and 39,781 endpoints failed. The timing changes that followed were:

- The tree level takes the buffer head out of its lookups and its pop decision, keeps
  newest flags and an age matrix instead of searching the buffer by age, splits a pop over
  two cycles, reads the tag rows of a flop tag array a cycle ahead as the RAM copies are,
  searches the level-1 pin table in parallel, and settles its central operation before
  the intake decision, which drives the intake's own effects directly.
- ``ime_mem_mst`` registers the ready of every metadata port through a two-entry buffer,
  and takes a metadata write into a register before the write table. This adds a cycle to
  a metadata read and two to a metadata write, and about 10,600 flip-flops.
- ``ime_line_dp`` reads its read-side RAMs from a registered slot, which adds a cycle to
  the read latency (13 cycles large, 16 small, against at most 16), and ``ime_reenc``
  reads its RAMs from a registered line.
- ``ime_rr_arb`` gives its grant index as an OR tree of the one-hot grant, and the memory
  master's arbiters use it.
- After the sixth run, whose worst path ran in tree level 1 from the intake queue's read
  pointer through the intake decision and the hash job slots' claim to the tag row read a
  cycle ahead for the next submit node, the tree level drives the node store's addresses
  and data from the head chain whenever no other operation uses the store, so that only
  the write enables wait for the intake decision. It forms the next submit node for both
  outcomes of the claim and picks one at the end, and writes a new tag into the tag array
  from the registered state of the pop's second cycle.

The host slave's change between the seventh and eighth runs holds a read or write slot
until the host takes the last R beat or the B, for the line limits, and added 517 cells.

The worst path of the eighth run crossed two units. It started at the read-data slot
register of ``ime_mem_mst`` and ended at a fault flag of the recovery line sweep in
``ime_recover``, 47 levels.

The worst path of the ninth and tenth runs, 46 and 47 levels, started at ``pf_warn_ni`` and
crossed four units. It ran through ``ime_mode``'s sweep halt into ``ime_recover``'s request to
``ime_aes``, through the AES class arbiter into the ready of the counter cache's hash
requests, and ended at the block register of the counter cache's hash stage. In the tenth
run all 26 failing endpoints were on this path. The eleventh run has the AES class grant
registered, so that every AES port's ready comes from flops, and the sweep halt taken from
a flop, and this path is gone. Hold fails by up to 2.3 ps on macro data pins driven
straight from flops, which layout fixes with delay cells.

The last run's units, largest first (``units.txt``), with the tenth run's cells beside
them:

.. list-table::
   :header-rows: 1
   :widths: 32 17 17 17 17

   * - Unit
     - Cells
     - Flip-flops
     - Macros
     - Cells, tenth run
   * - ``u_aes``
     - 95,002
     - 8,074
     - 12
     - 97,283
   * - ``u_ctr_cache``
     - 39,052
     - 6,225
     - 35
     - 42,184
   * - ``g_level[1].u_level``
     - 38,609
     - 4,373
     - 30
     - 39,360
   * - ``u_ghash``
     - 34,114
     - 3,179
     - 0
     - 34,227
   * - ``u_axi_slv``
     - 33,358
     - 4,573
     - 25
     - 33,329
   * - ``u_mem_mst``
     - 31,632
     - 3,906
     - 20
     - 55,534
   * - ``g_level[2].u_level``
     - 30,186
     - 3,861
     - 21
     - 31,482
   * - ``g_level[4].u_level``
     - 25,639
     - 3,705
     - 9
     - 27,245
   * - ``g_level[3].u_level``
     - 25,517
     - 3,603
     - 13
     - 26,750
   * - ``g_level[5].u_level``
     - 21,797
     - 3,391
     - 9
     - 23,748
   * - ``u_recover``
     - 20,533
     - 1,678
     - 27
     - 20,533
   * - ``g_level[6].u_level``
     - 20,296
     - 3,164
     - 9
     - 21,248
   * - ``g_level[7].u_level``
     - 19,912
     - 3,036
     - 9
     - 37,875
   * - ``u_line_dp``
     - 19,562
     - 4,019
     - 62
     - 13,104
   * - ``u_pverify``
     - 11,443
     - 2,312
     - 24
     - 12,199
   * - ``u_reenc``
     - 7,352
     - 669
     - 31
     - 7,347
   * - ``u_root``
     - 5,968
     - 761
     - 0
     - 9,031
   * - ``u_csr``
     - 2,646
     - 160
     - 0
     - 2,646
   * - ``top``
     - 2,223
     - 2
     - 0
     - 2,213
   * - ``u_mode``
     - 360
     - 26
     - 0
     - 341
   * - ``u_rst_sync``
     - 5
     - 2
     - 0
     - 5

The seven tree levels take 181,956 cells between them against a budget of 50,000, down
from 207,708 in the tenth run. The third rework registered the tree level's store ports,
moved the chain's hash results into a RAM, cut ``u_mem_mst`` from 55,534 to 31,632 cells
with read slots in a RAM, and brought level 7, the top level of the small build, from
37,875 to 19,912 cells. ``u_line_dp`` grew from 13,104 to 19,562 cells when its write side
became the row design of the large build, with registers at its macro pins. ``u_aes`` is
most of the miss against its 56,000 (see the known issues). The run took 34 minutes with
four jobs at a time, beside the large build's run and eight other jobs on this machine.

In the tenth run the second rework had taken ``u_ctr_cache`` from 72,947 to 42,184 cells,
``u_axi_slv`` from 40,043 to 33,329 and ``u_line_dp`` from 24,415 to 13,104, against the
ninth run.

In the eighth run the seven tree levels took 634,682 cells between them. Each level kept
its speculative buffer, chain queue, hash jobs and tags in flops, with lookups by node over
every entry, and the buffer alone mapped to about 36,000 cells a level. In a run of
``ime_aes`` alone with its hierarchy kept, 102,997 cells, the S-boxes took 48,412, the key
expansion 19,587, the linear layers 9,087, the pipeline registers 7,401, the issue logic
3,689, the CMAC slots 1,185 and the top's request muxes about 13,400.

Loading the joined small netlist took 4.3 GB of memory and 400 seconds in the flow's
synthesis step of the sixth run, beside other work on this machine.

The large build
~~~~~~~~~~~~~~~

The large build was synthesized and timed whole four times with ``make synth-large``. The
first run was on the sources before the first storage rework, the second on the sources
after it, the third on the sources after the second rework of the counter cache, the host
slave and the line data path, and the fourth after the third rework of the units. The
fourth run took 64 minutes with four jobs at a time, beside the small build's run and
eight other jobs on this machine, the third 50 minutes and the second 2 hours 23 minutes.

.. list-table::
   :header-rows: 1
   :widths: 24 15 15 15 15 16

   * - Figure
     - First run
     - Second run
     - Third run
     - Fourth run
     - Target
   * - Standard cells, SRAM macros excluded
     - 2,989,420
     - 1,573,613
     - 1,445,191
     - 1,292,900
     - none
   * - Flip-flops
     - 241,355
     - 148,521
     - 133,881
     - 122,318
     - none
   * - SRAM macros
     - 621
     - 730
     - 750
     - 781
     - none
   * - Worst setup slack, WC
     - -3,490.3 ps, 32 levels, 13,433 failing endpoints
     - -3,681.7 ps, 10 levels, 6,031 failing endpoints
     - -3,680.7 ps, 10 levels, 4,358 failing endpoints
     - -826.5 ps, 12 levels, 1,043 failing endpoints
     - at least 0
   * - Worst hold slack, BC, before clock tree synthesis
     - -1.9 ps
     - -2.3 ps
     - -2.3 ps, 3,931 endpoints
     - -8.9 ps, 8,349 endpoints
     - none before layout

Every failing endpoint of the fourth run starts at one pin, the read data of the memory
master's read-slot RAM (``u_mem_mst/u_slot_info``). The memory master decodes each port's
answer valid from that RAM's output, and two gates of it drive 39 and 81 loads (155 fF,
about 1.9 ns before any buffering), on to the answer paths of every tree level, the counter
cache, the line data path and ``ime_recover``. By unit the failing endpoints are 231 in
``u_recover`` (worst -604.6 ps), 205 in ``u_line_dp`` (-320.1 ps), 74 in ``u_ctr_cache``
(-706.8 ps) and 48 to 95 in each tree level (level 9 -826.5 ps). The tree level's store
pins, the counter cache's wait list and the recovery paths from ``pf_warn_ni`` that failed
in the third run no longer fail. Hold fails by up to 2.3 ps at macro data pins driven
straight from flops, and by 8.9 ps at the host slave's write-buffer RAM, whose data pins
are driven from the host port's W data through logic.

In the third run the failing endpoints were, by unit, 1,933 in tree level 1 (worst
-3,680.7 ps), 1,008 in level 2 (-1,455.2 ps), 796 in ``u_ctr_cache`` (-188.2 ps), 560 in
level 3 (-362.3 ps), 51 in ``u_recover`` (-202.5 ps) and 10 in level 6 (-6.8 ps). Nearly all
of the tree levels' endpoints were node-store and tag-store macro pins. In tree level 1 the
worst path ran from the speculative buffer's head pointer through ten levels to the write
address of 128 tag-store and node-store macros, because the tree level's store ports were
then driven from the operation decision. The counter cache's 796 endpoints were the wait
list's free-slot search (192 entries). The paths of ``u_recover`` started at
``pf_warn_ni``, as the small build's worst path did then. The second run had 2,440 failing
endpoints in the counter cache (-3,334.1 ps) at the data store's read address, which its
rework now registers per bank, and 18 in ``u_aes`` (-9.4 ps).

In the first run the worst path ran in tree level 1 from the intake queue's read pointer
through the buffer lookup and the store operation's choice to the read address of the node
store. Its last gate, a single ``AO21x1``, drove the address pin of 128 macros (640 fF).

The fourth run's units, largest first (``units.txt``), with the third run's cells beside
them:

.. list-table::
   :header-rows: 1
   :widths: 32 17 17 17 17

   * - Unit
     - Cells
     - Flip-flops
     - Macros
     - Cells, third run
   * - ``u_aes``
     - 311,142
     - 15,676
     - 48
     - 314,338
   * - ``g_level[1].u_level``
     - 123,393
     - 9,564
     - 157
     - 130,047
   * - ``u_ctr_cache``
     - 110,048
     - 13,221
     - 160
     - 107,249
   * - ``u_axi_slv``
     - 106,932
     - 14,188
     - 17
     - 105,591
   * - ``u_ghash``
     - 104,232
     - 7,073
     - 0
     - 104,232
   * - ``g_level[2].u_level``
     - 74,646
     - 7,005
     - 81
     - 81,285
   * - ``g_level[3].u_level``
     - 57,109
     - 5,771
     - 49
     - 63,685
   * - ``u_line_dp``
     - 51,291
     - 6,890
     - 75
     - 91,053
   * - ``u_mem_mst``
     - 49,508
     - 6,212
     - 15
     - 92,963
   * - ``g_level[4].u_level``
     - 45,578
     - 5,049
     - 33
     - 52,232
   * - ``g_level[5].u_level``
     - 39,400
     - 4,583
     - 21
     - 46,240
   * - ``u_pverify``
     - 37,511
     - 5,258
     - 30
     - 42,170
   * - ``g_level[6].u_level``
     - 37,124
     - 4,821
     - 9
     - 44,391
   * - ``g_level[7].u_level``
     - 32,947
     - 4,326
     - 9
     - 39,832
   * - ``u_recover``
     - 30,291
     - 2,186
     - 28
     - 30,329
   * - ``g_level[8].u_level``
     - 25,771
     - 3,771
     - 9
     - 33,060
   * - ``g_level[9].u_level``
     - 23,631
     - 3,581
     - 9
     - 30,217
   * - ``u_reenc``
     - 18,798
     - 1,891
     - 31
     - 19,038
   * - ``u_root``
     - 7,960
     - 1,059
     - 0
     - 11,698
   * - ``u_csr``
     - 2,844
     - 160
     - 0
     - 2,844
   * - ``top``
     - 2,336
     - 2
     - 0
     - 2,324
   * - ``u_mode``
     - 403
     - 29
     - 0
     - 368
   * - ``u_rst_sync``
     - 5
     - 2
     - 0
     - 5


Run to run
~~~~~~~~~~

The flow maps every unit with ABC, whose result moves with the order of the netlist it
reads. The third run and the parallel run of the same sources differ by 3,505 cells
(0.3 percent), and the worst slack by 73 ps. A figure here is that of one run.

Runs of the closure round
~~~~~~~~~~~~~~~~~~~~~~~~~

These whole builds were run while the memory master's answer path, the level-1 pin
count, the drain-cost counter and the clock gates went in. Each row names what its sources
had that the row before did not.

.. list-table::
   :header-rows: 1
   :widths: 30 11 13 14 32

   * - Run and sources
     - Build
     - Cells
     - Slack WC (ps)
     - Failing endpoints by unit
   * - Fifth large run: read answers steered by memory ID, read-slot RAM gone
     - large
     - 1,294,329
     - -220.2, 37 levels
     - 31: tree level 1 (29, -220.2), level 2 (1, -41.6), level 3 (1, -1.1)
   * - Sixth large run: level-1 pin count, drain-cost counter, clock gates, our ABC
       script, registered tag sets in the level's tags
     - large
     - 1,452,414
     - -694.2, 62 levels
     - 15,549: tree level 1 (14,401, -694.2, the pin counts), and 1,148 in the counter
       cache, ``u_recover``, ``u_line_dp`` and every other level from the memory master's
       registered answer ID
   * - The same sources
     - small
     - 448,447
     - -578.0, 57 levels
     - 1,508: tree level 1 (1,295, pin counts), ``u_ctr_cache`` (151, -262.4, the cost
       admission), ``u_recover`` and levels 2, 3, 4 and 7 (from the answer ID)
   * - Pin count changes applied a cycle late, registered cost room, registered answer
       valids and a tag register for each metadata port
     - small
     - 451,125
     - -51.1, 47 levels
     - 3, in ``u_recover``, from the register block's region size through the AES request
       port
   * - The same sources as the next row
     - large
     - no result
     - no result
     - The tree level-1 job had not finished after 45 minutes, so the run was stopped
   * - A copy of the region size in ``ime_recover``
     - small
     - 451,270
     - +11.6, 49 levels
     - none. The worst path runs from the level-1 pin event registers through the counter
       cache's probe answer to its metadata descriptor count

In the fifth run every path that had started at the read-slot RAM was gone. Its worst path
ran from the speculative buffer's head pointer through the set decode of the tag flops to
the victim's node register, through one NAND2 that drove 39 loads across the store's
boundary (731 ps). The sixth run's level-1 flops were the new pin counts, updated for every
line from the lookup of the intake's node, and the answer paths came from one register bit
of the memory master that drove the tags of every port. The fixes named in the next row
followed, and the small build's last path was then cut by a copy of the region size in
``ime_recover``. The last small run meets 480 MHz with 451,270 cells, against 485,206 in
the run before this round. By unit it has ``u_aes`` 62,718, tree level 1 56,565,
``u_mem_mst`` 36,813, ``u_ctr_cache`` 36,739, ``u_axi_slv`` 30,935, ``u_ghash`` 28,919,
levels 2 to 7 together 133,065, ``u_recover`` 18,892, ``u_line_dp`` 18,708, ``u_pverify``
10,246, ``u_reenc`` 7,352, ``u_root`` 5,304, and ``u_csr``, ``u_mode`` and the top's glue
5,009 together.

Unit runs of the fold, lock and record round
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

No whole build was run in this round. The units whose sources changed were run alone
(``make synth-block ... CFG=small``, and the counter cache also ``CFG=large``), before and
after, on the same machine. The before figures come from the sources at the start of the
round, which for ``ime_pverify``, ``ime_root`` and tree level 4 were already smaller than
the figures of the earlier rounds.

.. list-table::
   :header-rows: 1
   :widths: 30 22 22 26

   * - Unit
     - Before, cells and slack (ps)
     - After, cells and slack (ps)
     - What changed
   * - ``ime_tree_lvl`` level 1
     - 53,853, +449.8
     - 53,037, +435.6
     - Fold into a full buffer
   * - ``ime_tree_lvl`` level 4
     - 23,362, +481.0
     - 23,676, +562.0
     - Fold into a full buffer
   * - ``ime_ctr_cache``
     - 36,639, +250.1
     - 36,191, +53.3
     - Chain slots held until release, page commit under lock, fault-report hold, new
       status outputs
   * - ``ime_ctr_cache``, large
     - -112.9
     - 100,026, +28.7
     - The same
   * - ``ime_pverify``
     - 10,184, +1,020.8
     - 10,795, +1,012.6
     - Lowest failing level of a chain
   * - ``ime_root``
     - 5,341, +546.1
     - 5,273, +651.5
     - Lock record without the idle time
   * - ``ime_reenc``
     - 7,338, +346.9
     - 7,389, +357.4
     - Page completes under lock, one retry of a failed line
   * - ``ime_mode``
     - 298, +954.2
     - 330, +948.8
     - Shutdown under lock, one-cycle CONFIG_ERR report. The after run also connects the
       slot-read handshake, which the wrapper had left open

The counter cache's worst path on both builds runs from the input ``lock_i`` to the output
``req_ready_o`` through the issue stage (26 levels small, 29 large). Its flop-to-flop
slack is +728.7 ps small and +483.7 ps large.

Unit runs of the re-read of every failed line
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ime_reenc`` was run alone before and after its failed lines got a re-read each, through
``make synth-block BLOCK=ime_reenc`` on both builds, flat. The new ``ime_reenc_retry``
takes 1,132 cells on either build in runs that keep the hierarchy.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Build
     - Before, cells and slack (ps)
     - After, cells and slack (ps)
   * - Small
     - 7,389, +357.4
     - 8,498, +311.6
   * - Large
     - 16,356, +439.1
     - 18,378, +328.9

The worst path of every run goes from the major's increment to the ports ``aes_req_o`` and
``done_major_o``, which the change does not touch. The re-read sets' own worst paths have
about +1,030 ps of slack.

Unit runs of the read check by beat and the two outputs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The units that changed when read lines came to be hashed as their beats arrive, when
write completions and refused lines got an output of their own, and when a given-up page
came to bar every record were run alone through ``make synth-block`` with two cores. The
before figures are of the sources before these changes. The ``ime_line_dp`` and
``ime_axi_slv`` after figures are of the final sources, and the others of the same unit
sources on their own branch. ``ime_reenc`` was run on the small build only, and
``ime_root`` did not change, so its layout below still stands.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Unit and build
     - Before, cells and slack (ps)
     - After, cells and slack (ps)
   * - ``ime_ghash``, small
     - 29,361, +671.9
     - 29,716, +666.6
   * - ``ime_ghash``, large
     - 89,366, +639.0
     - 88,564, +629.9
   * - ``ime_line_dp``, small
     - 18,431, +531.7
     - 19,540, +486.7
   * - ``ime_line_dp``, large
     - 43,356, +285.7
     - 44,862, +312.7
   * - ``ime_mem_mst``, small
     - 36,925, +436.1
     - 37,620, +450.0
   * - ``ime_mem_mst``, large
     - 49,222, +380.9
     - 51,357, +401.3
   * - ``ime_axi_slv``, small
     - 30,771, +521.5
     - 30,013, +667.2
   * - ``ime_axi_slv``, large
     - 96,454, +470.7
     - 95,993, +466.9
   * - ``ime_reenc``, small
     - 8,498, +311.6
     - 8,496, +367.6

The small build's GHASH keeps each read slot's 64-bit partial tag in one 64 by 64 RAM,
whose pins are driven straight from flops, and its hold slack is -1.6 ps before layout.
The large ``ime_line_dp`` grew mostly by its 192-entry arrival queue, which is in flops.
The large ``ime_mem_mst`` change is only the beat outputs and their decode, and the cause
of its 2,135 more cells was not found. Hold slack is -30.0 ps in every other run.

Layout
------

``make pnr-block BLOCK=<unit> CFG=<build>`` takes one unit through the stock flow from
synthesis to the routed and filled layout, from the same ``config.mk`` and
``constraint.sdc`` as synthesis, and ``make pnr`` runs the units of ``PNR_UNITS`` one after
the other. A whole build is far past the 40,000 cells that route here in reasonable time
and memory (the small build has 485,206), so layout runs unit by unit. A unit's ports are
buses of hundreds of bits, so the core utilization is 25 percent (``PNR_UTILIZATION``),
which leaves room on the die edge for the pins.

The layout run differs from synthesis in two constraints, both under ``IME_LAYOUT``, which
``make pnr`` sets. The recovery and removal checks of the asynchronous reset pins are
timed, because the reset net is now buffered. The port delays refer to a virtual clock
``clk_port`` with a source latency of 50 ps, which stands for the clock tree of the
neighbouring block. Without it, every flop fed straight from a port needs a hold buffer for
the whole insertion delay of our own tree. The first run of ``ime_root`` without it found
1,094 hold violations after clock tree synthesis and stopped when the repair reached the
flow's buffer limit.

``syn/pnr_report.tcl`` reads the final database and writes ``layout.rpt`` with the cell
count, the worst setup and hold slack at both corners, the recovery and removal checks,
the unrouted nets, the router's violations from its report and the real latency of the
clock tree at both corners. ``syn/pnr_check.py`` reads the summary line strictly and fails
the run on negative slack, an unrouted net, a router violation, a missing report or an
unparsed line.

.. list-table::
   :header-rows: 1
   :widths: 22 12 12 12 12 12 18

   * - Unit
     - Cells
     - Setup WC (ps)
     - Hold BC (ps)
     - Recovery WC (ps)
     - Removal BC (ps)
     - Routing
   * - ``ime_root``, small
     - 11,195
     - +663.4
     - +42.2
     - +1,333.3
     - +56.4
     - every net routed, no router violation

The ``ime_root`` run (``make pnr-block BLOCK=ime_root CFG=small``) took 3,761 s on a
machine loaded by other work. Its die is 68.8 um square, and its cell count includes the
input, output and hold buffers that the flow added, 1,968 of them for hold. The slack at
the other corner is +919.6 ps for setup and +32.7 ps for hold. The clock tree's latency is
117 to 132 ps at the slow corner and 64 to 72 ps at the fast one, so the 50 ps that the
port clock stands for is less than our own tree's latency. A second attempt at the
default utilization of 45 percent passed clock tree synthesis with 1,027 hold buffers but
did not leave global routing in 30 minutes, and was stopped.

``make pnr-block BLOCK=ime_pverify CFG=small`` stopped in clock tree synthesis after about
22 minutes. The hold repair found 3,224 endpoints, the worst at -368.4 ps, and stopped at
the flow's buffer limit after 3,525 buffers with the worst still at -312.4 ps. The worst
endpoints are flops loaded straight from input ports (a level pair's expect entry and check
row registers), so the 50 ps of port clock latency, well below the unit's own tree, is the
likely cause. No database after clock tree synthesis was written, so the tree's latency
was not measured, and the run gives no figure for setup, routing or DRC.

Gate-level checks
-----------------

Both checks read the netlist that ``make synth-small`` left in the build folder and run
outside ``make test``.

``make gate-reset`` compiles the netlist in Icarus with the ASAP7 cells' own models, whose
flops start unknown, and with the SRAM macro models. Every input idles from time 0. The
bench first checks that some control output is unknown before reset, which shows that the
netlist really starts from x and that the check can see it. It then asserts reset for 16
cycles and checks the handshake bits of the host, memory, APB and record ports,
``key_ready_o``, ``drain_done_o`` and ``irq_o`` in reset and for 64 cycles after it. On the
netlist of the tenth whole small build (537,684 cells) it passed, after 326 s of
compilation and 112 s of simulation at 6.6 GB of memory. On the run before, it passed after
1,229 s and 776 s at 7.0 GB, on a machine loaded by other work. On the netlist of the last small
build (451,270 cells, with the clock gates of ``ime_aes`` and ``ime_ghash`` and the model
of the ASAP7 clock-gating cell) it passed after 134 s of compilation and 54 s of
simulation.

``make gate-test`` runs one top-level case (``GATE_TEST``, ``top_smoke`` by default) on the
netlist in Verilator. Verilator takes no UDP tables, so Yosys turns each combinational cell
into the logic of its Liberty function and flattens the design. The flip-flops stay
instances of our own models of the ASAP7 sequential cells (``syn/models/asap7_seq_cells.sv``),
and the macros take the SRAM models. A cell with neither stops the conversion. The bench
leaves out its performance monitor, which probes signals inside the RTL, and the
properties bound into the units. The small netlist uses ``DFFHQx4`` (34,402) and
``DFFASRHQNx1`` (29,003) and no latch or clock gate. On it the conversion took 270 s at
5.0 GB, and Verilator took about 30 minutes at 12.8 GB to write 320 MB of C++, which the
target compiles file by file without optimization. That compile has not finished on this
machine, so ``make gate-test`` has not passed (see the known issues).

``make gate-root`` runs the ``ime_root`` unit bench the same way on that unit's netlist from
``make synth-block BLOCK=ime_root CFG=small`` and passed its six cases in about two
minutes. A copy of the flop models that ignored the reset of ``DFFASRHQNx1`` failed one of
them, which shows that the bench sees a wrong model. A copy that ignored its set still
passed, because only three flops of the unit use it.

What was not run
----------------

Only ``ime_root`` of the small build has been laid out, and the layout of ``ime_pverify``
stopped in clock tree synthesis. ``make gate-test`` has not passed. ``ime_csr`` has no
synthesis top of its own. The whole builds were synthesized on the sources after the second
rework of the counter cache, the host slave and the line data path, and before the third
rework of the units, which were measured on their own.
