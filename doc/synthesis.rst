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
     - Synthesizes the small build, ``ime_top_small``, from the integrated file list and
       reports cells and timing. It also says whether the cell count is under the target
       of 200,000 cells without SRAM macros.
   * - ``make synth-block BLOCK=ime_aes CFG=small``
     - Synthesizes one unit in the large or small build through its top in
       ``syn/wrappers/<BLOCK>_syn.sv``. BLOCK is ``ime_aes``, ``ime_ghash`` or
       ``ime_line_dp``.
   * - ``make ram-macros``
     - Simulates the RAM wrappers mapped onto the macro models against an array model.
       It is part of ``make test``.

``SYN_HIERARCHY=1`` keeps the larger modules apart, so that ``synth_stat.txt`` lists cells
by module. ``SYN_CORES`` sets the OpenROAD threads (4 by default). Every run starts from
an empty work folder, so its reports always match the sources it read. On a shared
eight-core machine the units took from 4 minutes (``ime_ghash``, small) to 49 minutes
(``ime_aes``, large), with at most 2.4 GB of memory.

A unit needs its own synthesis top because the configuration struct cannot be set from the
command line. Each top instantiates the unit with ``CfgLarge`` or ``CfgSmall`` picked by a
one-bit ``Small`` parameter, which the flow sets, and brings every port of the unit out
unchanged. A new unit gets a top in ``syn/wrappers/`` and its file list in
``SYN_LIST_<unit>`` in ``syn/syn.mk``.

Reports
-------

Every run writes to ``build/syn/<name>/``, where the name is ``ime_top_small`` or
``<unit>_<build>``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``summary.txt``
     - One line: standard cells, SRAM macros, worst setup slack at the slow corner, logic
       levels on that path and worst hold slack at the fast corner
   * - ``timing.rpt``
     - Cell and macro counts, setup summary at the slow corner, the ten worst endpoints
       with slack, logic levels, start and end, hold summary at the fast corner, and the
       worst path in full
   * - ``synth_stat.txt``
     - Yosys statistics by cell type and the chip area
   * - ``cell_usage.json``
     - OpenROAD cell usage by type
   * - ``flow.log``, ``report.log``
     - Logs of the synthesis and the timing step. The flow's own logs and netlist are in
       ``orfs/``.

The one-line summary is printed at the end and collected in ``build/syn/summary.txt``.
The target fails if the flow fails, if the netlist has no constrained path, or if a
section of ``timing.rpt``, the area in ``synth_stat.txt`` or the summary line is missing.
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
more than 4,096 bits is built from macros, and a smaller one stays in flops. The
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

Each figure below was measured by the make target in its row. The unit's own tests passed
on exactly the sources that the run read. Slack is before placement, as explained above.

.. list-table::
   :header-rows: 1
   :widths: 14 8 12 10 7 11 7 12 10 19

   * - Block
     - Build
     - Standard cells
     - Flip-flops
     - Macros
     - Setup slack, WC (ps)
     - Levels
     - Register to register, WC (ps)
     - Hold slack, BC (ps)
     - Measured by
   * - ime_aes
     - small
     - 141,421
     - 12,098
     - 0
     - +339.9
     - 17
     - +767.0
     - +25.3
     - ``make synth-block BLOCK=ime_aes CFG=small``
   * - ime_aes
     - large
     - 470,317
     - 33,403
     - 0
     - +190.4
     - 19
     - +696.7
     - +25.3
     - ``make synth-block BLOCK=ime_aes CFG=large``
   * - ime_ghash
     - small
     - 42,539
     - 2,705
     - 0
     - +621.9
     - 22
     - +1,035.0
     - +32.6
     - ``make synth-block BLOCK=ime_ghash CFG=small``
   * - ime_ghash
     - large
     - 118,259
     - 5,741
     - 0
     - +746.4
     - 7
     - +1,317.8
     - +32.6
     - ``make synth-block BLOCK=ime_ghash CFG=large``
   * - ime_line_dp
     - small
     - 64,185
     - 9,825
     - 20
     - +506.8
     - 11
     - +671.5
     - -30.0
     - ``make synth-block BLOCK=ime_line_dp CFG=small``

Every setup path meets timing at the slow corner, so no path needs another pipeline stage
yet. The worst path of ``ime_aes`` in both builds runs from the key select bit of a hash
request (``hash_req_i``) through the class arbiter to ``recover_ready_o``, because ready is
the grant and so depends on the requests in the same cycle. It has the half cycle that our
port budgets leave for a path from input to output, and 17 to 19 levels of logic. This is
the path to watch after placement. The worst path of ``ime_ghash`` in the large build is
the same kind (``wr_req_valid_i`` to ``wr_req_ready_o``, 7 levels), and in the small build
it runs from ``wr_req_valid_i`` into the first multiplier stage.

The 20 macros of ``ime_line_dp`` in the small build are all ``fakeregfile_64x64``: two for
each 40 x 128 pad and ciphertext array and four for the 40 x 193 array that also holds the
tag. Its hold violations (1,297 endpoints, -30 ps) are all at macro input pins. The macro
libraries ask for 50 ps of hold, more than a flop's clock-to-output at the fast corner or
the 20 ps minimum input delay, so a flop or input that drives a macro pin directly fails.
Hold buffers are inserted in layout after clock tree synthesis, so we leave them there.

``ime_line_dp`` in the large build does not synthesize. Its read side queues plaintext in
an ``ime_fifo`` of 8 entries of 521 bits (``u_rd.u_plain_queue``), 4,168 bits of flops, and
the flow stops at the array limit above.

In the small build the two units come to 183,960 cells, which leaves 16,040 cells of the
200,000-cell target for every other unit. The architecture's budget for them was about
82,000 (47,000 for the AES pipeline and 35,000 for the multiplier). The whole small build
has not been measured yet (see below).

Where the cells of ime_aes go
-----------------------------

A run with the hierarchy kept, ``make synth-block BLOCK=ime_aes CFG=small SYN_HIERARCHY=1``,
splits the small build's AES unit by module. It optimizes less across module boundaries
and comes to 158,608 cells instead of 141,421, so its figures only show the shares.

.. list-table::
   :header-rows: 1
   :widths: 50 30 20

   * - Part
     - Module
     - Cells
   * - S-boxes of the 14 rounds (224 bytes)
     - ``ime_aes_sbox``
     - 83,258
   * - Key expansion and stored round keys, both keys
     - ``ime_aes_keyexp``
     - 21,026
   * - CMAC message store, 8 x 512 bits
     - ``ime_ram_1r1w``
     - 21,714
   * - Request routing and result ports
     - ``ime_aes``
     - 14,198
   * - Linear layers of the rounds
     - ``ime_aes_round``
     - 7,332
   * - Pipeline registers
     - ``ime_aes_pipe``
     - 7,103
   * - Issue window, CMAC sequencer and class arbiter
     - ``ime_aes_issue``, ``ime_aes_cmac``, ``ime_wrr_arb``
     - 3,977

The S-boxes take about 370 cells a byte. The CMAC store holds exactly 4,096 bits, so by the
wrapper rule it stays in flops and costs as much as both key schedules.

What was not run
----------------

``make synth`` runs but has no result yet. ``ime_top_small`` does not instantiate the
units yet and ties its outputs to zero, so the netlist has no constrained path and the
target fails at the timing step. The 200,000-cell target of the small build is therefore
not measured.

``make pnr`` is outside this work for now. Nothing has been placed or routed, the reset
tree has not been built or timed, and no gate-level simulation of a synthesized netlist
has been run. Units other than those above have no synthesis top yet.
