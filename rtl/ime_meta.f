rtl/ime_mem_mst_intake.sv
rtl/ime_mem_mst_wtab.sv
rtl/ime_mem_mst_bus.sv
rtl/ime_mem_mst_rdata.sv
rtl/ime_mem_mst_answer.sv
rtl/ime_mem_mst.sv
rtl/ime_ctr_cache_pkg.sv
rtl/ime_ctr_cache_wait.sv
rtl/ime_ctr_cache_chain.sv
rtl/ime_ctr_cache_mshr.sv
rtl/ime_ctr_cache_issue.sv
rtl/ime_ctr_cache_hash.sv
rtl/ime_ctr_cache_meta.sv
rtl/ime_ctr_cache_store.sv
rtl/ime_ctr_cache_sweep.sv
rtl/ime_ctr_cache_replay.sv
rtl/ime_ctr_cache_miss.sv
rtl/ime_ctr_cache_overflow.sv
rtl/ime_ctr_cache_lookup.sv
rtl/ime_ctr_cache_update.sv
rtl/ime_ctr_cache_pipe.sv
rtl/ime_ctr_cache.sv
rtl/ime_root.sv
