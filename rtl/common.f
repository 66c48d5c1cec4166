rtl/ime_pkg.sv
rtl/ime_rst_sync.sv
rtl/ime_ram_1p.sv
rtl/ime_ram_1r1w.sv
rtl/ime_clk_gate.sv
rtl/ime_fifo.sv
rtl/ime_line_store.sv
rtl/ime_rr_arb.sv
rtl/ime_wrr_arb.sv
