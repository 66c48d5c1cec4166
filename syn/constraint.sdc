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

# Ports are timed against the clock at the neighbour's flops. Before layout every clock is
# ideal, so that is clk itself. In layout our flops see the delay of the clock tree, and the
# neighbour's flops, which hang on the same tree, see about as much. The ports then refer to
# a virtual clock whose source latency stands for that tree, so that a flop fed straight from
# a port is not held back by hold buffers for a skew that does not exist on the chip. The
# layout report gives the tree's real latency beside this figure.
set port_clock clk
if { [info exists ::env(IME_LAYOUT)] } {
  set port_clock_latency 50
  create_clock -name clk_port -period $clk_period
  set_clock_latency -source $port_clock_latency [get_clocks clk_port]
  set port_clock clk_port
}

set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -clock $port_clock -max $input_max $data_inputs
set_input_delay -clock $port_clock -min $input_min $data_inputs
set_output_delay -clock $port_clock -max $output_max [all_outputs]
set_output_delay -clock $port_clock -min $output_min [all_outputs]

# Before placement the reset is one unbuffered net to every flop, and its delay means
# nothing, so recovery and removal checks at the asynchronous reset pins are cut there.
# Layout (IME_LAYOUT set by make pnr) builds and buffers the reset net and times the checks.
if { ![info exists ::env(IME_LAYOUT)] } {
  set async_pins [all_registers -async_pins]
  if { [llength $async_pins] > 0 } {
    set_false_path -to $async_pins
  }
}
