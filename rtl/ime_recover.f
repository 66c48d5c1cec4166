rtl/ime_recover_pack.sv
rtl/ime_recover_lines.sv
rtl/ime_recover_trials.sv
rtl/ime_recover_tree.sv
rtl/ime_recover.sv
