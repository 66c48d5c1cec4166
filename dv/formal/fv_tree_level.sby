[tasks]
level1 bmc
level2 bmc

[options]
bmc: mode bmc
bmc: depth 16

[engines]
bmc: smtbmc yices

[script]
level1: read_slang -DFORMAL -DSYNTHESIS -f rtl/common.f -f rtl/ime_tree.f dv/formal/ime_fv_reset.sv \
level1:   dv/formal/ime_tree_lvl_props.sv dv/formal/ime_tree_lvl_buf_props.sv dv/formal/bind_tree.sv \
level1:   dv/formal/fv_tree_level.sv --top fv_tree_level -G Level=1
level2: read_slang -DFORMAL -DSYNTHESIS -f rtl/common.f -f rtl/ime_tree.f dv/formal/ime_fv_reset.sv \
level2:   dv/formal/ime_tree_lvl_props.sv dv/formal/ime_tree_lvl_buf_props.sv dv/formal/bind_tree.sv \
level2:   dv/formal/fv_tree_level.sv --top fv_tree_level -G Level=2
prep -top fv_tree_level
async2sync
dffunmap

[files]
rtl rtl
dv/formal dv/formal
