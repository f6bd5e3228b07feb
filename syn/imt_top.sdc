# Imatra-TPC timing constraints

# Clock
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port budgets
# A path between two units runs through the driver's output, the wire and the
# receiver's input. Each unit sees the other 70% of the period as external
# delay, so its own part of a port path keeps 30% less the setup uncertainty
# (700 ps). The assembled path pays the uncertainty once, so the wire between
# two units keeps 1,050 ps. Outputs must hold for 50 ps plus the hold
# uncertainty after the reference edge and inputs assume 50 ps, so the
# minimum delays compose with 20 ps to spare for skew between the two
# reference registers.
set port_side_share 0.30
set port_max_delay [expr {(1.0 - $port_side_share) * $clk_period}]
set port_min_delay 50
set input_min_delay $port_min_delay
set output_min_delay [expr {-$port_min_delay}]

# Split the period of the APB response
# The APB master launches psel, penable and pwrite and samples pready, pslverr
# and prdata in the same cycle, and the registers answer through logic alone.
# At 70% on both ends that path would keep -1,050 ps, so these six ports take
# 35% each and the response keeps the same 700 ps as any other unit side.
set apb_port_delay [expr {0.5 * $port_max_delay}]

# Collect the ports
set clk_port [get_ports clk]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
set data_outputs [all_outputs]
set apb_inputs [get_ports -quiet {psel penable pwrite}]
set apb_outputs [get_ports -quiet {pready pslverr prdata*}]

# Pick a register clock pin as the port reference
# Every data port is driven or captured by a register of another unit on the
# same clock tree, so port delays count from the clock at a register of this
# one. Counted from the clk port instead, an input launches a whole tree
# early, and hold repair pads every input path by the insertion delay.
# Before the tree is built the reference is ideal, as the clk port is.
set register_clock_pins {}
foreach pin [all_registers -clock_pins] {
  lappend register_clock_pins [get_full_name $pin]
}
set port_reference {}
if {[llength $register_clock_pins] > 0} {
  set port_reference [list -reference_pin [get_pins [lindex [lsort $register_clock_pins] 0]]]
}

# Constrain inputs and outputs
set_input_delay -clock clk {*}$port_reference -max $port_max_delay $data_inputs
set_input_delay -clock clk {*}$port_reference -min $input_min_delay $data_inputs
set_output_delay -clock clk {*}$port_reference -max $port_max_delay $data_outputs
set_output_delay -clock clk {*}$port_reference -min $output_min_delay $data_outputs
if {[llength $apb_inputs] > 0} {
  set_input_delay -clock clk {*}$port_reference -max $apb_port_delay $apb_inputs
}
if {[llength $apb_outputs] > 0} {
  set_output_delay -clock clk {*}$port_reference -max $apb_port_delay $apb_outputs
}

# Drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 $data_outputs

# Cut the reset pins at the synchronizers
# The reset pins are asynchronous to clk and reach only the first flop
# of their synchronizer, which resolves metastability in its second flop.
# The synchronized resets are timed as ordinary paths to the reset pins.
set async_reset_ports [get_ports -quiet {presetn rx_rst_n tx_rst_n crx_rst_n}]
if {[llength $async_reset_ports] > 0} {
  set_false_path -from $async_reset_ports
}
