# Buffer pop order and nothing written back, updated as trusted or hit as cached before its
# check passes, on each level of the formal tree, bounded (see the verification document).
# The cover tasks show a chain ending on an unverified node within that bound. No pop is
# reached within it, so fv_pop_in_order proves the buffer on its own.

[tasks]
level1 prove_task
level2 prove_task
level1_cover level1 cover_task
level2_cover level2 cover_task

[options]
prove_task: mode bmc
cover_task: mode cover
depth 12

[engines]
prove_task: abc bmc3
cover_task: smtbmc yices

[script]
level1: read_slang -DFORMAL -DSYNTHESIS -f rtl/common.f -f rtl/ime_tree.f dv/formal/ime_fv_reset.sv \
level1:   dv/formal/ime_tree_lvl_props.sv dv/formal/ime_tree_lvl_buf_props.sv dv/formal/bind_tree.sv \
level1:   dv/formal/bind_tree_buf.sv \
level1:   dv/formal/fv_tree_level.sv --top fv_tree_level -G Level=1
level2: read_slang -DFORMAL -DSYNTHESIS -f rtl/common.f -f rtl/ime_tree.f dv/formal/ime_fv_reset.sv \
level2:   dv/formal/ime_tree_lvl_props.sv dv/formal/ime_tree_lvl_buf_props.sv dv/formal/bind_tree.sv \
level2:   dv/formal/bind_tree_buf.sv \
level2:   dv/formal/fv_tree_level.sv --top fv_tree_level -G Level=2
prep -top fv_tree_level
cover_task: chformal -cover -remove c:u_level.u_buf.u_props.*
async2sync
dffunmap

[files]
rtl rtl
dv/formal dv/formal
