# The counter cache's entry admits no operation into a set that an older operation in the
# pipeline still changes, by k-induction. The cover task reaches an admitted request.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -f rtl/common.f rtl/ime_ctr_cache_pkg.sv \
  rtl/ime_ctr_cache_issue.sv dv/formal/ime_fv_reset.sv dv/formal/ime_ctr_cache_issue_props.sv \
  dv/formal/bind_ctr_cache_issue.sv dv/formal/fv_minor_admit.sv --top fv_minor_admit
prep -top fv_minor_admit
async2sync
dffunmap

[files]
rtl rtl
dv/formal dv/formal
