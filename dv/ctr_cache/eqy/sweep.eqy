# Mutants of ime_ctr_cache_sweep against the shipped file, from reset, with abc pdr

[gold]
read_slang @ROOT@/rtl/ime_ctr_cache_sweep.sv @ROOT@/dv/ctr_cache/eqy/ime_ctr_cache_sweep_eqy.sv --top ime_ctr_cache_sweep_eqy @PARAMS@
prep -top ime_ctr_cache_sweep_eqy
flatten

[gate]
read_slang @GATE@ @ROOT@/dv/ctr_cache/eqy/ime_ctr_cache_sweep_eqy.sv --top ime_ctr_cache_sweep_eqy @PARAMS@
prep -top ime_ctr_cache_sweep_eqy
flatten

# The sweep position and what is derived from it differ until a sweep starts, so only the
# outputs are compared
[match *]
gold-nomatch u_sweep.*
gate-nomatch u_sweep.*
gold-nomatch set
gate-nomatch set
gold-nomatch way
gate-nomatch way
gold-nomatch first
gate-nomatch first

# All outputs in one partition, so that no output becomes a free cut point of another
[collect *]
group *

[strategy pdr]
use sby
engine abc pdr
