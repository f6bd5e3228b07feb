# Lane read path across units

set platform $::env(PLATFORM_DIR)
set lib_dir $platform/lib/NLDM
set corner_tags {WC SS BC FF}
set report $::env(PATH_REPORT)

# Read each corner's cells and bank view
define_corners WC BC
foreach {corner tag} $corner_tags {
  foreach lib [list \
      asap7sc7p5t_AO_RVT_${tag}_nldm_211120.lib.gz \
      asap7sc7p5t_INVBUF_RVT_${tag}_nldm_220122.lib.gz \
      asap7sc7p5t_OA_RVT_${tag}_nldm_211120.lib.gz \
      asap7sc7p5t_SEQ_RVT_${tag}_nldm_220123.lib \
      asap7sc7p5t_SIMPLE_RVT_${tag}_nldm_211120.lib.gz] {
    read_liberty -corner $corner $lib_dir/$lib
  }
  read_liberty -corner $corner $::env(PART_VIEW_DIR)/imt_blk_bank_$corner.lib
}

# Join the unit netlists
foreach netlist $::env(PATH_NETLISTS) {
  read_verilog $netlist
}
read_verilog [file join [file dirname [info script]] imt_read_path.v]
link_design imt_read_path

# Time the clock at every unit as ideal
# Only the working blocks have a clock tree in these netlists, so the tree
# is left out everywhere to keep launch and capture on one reference.
create_clock -name clk -period 2500 [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]
if {$::env(WORK_SPEF) ne "none"} {
  read_spef -path u_work $::env(WORK_SPEF)
}

# Pick the ends of the path
set slot_regs [get_cells -quiet {u_iter_ctl/slot_cnt* u_iter_ctl/siso_in_group*}]
set lane_y [get_pins -of_objects [get_cells u_lane/lane_y_s1*] -filter "direction == input"]
set lane_inputs [get_pins -of_objects [get_cells u_lane/lane_*_s1*] -filter "direction == input"]
set bank_cells [get_cells -filter "ref_name == imt_blk_bank" u_work/*]
set bank_inputs [get_pins -of_objects $bank_cells -filter "direction == input"]
set lane_regs [get_cells u_lane/lane_out*]
set iter_regs {}
foreach pin [all_registers -clock_pins] {
  if {[string match u_iter_ctl/* [get_full_name $pin]]} {
    lappend iter_regs $pin
  }
}
set work_address [get_pins u_work/wb_rd_group*]
set work_lines_in [get_pins u_work/siso_in_*]
set work_lines_out [get_pins u_work/siso_out_*]
puts "read_path: [llength $slot_regs] slot registers, [llength $lane_y] lane_y_s1 pins, [llength $bank_cells] banks"

# Report each path at both corners
set channel [open $report w]
close $channel
foreach corner {WC BC} {
  foreach {name delay from through to} [list \
      slot_to_lane_y max $slot_regs $work_address $lane_y \
      iter_ctl_to_lane_s1 max $iter_regs $work_lines_in $lane_inputs \
      lane_to_bank max $lane_regs $work_lines_out $bank_inputs \
      lane_to_bank_hold min $lane_regs $work_lines_out $bank_inputs \
      iter_ctl_to_lane_s1_hold min $iter_regs $work_lines_in $lane_inputs] {
    set channel [open $report a]
    puts $channel "@@path $corner $name"
    close $channel
    report_checks -path_delay $delay -scenes $corner -from $from -through $through -to $to \
      -format full -fields {fanout cap slew} -digits 1 -no_line_splits >> $report
  }
}
set channel [open $report a]
puts $channel "@@end"
close $channel
