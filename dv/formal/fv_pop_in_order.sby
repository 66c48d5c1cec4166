# The speculative buffer appends in chain order, pops in append order and pops only
# released entries, bounded (see the verification document). The cover task shows pops
# within that bound.

[tasks]
prove
cover

[options]
prove: mode bmc
cover: mode cover
depth 20

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -f rtl/common.f rtl/ime_tree_lvl_pkg.sv rtl/ime_tree_lvl_buf.sv \
  dv/formal/ime_fv_reset.sv dv/formal/ime_tree_lvl_buf_props.sv dv/formal/bind_tree_buf.sv \
  dv/formal/fv_pop_in_order.sv --top fv_pop_in_order
prep -top fv_pop_in_order
async2sync
dffunmap

[files]
rtl rtl
dv/formal dv/formal
