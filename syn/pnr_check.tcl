# Layout checks after finish

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set out [open $::env(AQ_CHECK_FILE) w]
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]

proc time_ps {value} {
  if {$value eq "none" || abs($value) > 1e20} {
    return none
  }
  return [format %.1f $value]
}

# Count cells and area without fill and tap cells
puts "check: cells and area"
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] in {CORE_SPACER CORE_WELLTAP}} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $out "cells $cells"
puts $out "macros $macros"
puts $out [format "area %.1f" $area]
puts $out [format "core_area %.1f" $core_area]
puts $out [format "utilization %.3f" [expr {$area / $core_area}]]

# Report slack per corner
puts "check: slack at WC and BC"
foreach corner {WC BC} {
  foreach {check min_max} {setup max hold min} {
    set wns [sta::worst_slack -scene $corner -$min_max]
    set tns [sta::total_negative_slack -scene $corner -$min_max]
    puts $out "${check}_wns_$corner [time_ps $wns]"
    puts $out "${check}_tns_$corner [time_ps $tns]"
  }
}

# Report the timed paths of rst_n
# Every unit laid out alone takes a synchronized reset on rst_n, so these
# paths must be timed at both corners.
puts "check: reset paths"
proc path_slack {scene min_max args} {
  set worst none
  foreach path [find_timing_paths -path_delay $min_max -scene $scene {*}$args] {
    set slack [get_property $path slack]
    if {$worst eq "none" || $slack < $worst} {
      set worst $slack
    }
  }
  return $worst
}
puts $out "reset_setup_WC [time_ps [path_slack WC max -from [get_ports rst_n]]]"
puts $out "reset_hold_BC [time_ps [path_slack BC min -from [get_ports rst_n]]]"

# Report the TAP crossing
# The payload and result paths carry a maximum delay of one clk period, and
# each direction must have timed paths where the unit holds the crossing.
puts "check: TAP crossing"
if {[llength [get_clocks -quiet tck]] > 0} {
  puts $out "tck_clock 1"
  foreach {from to} {tck clk clk tck} {
    set slack [path_slack WC max -from [get_clocks $from] -to [get_clocks $to] -group_path_count 1000]
    puts $out "crossing_${from}_${to}_WC [time_ps $slack]"
  }
} else {
  puts $out "tck_clock 0"
}

# Find the worst hold slack at the macro inputs
# Every macro input except its clocks counts, so write and read enables
# are in the figure with the address and data pins.
puts "check: hold at the macro inputs"
set macro_pins {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  foreach pin [get_pins -of_objects [get_cells [$inst getName]]] {
    if {[get_property $pin direction] eq "input" && ![string match *clk [get_property $pin lib_pin_name]]} {
      lappend macro_pins $pin
    }
  }
}
if {[llength $macro_pins] == 0} {
  puts $out "macro_hold_BC none"
} else {
  set worst none
  set failing 0
  foreach pin $macro_pins {
    set paths [find_timing_paths -path_delay min -scene BC -to $pin]
    foreach path $paths {
      set slack [get_property $path slack]
      if {$worst eq "none" || $slack < $worst} {
        set worst $slack
      }
      if {$slack < 0} {
        incr failing
      }
    }
  }
  puts $out "macro_hold_BC [time_ps $worst]"
  puts $out "macro_hold_failing $failing"
  puts $out "macro_pins [llength $macro_pins]"
}

# Count signal nets without wires
puts "check: routing"
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "unrouted $unrouted"
puts $out "design_is_routed [design_is_routed]"

# Count ports without both delays
puts "check: port delays"
set sdc [open $::env(RESULTS_DIR)/6_final.sdc]
set delays [dict create]
foreach line [split [read $sdc] "\n"] {
  if {[regexp {^set_(input|output)_delay .* -(min|max) .*\[get_ports \{([^\}]+)\}\]$} $line -> direction bound port]} {
    dict lappend delays $port $bound
  }
}
close $sdc
set missing 0
foreach bterm [$block getBTerms] {
  set name [$bterm getName]
  if {[$bterm getSigType] in {POWER GROUND} || $name in {clk i_tck}} {
    continue
  }
  set bounds [expr {[dict exists $delays $name] ? [dict get $delays $name] : {}}]
  if {"min" ni $bounds || "max" ni $bounds} {
    puts "check: port $name lacks a minimum or maximum delay"
    incr missing
  }
}
puts $out "ports [llength [$block getBTerms]]"
puts $out "ports_without_delays $missing"

puts $out "end"
close $out
