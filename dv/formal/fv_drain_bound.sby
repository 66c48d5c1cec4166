[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -f rtl/common.f rtl/ime_mode.sv dv/formal/ime_fv_reset.sv \
  dv/formal/ime_mode_props.sv dv/formal/fv_drain_bound.sv \
  --top fv_drain_bound
prep -top fv_drain_bound
async2sync
dffunmap

[files]
rtl rtl
dv/formal dv/formal
