# The root register takes a released chain's entry and no speculative one before its
# release, bounded (see the verification document). The cover task shows a speculative
# chain released within that bound.

[tasks]
prove
cover

[options]
prove: mode bmc
cover: mode cover
depth 14

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -f rtl/common.f rtl/ime_root.sv dv/formal/ime_fv_reset.sv \
  dv/formal/ime_root_props.sv dv/formal/bind_root.sv dv/formal/fv_write_reaches_root.sv \
  --top fv_write_reaches_root
prep -top fv_write_reaches_root
async2sync
dffunmap

[files]
rtl rtl
dv/formal dv/formal
