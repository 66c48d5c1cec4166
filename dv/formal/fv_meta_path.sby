# The metadata path from level 0 to the root, bounded (see the verification document). Task
# checked runs the counter cache at level 0 and proves every property of the units on the
# path. Tasks reach and drain put a source of level-0 chains in its place, to show that an
# UPD chain's entry reaches the root and that the path goes quiet within its bound once the
# drain has started. make formal runs checked and its cover only, because reach and drain
# do not reach their cases within a depth it can afford.

[tasks]
checked prove_task
reach prove_task
drain prove_task
checked_cover checked cover_task
reach_cover reach cover_task
drain_cover drain cover_task

[options]
prove_task: mode bmc
cover_task: mode cover
checked: depth 14
reach: depth 22
drain: depth 22

[engines]
prove_task: abc bmc3
cover_task: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -DIME_FV_PATH -f rtl/common.f -f rtl/ime_meta.f -f rtl/ime_tree.f \
  dv/formal/ime_fv_reset.sv dv/formal/ime_fv_host.sv dv/formal/ime_ctr_cache_props.sv \
  dv/formal/bind_ctr_cache.sv dv/formal/ime_ctr_cache_pipe_props.sv dv/formal/bind_ctr_cache_pipe.sv \
  dv/formal/ime_tree_lvl_props.sv dv/formal/ime_tree_lvl_buf_props.sv dv/formal/bind_tree.sv \
  dv/formal/bind_tree_buf.sv dv/formal/ime_pverify_props.sv dv/formal/bind_pverify.sv \
  dv/formal/ime_path_props.sv dv/formal/fv_meta_path.sv --top fv_meta_path \
checked: -G FreeChains=0 -G Latency=0 -G DrainBound=1024
reach: -G FreeChains=1 -G Latency=0 -G DrainBound=1024
drain: -G FreeChains=1 -G Latency=2 -G DrainBound=12
prep -top fv_meta_path
cover_task: chformal -cover -remove a:src=*_props.sv*
flatten
memory_map
opt_clean
setundef -zero -init * w:*watch* %ci1 w:mask %ci1 %u %d
async2sync
dffunmap

[files]
rtl rtl
dv/formal dv/formal
