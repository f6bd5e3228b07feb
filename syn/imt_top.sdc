# Imatra-TPC timing constraints

# Clock
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port budgets
# A path between two units runs through the driver's output, the wire and the
# receiver's input. By default each unit sees 70% of the period as external
# delay, so its own part of a port path keeps 30% less the setup uncertainty
# (700 ps), and the wire keeps 1,050 ps. A connection composes when
# output delay + input delay >= period - setup uncertainty + wire.
# Outputs must hold for 50 ps plus the hold uncertainty after the reference
# edge and inputs assume 50 ps, so the minimum delays compose with 20 ps to
# spare for skew between the two reference registers.
set port_side_share 0.30
set port_max_delay [expr {(1.0 - $port_side_share) * $clk_period}]
set port_min_delay 50
set input_min_delay $port_min_delay
set output_min_delay [expr {-$port_min_delay}]

# Split the period of the APB response
# The APB master launches psel, penable, pwrite, paddr and pwdata and samples
# pready, pslverr and prdata in the same cycle, and the registers answer
# through logic alone. At 70% on both ends that path would keep -1,050 ps, so
# these ports take 35% each and the response keeps the same 700 ps as any
# other unit side.
set apb_port_delay [expr {0.5 * $port_max_delay}]

# Collect the ports
set clk_port [get_ports clk]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
set data_outputs [all_outputs]
set apb_inputs [get_ports -quiet {psel penable pwrite paddr* pwdata*}]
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

# Budget the connections that the default cannot time
# Each row gives a unit, the direction and ports, the maximum delay as a share
# of the period, and the register or path that justifies it. A driver that is
# a bare register keeps 450 ps at 80%, and its receivers take 34%, so the wire
# keeps 400 ps. A path through a unit gets the part of its chain that the
# units on either side leave. Only the maximum delays change, so the minimum
# delays still compose. The rows apply only where the named unit is the
# design, which keeps the ports of imt_top at the default.
set connection_budgets {
  {imt_regs      output {cfg_align*} 0.80
   "align_q drives the port with no logic after it"}
  {imt_rx_framer input  {cfg_align*} 0.34
   "driven straight from align_q of imt_regs"}
  {imt_rx_framer output {frm_*} 0.80
   "the delay line registers dl_* drive the ports with no logic after them"}
  {imt_llr_cond  input  {frm_*} 0.34
   "driven straight from the delay line registers dl_* of the framer"}
  {imt_llr_cond  output {cnd_eob cnd_blk_*} 0.80
   "output registers of the conditioner with no logic after them"}
  {imt_siso_lane output {lane_out_dec*} 0.80
   "lane_out_dec drives the port with no logic after it"}
  {imt_iter_ctl  input  {siso_out_valid siso_out_ctx siso_out_col siso_out_group* siso_out_pass*} 0.34
   "driven straight from siso_valid and siso_tag_pipe of imt_siso"}
  {imt_iter_ctl  input  {siso_out_dec*} 0.34
   "driven straight from lane_out_dec of the SISO lanes"}
  {imt_iter_ctl  input  {frm_sob cnd_eob cnd_blk_*} 0.34
   "driven straight from dl_sob of the framer and the output registers of the conditioner"}
  {imt_rx_framer output {rx_lock} 0.80
   "rx_lock of the quality module drives the port with no logic after it"}
  {imt_tx        output {st_tx_in_step} 0.80
   "one compare of tx_step_q"}
  {imt_regs      input  {rst_n st_rx_lock st_tx_in_step} 0.48
   "through the read multiplexer to prdata, whose far end keeps 35%"}
  {imt_tx        input  {rst_n} 0.16
   "through tx_issue_word to tx_in_ready and tx_in_eob, ports of imt_top at 70%"}
  {imt_tx        output {ev_tx_block ev_tx_underrun ev_tx_sync_err} 0.16
   "from tx_in_valid and tx_in_sob, ports of imt_top at 70%"}
  {imt_regs      input  {ev_tx_block ev_tx_underrun ev_tx_sync_err} 0.88
   "captured in inc_q and irq_status_q behind one gate"}
  {imt_blk_bank  input  {bank_rd_entry* bank_ro_entry* bank_ro_pair*} 0.40
   "through the read multiplexer, from the entry logic of imt_blk_work"}
  {imt_blk_bank  output {bank_rd_c* bank_rd_r* bank_ro_dec* bank_ro_h*} 0.36
   "through the read multiplexer, to the context select of imt_blk_work"}
}

# Find the name of the design
# Some timers return the design as an object rather than as its name.
set design_name [current_design]
if {![regexp {^[A-Za-z_][A-Za-z0-9_]*$} $design_name]} {
  set design_name [get_full_name $design_name]
}

# Apply the rows of this design
foreach row $connection_budgets {
  lassign $row unit direction patterns share reason
  if {$unit ne $design_name} {
    continue
  }
  set ports [get_ports -quiet $patterns]
  if {[llength $ports] == 0} {
    error "connection budget of $unit: no port matches $patterns"
  }
  set delay [expr {$share * $clk_period}]
  if {$direction eq "input"} {
    set_input_delay -clock clk {*}$port_reference -max $delay $ports
  } else {
    set_output_delay -clock clk {*}$port_reference -max $delay $ports
  }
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
