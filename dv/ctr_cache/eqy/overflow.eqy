# Mutants of ime_ctr_cache_overflow against the shipped file, from reset, with abc pdr

[gold]
read_slang @ROOT@/rtl/ime_pkg.sv @ROOT@/rtl/ime_ctr_cache_overflow.sv @ROOT@/dv/ctr_cache/eqy/ime_ctr_cache_overflow_eqy.sv --top ime_ctr_cache_overflow_eqy
prep -top ime_ctr_cache_overflow_eqy
flatten

[gate]
read_slang @ROOT@/rtl/ime_pkg.sv @GATE@ @ROOT@/dv/ctr_cache/eqy/ime_ctr_cache_overflow_eqy.sv --top ime_ctr_cache_overflow_eqy
prep -top ime_ctr_cache_overflow_eqy
flatten

# The major of the hand-off differs until the first overflow loads it, so only the
# outputs are compared
[match *]
gold-nomatch u_overflow.*
gate-nomatch u_overflow.*
gold-nomatch pending_block
gate-nomatch pending_block
gold-nomatch block
gate-nomatch block
gold-nomatch major
gate-nomatch major
gold-nomatch first
gate-nomatch first
gold-nomatch ctr
gate-nomatch ctr
gold-nomatch commit_block
gate-nomatch commit_block

# All outputs in one partition, so that no output becomes a free cut point of another
[collect *]
group *

[strategy pdr]
use sby
engine abc pdr
