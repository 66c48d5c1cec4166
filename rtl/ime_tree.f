rtl/ime_tree_lvl_pkg.sv
rtl/ime_tree_lvl_tags.sv
rtl/ime_tree_lvl_victim.sv
rtl/ime_tree_lvl_flush.sv
rtl/ime_tree_lvl_mem.sv
rtl/ime_tree_lvl_pin.sv
rtl/ime_tree_lvl_intake.sv
rtl/ime_tree_lvl_op.sv
rtl/ime_tree_lvl_store.sv
rtl/ime_tree_lvl_chain.sv
rtl/ime_tree_lvl_buf.sv
rtl/ime_tree_lvl_jobs.sv
rtl/ime_tree_lvl.sv
rtl/ime_pverify_pair.sv
rtl/ime_pverify.sv
