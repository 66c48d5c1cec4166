# Esbjerg-IME timing constraints, one clock on clk_i for every block and the top

# The flow reads the period from this line for ABC, so it stays a plain number (ps)
set clk_period 2083

# Port budgets in ps. A neighbouring block launches inputs from its own flops and captures
# outputs in its own flops, so each side gets a quarter of the cycle. The minimum values are
# the neighbour's fastest clock-to-output and its hold time.
set input_max [expr {0.25 * $clk_period}]
set input_min 20
set output_max [expr {0.25 * $clk_period}]
set output_min -10

create_clock -name clk -period $clk_period [get_ports clk_i]

set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# Only data pins are timed. Recovery and removal checks at the asynchronous reset pins are cut,
# because before placement the reset is one unbuffered net to every flop and its delay means
# nothing. The reset tree is built and timed in layout, where this cut must be removed.
set async_pins [all_registers -async_pins]
if { [llength $async_pins] > 0 } {
  set_false_path -to $async_pins
}
