# Corner report and glue paths of a block over hard partitions

source [file join [file dirname [info script]] corner_report.tcl]

set glue_report $::env(REPORTS_DIR)/6_glue_paths.rpt
set channel [open $glue_report w]
close $channel

# Sort the pins of the partition instances
set part_cells [get_cells -filter "ref_name == $::env(PART)" *]
set part_inputs [get_pins -of_objects $part_cells -filter "direction == input"]
set part_clocks [get_pins -of_objects $part_cells -filter "name == clk"]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]

# Report the worst path of each kind at each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    foreach {kind from to} [list \
        port_to_port $data_inputs [all_outputs] \
        port_to_partition $data_inputs $part_inputs \
        partition_to_port $part_clocks [all_outputs] \
        partition_to_partition $part_clocks $part_inputs] {
      set channel [open $glue_report a]
      puts $channel "@@path $corner $check $kind"
      close $channel
      report_checks -path_delay $delay -scenes $corner -from $from -to $to \
        -format full -fields {fanout cap slew} -digits 1 -no_line_splits >> $glue_report
    }
  }
}

set channel [open $glue_report a]
puts $channel "@@end"
close $channel
