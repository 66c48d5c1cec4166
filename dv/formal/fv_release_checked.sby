# order: releases in seq order and nothing after a failed check, unbounded
# checked: nothing released before its checks pass, bounded (see the verification document)
# checked_cover: a release of a chain with a pair is reachable within that bound

[tasks]
order
checked bounded
checked_cover bounded

[options]
order: mode prove
checked: mode bmc
checked_cover: mode cover
bounded: depth 11

[engines]
order: abc pdr
checked: abc bmc3
checked_cover: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -f rtl/common.f -f rtl/ime_tree.f dv/formal/ime_fv_reset.sv \
  dv/formal/ime_pverify_props.sv dv/formal/bind_pverify.sv dv/formal/fv_release_checked.sv \
  --top fv_release_checked
prep -top fv_release_checked
order: chformal -assert -remove c:*release_checked c:*early_checked
bounded: chformal -assert -remove c:*release_in_order c:*nothing_after_lock c:*lock_latched
async2sync
dffunmap

[files]
rtl rtl
dv/formal dv/formal
