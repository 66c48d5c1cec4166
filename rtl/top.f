rtl/ime_mode.sv
rtl/ime_top.sv
rtl/ime_top_large.sv
rtl/ime_top_small.sv
