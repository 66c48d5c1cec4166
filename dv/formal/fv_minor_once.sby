# Every write answer of the counter cache belongs to an accepted write and raises the minor
# of its line by one, or starts a new major at minor 1 after a re-encryption. The prove task
# has not closed, and make formal does not run this file (see the verification document).
# Storage starts at zero, which lets ABC drop every bit the proof top holds at zero.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc scorr; dc2; pdr
cover: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -f rtl/common.f -f rtl/ime_meta.f dv/formal/ime_fv_reset.sv \
  dv/formal/ime_fv_host.sv \
  dv/formal/ime_ctr_cache_props.sv dv/formal/bind_ctr_cache.sv dv/formal/fv_minor_once.sv \
  --top fv_minor_once
prep -top fv_minor_once
flatten
memory_map
opt_clean
setundef -zero -init * w:*watch* %ci1 w:mask %ci1 %u %d
async2sync
dffunmap

[files]
rtl rtl
dv/formal dv/formal
