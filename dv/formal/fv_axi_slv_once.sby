# Each write burst answered OKAY at its address gives one LineWrite for each of its segments
# on a line, none without one owed, and all of them before its B unless a drain or a failed
# merge read refused them, bounded at 14 cycles (see the verification document). The cover
# task shows a LineWrite of the watched line at cycle 9 and a closed burst at cycle 14, one
# cycle past the bound, because 15 cycles did not finish in 12 minutes.

[tasks]
prove
cover

[options]
prove: mode bmc
cover: mode cover
prove: depth 14
cover: depth 15

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -f rtl/common.f -f rtl/ime_host.f dv/formal/ime_fv_reset.sv \
  dv/formal/ime_axi_slv_props.sv dv/formal/bind_axi_slv.sv dv/formal/fv_axi_slv_once.sv \
  --top fv_axi_slv_once
prep -top fv_axi_slv_once
async2sync
dffunmap

[files]
rtl rtl
dv/formal dv/formal
