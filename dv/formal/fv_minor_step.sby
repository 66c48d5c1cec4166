# The fourth stage of the counter cache raises the addressed minor by exactly one for each
# write it answers and changes its data row in no other way, by k-induction. The cover task
# reaches an answered write, a parked write and a page commit.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -f rtl/common.f rtl/ime_ctr_cache_pkg.sv \
  rtl/ime_ctr_cache_overflow.sv rtl/ime_ctr_cache_update.sv dv/formal/ime_fv_reset.sv \
  dv/formal/ime_ctr_cache_update_props.sv dv/formal/bind_ctr_cache_update.sv \
  dv/formal/fv_minor_step.sv --top fv_minor_step
prep -top fv_minor_step
async2sync
dffunmap

[files]
rtl rtl
dv/formal dv/formal
