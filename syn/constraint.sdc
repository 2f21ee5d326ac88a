# Aquileia-MBIST timing constraints (ASAP7, ps)

set clk_period 2083
set tck_period 16667
set min_fraction 0.05

# Clocks
create_clock -name clk -period $clk_period [get_ports clk]
set tck_ports [get_ports -quiet i_tck]
if {[llength $tck_ports] > 0} {
  create_clock -name tck -period $tck_period $tck_ports
  set_clock_groups -asynchronous -group {clk} -group {tck}
}

# Set input and output delays as shares of the period
set budgeted {}
proc port_budget {clock period max_fraction ports args} {
  global min_fraction budgeted
  if {[llength $ports] == 0} {
    return
  }
  foreach port $ports {
    lappend budgeted [get_full_name $port]
  }
  set direction [get_property [lindex $ports 0] direction]
  if {$direction eq "input"} {
    set_input_delay -max [expr {$period * $max_fraction}] -clock $clock {*}$args $ports
    set_input_delay -min [expr {$period * $min_fraction}] -clock $clock {*}$args $ports
  } else {
    set_output_delay -max [expr {$period * $max_fraction}] -clock $clock {*}$args $ports
    set_output_delay -min [expr {$period * $min_fraction}] -clock $clock {*}$args $ports
  }
}

# Group the clk ports
set apb_inputs [get_ports -quiet {i_psel i_penable i_pwrite i_paddr* i_pwdata* i_pstrb* i_pprot*}]
set apb_outputs [get_ports -quiet {o_pready o_prdata* o_pslverr}]
set array_inputs [get_ports -quiet {i_row_ready* i_col_ready* i_rd_*}]
set array_outputs [get_ports -quiet {o_row_* o_col_*}]
set repair_inputs [get_ports -quiet {i_rep_sdi* i_fuse_*}]
set repair_outputs [get_ports -quiet {o_rep_shift o_rep_update o_rep_sdo o_fuse_* o_irq o_busy}]
set tck_inputs [get_ports -quiet {i_tms i_tdi}]
set tck_outputs [get_ports -quiet {o_tdo o_tdo_en}]

# Collect the ports of a block that is not the top level
set named {}
foreach group {apb_inputs apb_outputs array_inputs array_outputs repair_inputs
  repair_outputs tck_inputs tck_outputs} {
  foreach port [set $group] {
    lappend named [get_full_name $port]
  }
}
lappend named clk rst_n i_tck i_trst_n
set block_inputs {}
foreach port [all_inputs] {
  if {[lsearch -exact $named [get_full_name $port]] < 0} {
    lappend block_inputs $port
  }
}
set block_outputs {}
foreach port [all_outputs] {
  if {[lsearch -exact $named [get_full_name $port]] < 0} {
    lappend block_outputs $port
  }
}

# Engine ports
port_budget clk $clk_period 0.50 $apb_inputs
port_budget clk $clk_period 0.50 $apb_outputs
port_budget clk $clk_period 0.40 $array_inputs
port_budget clk $clk_period 0.40 $array_outputs
port_budget clk $clk_period 0.50 $repair_inputs
port_budget clk $clk_period 0.50 $repair_outputs

# Block ports
# A unit laid out on its own gets 40 % of the period on each port that is
# not a top-level port, the budget of the array port. Ports are grouped by
# name, so o_busy of aq_disp takes the 50 % of the top-level o_busy.
port_budget clk $clk_period 0.40 $block_inputs
port_budget clk $clk_period 0.40 $block_outputs

# TAP ports
port_budget tck $tck_period 0.40 $tck_inputs
port_budget tck $tck_period 0.40 $tck_outputs -clock_fall

# Reset inputs
# At the top level rst_n and i_trst_n feed only their reset synchronizers,
# so both are false paths and their delays only document the budget. A
# channel engine on its own takes the synchronized reset on rst_n, which is
# timed.
port_budget clk $clk_period 0.40 [get_ports rst_n]
if {[llength $tck_ports] > 0} {
  port_budget tck $tck_period 0.40 [get_ports i_trst_n]
  set_false_path -from [get_ports rst_n]
  set_false_path -from [get_ports i_trst_n]
}

# Stop on a port without a budget
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_full_name $port]
  if {$name ni {clk i_tck} && $name ni $budgeted} {
    error "constraint.sdc: port $name has no input or output delay"
  }
}
