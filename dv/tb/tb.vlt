`verilator_config

// Bench classes and the bench interface are written and read through class handles and
// virtual interfaces, which Verilator's usage analysis does not follow, and the bench does
// its address arithmetic in 64 bits on narrower operands
lint_off -rule UNUSEDSIGNAL -file "dv/tb/*"
lint_off -rule UNDRIVEN -file "dv/tb/*"
lint_off -rule UNUSEDPARAM -file "dv/tb/*"
lint_off -rule WIDTHEXPAND -file "dv/tb/*"

// A bench include file holds a few small classes that belong together
lint_off -rule DECLFILENAME -file "dv/tb/*"
