rtl/ime_recover_lines.sv
rtl/ime_recover_tree.sv
rtl/ime_recover.sv
