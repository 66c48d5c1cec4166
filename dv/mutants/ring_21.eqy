# Mutant row 21 against ime_root in one build, filled in by scripts/mutant_eqy.py

[options]

[gold]
read_slang @ROOT@/rtl/ime_pkg.sv @ROOT@/rtl/ime_fifo.sv @GOLD@ @ROOT@/syn/wrappers/ime_root_syn.sv --top ime_root_syn -G Small=@SMALL@
prep -top ime_root_syn
setundef -zero -init

[gate]
read_slang @ROOT@/rtl/ime_pkg.sv @ROOT@/rtl/ime_fifo.sv @GATE@ @ROOT@/syn/wrappers/ime_root_syn.sv --top ime_root_syn -G Small=@SMALL@
prep -top ime_root_syn
setundef -zero -init

# The ring runs the other way round in the mutant, so its registers and indices are
# compared only through the outputs they drive
[match *]
gold-nomatch *buf_seq_q*
gold-nomatch *buf_root_q*
gold-nomatch *head_q*
gold-nomatch *tail_idx*
gold-nomatch *last_idx*
gold-nomatch *older*
gate-nomatch *buf_seq_q*
gate-nomatch *buf_root_q*
gate-nomatch *head_q*
gate-nomatch *tail_idx*
gate-nomatch *last_idx*
gate-nomatch *older*

# Most partitions hold no ring state and fall to induction at once. Those that read the
# ring go straight to PDR, which finds the slot mapping between the two rings. The small
# build has four of the eight releasable bits.
[strategy sat]
use sat
depth 5
noapply ime_root_syn.u_dut.newest_root
noapply ime_root_syn.u_dut.pop_root
noapply ime_root_syn.u_dut.pop_count
noapply ime_root_syn.u_dut.releasable.0
noapply ime_root_syn.u_dut.releasable.1
noapply ime_root_syn.u_dut.releasable.2
noapply ime_root_syn.u_dut.releasable.3
noapply ime_root_syn.u_dut.releasable.4
noapply ime_root_syn.u_dut.releasable.5
noapply ime_root_syn.u_dut.releasable.6
noapply ime_root_syn.u_dut.releasable.7

[strategy pdr]
use sby
xprop off
engine abc pdr
timeout 1500
