rtl/ime_tree_lvl_tags.sv
rtl/ime_tree_lvl_mem.sv
rtl/ime_tree_lvl_pin.sv
rtl/ime_tree_lvl.sv
rtl/ime_pverify_pair.sv
rtl/ime_pverify.sv
