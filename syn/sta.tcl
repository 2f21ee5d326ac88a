# Post-synthesis timing at one corner

proc note {text} {
  puts "sta: $::env(AQ_CORNER) $text"
}

proc summary {label} {
  set check [expr {$::env(AQ_CORNER) eq "WC" ? "-max" : "-min"}]
  note $label
  report_worst_slack $check -digits 0
  report_tns $check -digits 0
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
summary "all paths"

# Report the worst paths with the reset tree
if {$::env(AQ_CORNER) eq "WC"} {
  puts "\n==== WC setup, worst paths with the reset tree ===="
  report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
    -fields {fanout} -digits 0
}

# List the last stages of the reset synchronizer
# Each stage drives the reset of one channel engine or of the rest of the
# top. The load count is taken through the hierarchy, down to the cell pins.
if {$::env(AQ_CORNER) eq "WC"} {
  set stages [get_cells -quiet {u_rst_sync.o_rst_n*}]
  if {[llength $stages] == 0} {
    set stages [get_cells -quiet {u_rst_sync/o_rst_n*}]
  }
  if {[llength $stages] > 0} {
    puts "\n==== WC setup, last stages of the reset synchronizer ===="
  }
  foreach stage $stages {
    set output [get_pins -of_objects $stage -filter "direction == output"]
    set net [get_nets -of_objects $output]
    with_output_to_variable connections [list report_net [get_full_name $net]]
    if {![regexp {Number of loads: (\d+)} $connections -> loads]} {
      error "no load count for [get_full_name $net]"
    }
    # Read the path slack before the pin arrival, because the other order
    # crashed OpenSTA
    set paths [find_timing_paths -path_delay max -from $stage]
    set slack none
    set endpoint none
    if {[llength $paths] > 0} {
      set slack [format %.0f [get_property [lindex $paths 0] slack]]
      set endpoint [get_full_name [get_property [lindex $paths 0] endpoint]]
    }
    set arrival [expr {max([get_property $output arrival_max_rise], \
      [get_property $output arrival_max_fall])}]
    puts [format "reset stage %s net %s loads %d arrival %.0f worst slack %s at %s" \
      [get_full_name $stage] [get_full_name $net] $loads $arrival $slack $endpoint]
  }
}

# Cut the reset tree for a data-only view
# The reset nets are not buffered before placement, so a path through one
# carries the delay of a single flop driving a whole channel engine.
# The synchronizer is below the keep size and is normally flattened into
# aq_top. Its flops are then cut instead, which also cuts the short paths
# between its stages.
set reset_pins [get_pins -quiet {u_rst_sync/o_rst_n*}]
set reset_flops [get_cells -quiet {u_rst_sync.*}]
if {[llength $reset_pins] > 0} {
  set_false_path -through $reset_pins
} elseif {[llength $reset_flops] > 0} {
  set_false_path -from $reset_flops
} else {
  set_false_path -from [get_ports rst_n]
}
summary "data paths"

# Report the worst paths
if {$::env(AQ_CORNER) eq "WC"} {
  puts "\n==== WC setup, worst paths ===="
  report_checks -path_delay max -group_path_count 300 -endpoint_path_count 1 \
    -fields {fanout} -digits 0
  set worst [find_timing_paths -path_delay max -from [all_registers] -to [all_registers]]
  if {[llength $worst] == 0} {
    error "no register to register path found"
  }
  set slacks {}
  foreach path $worst {
    lappend slacks [get_property $path slack]
  }
  note "register to register paths"
  puts "worst slack max [format %.0f [tcl::mathfunc::min {*}$slacks]]"

  puts "\n==== WC setup, worst register to register paths ===="
  report_checks -path_delay max -from [all_registers] -to [all_registers] \
    -group_path_count 300 -endpoint_path_count 1 -fields {fanout} -digits 0

  # Cut the ports for an internal view
  # A macro is not among all_registers, so this view adds the paths that
  # start or end at a macro pin.
  set_false_path -from [all_inputs -no_clocks]
  set_false_path -to [all_outputs]
  summary "internal paths"
  puts "\n==== WC setup, worst internal paths ===="
  report_checks -path_delay max -group_path_count 100 -endpoint_path_count 1 \
    -fields {fanout} -digits 0
} else {
  # Count the hold violations at macro pins and elsewhere
  set violators [sta::endpoint_violation_count min]
  set at_macros 0
  if {$violators > 0} {
    set paths [find_timing_paths -path_delay min -slack_max 0 \
      -group_path_count $violators -endpoint_path_count 1]
    foreach path $paths {
      set pin [get_property $path endpoint]
      if {[get_property $pin is_port]} {
        continue
      }
      set cell [get_cells -of_objects $pin]
      if {[string match fake* [get_property $cell ref_name]]} {
        incr at_macros
      }
    }
  }
  note "hold violations"
  puts "endpoints $violators, at macro pins $at_macros"

  puts "\n==== BC hold, worst paths ===="
  report_checks -path_delay min -group_path_count 50 -endpoint_path_count 1 \
    -fields {fanout} -digits 0
}
