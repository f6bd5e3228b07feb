# Imatra-TPC timing constraints

# Clock
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port budgets
# The neighbouring blocks launch and capture on clk, so each side of a port
# keeps 30% of the period and the wire between them gets the rest.
set port_max_delay [expr {0.30 * $clk_period}]
set input_min_delay 50
set output_min_delay -25

# Collect the ports
set clk_port [get_ports clk]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
set data_outputs [all_outputs]

# Constrain inputs and outputs
set_input_delay -clock clk -max $port_max_delay $data_inputs
set_input_delay -clock clk -min $input_min_delay $data_inputs
set_output_delay -clock clk -max $port_max_delay $data_outputs
set_output_delay -clock clk -min $output_min_delay $data_outputs

# Drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 $data_outputs

# Cut the reset pins at the synchronizers
# The three reset pins are asynchronous to clk and reach only the first flop
# of their synchronizer, which resolves metastability in its second flop.
# The synchronized resets are timed as ordinary paths to the reset pins.
set async_reset_ports [get_ports -quiet {presetn rx_rst_n tx_rst_n}]
if {[llength $async_reset_ports] > 0} {
  set_false_path -from $async_reset_ports
}
