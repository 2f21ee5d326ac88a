# Setup paths from the engine reset synchronizer

proc note {text} {
  puts "reset: $text"
}

# Load the corner libraries
foreach lib $::env(AQ_LIBS) {
  read_liberty $lib
}

# Load the netlist and constraints
read_verilog $::env(AQ_NETLIST)
link_design $::env(AQ_TOP)
read_sdc $::env(AQ_SDC)
note "loaded $::env(AQ_TOP) from $::env(AQ_NETLIST)"
note "all paths"
report_worst_slack -max -digits 0
report_tns -max -digits 0

# Find the last stage of the synchronizer
set source [get_cells -quiet {u_rst_sync.g_sync.stage_r[1]*}]
if {[llength $source] == 0} {
  set source [get_cells -quiet {u_rst_sync/g_sync.stage_r[1]*}]
}
if {[llength $source] != 1} {
  error "reset_paths: no single last stage of u_rst_sync found"
}
note "source [get_full_name $source]"

# Report the worst slack to outputs and to flops
foreach {label targets} [list outputs [all_outputs] flops [all_registers -data_pins]] {
  set paths [find_timing_paths -path_delay max -from $source -to $targets \
    -group_path_count 1 -endpoint_path_count 1]
  if {[llength $paths] == 0} {
    note "to $label: no path"
    continue
  }
  note "to $label: worst slack [format %.0f [get_property [lindex $paths 0] slack]]"
}

# List the worst endpoints
puts "\n==== WC setup, worst endpoints from the reset synchronizer ===="
report_checks -path_delay max -from $source -group_path_count 40 -endpoint_path_count 1 \
  -format end -digits 0
puts "\n==== WC setup, worst paths from the reset synchronizer to outputs ===="
report_checks -path_delay max -from $source -to [all_outputs] -group_path_count 3 \
  -endpoint_path_count 1 -fields {fanout slew} -digits 0
puts "\n==== WC setup, worst paths from the reset synchronizer to flops ===="
report_checks -path_delay max -from $source -to [all_registers -data_pins] \
  -group_path_count 3 -endpoint_path_count 1 -fields {fanout slew} -digits 0
