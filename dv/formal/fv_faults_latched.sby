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
read_slang -DFORMAL -DSYNTHESIS -f rtl/common.f -f rtl/ime_host.f dv/formal/ime_fv_reset.sv \
  dv/formal/ime_csr_props.sv dv/formal/bind_csr.sv dv/formal/fv_faults_latched.sv \
  --top fv_faults_latched
prep -top fv_faults_latched
async2sync
dffunmap

[files]
rtl rtl
dv/formal dv/formal
