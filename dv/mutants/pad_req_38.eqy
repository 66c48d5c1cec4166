# Mutant row 38 against the line data path's write side in one build, filled in by
# scripts/mutant_eqy.py

[options]

[gold]
read_slang @ROOT@/rtl/ime_pkg.sv @ROOT@/rtl/ime_ram_1p.sv @ROOT@/rtl/ime_ram_1r1w.sv @ROOT@/rtl/ime_fifo.sv @ROOT@/rtl/ime_line_store.sv @GOLD@ --top ime_line_dp_wr_rows -G Cfg=ime_pkg::@CFG@
prep -top ime_line_dp_wr_rows
memory_map
setundef -zero -init

[gate]
read_slang @ROOT@/rtl/ime_pkg.sv @ROOT@/rtl/ime_ram_1p.sv @ROOT@/rtl/ime_ram_1r1w.sv @ROOT@/rtl/ime_fifo.sv @ROOT@/rtl/ime_line_store.sv @GATE@ --top ime_line_dp_wr_rows -G Cfg=ime_pkg::@CFG@
prep -top ime_line_dp_wr_rows
memory_map
setundef -zero -init

# Every field of the request is assigned after its default, so both designs elaborate to
# the same logic
[strategy sat]
use sat
depth 1
