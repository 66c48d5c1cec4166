# When the counter cache's entry admits no operation into a set that an older one still
# changes, a write hit in the fourth stage reads the newest block of its row. Storage starts
# at zero, as in fv_minor_once. The cover task reaches a second write of a row.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc scorr; dc2; pdr
cover: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -f rtl/common.f rtl/ime_ctr_cache_pkg.sv \
  rtl/ime_ctr_cache_store.sv rtl/ime_ctr_cache_meta.sv rtl/ime_ctr_cache_lookup.sv rtl/ime_ctr_cache_overflow.sv \
  rtl/ime_ctr_cache_update.sv rtl/ime_ctr_cache_pipe.sv dv/formal/ime_fv_reset.sv \
  dv/formal/ime_ctr_cache_pipe_props.sv dv/formal/bind_ctr_cache_pipe.sv \
  dv/formal/fv_minor_pipe.sv --top fv_minor_pipe
prep -top fv_minor_pipe
flatten
memory_map
opt_clean
setundef -zero -init * w:*watch* %ci1 %d
async2sync
dffunmap

[files]
rtl rtl
dv/formal dv/formal
