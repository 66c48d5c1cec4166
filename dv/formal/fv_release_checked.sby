[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -DSYNTHESIS -f rtl/common.f -f rtl/ime_tree.f dv/formal/ime_fv_reset.sv \
  dv/formal/ime_pverify_props.sv dv/formal/bind_pverify.sv dv/formal/fv_release_checked.sv \
  --top fv_release_checked
prep -top fv_release_checked
async2sync
dffunmap

[files]
rtl rtl
dv/formal dv/formal
