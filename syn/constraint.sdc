# Aquileia-MBIST timing constraints (ASAP7, ps)

set clk_period 2083
set tck_period 16667
set min_fraction 0.05

# Clocks
create_clock -name clk -period $clk_period [get_ports clk]
set tck_ports [get_ports -quiet i_tck]
if {[llength $tck_ports] > 0} {
  create_clock -name tck -period $tck_period $tck_ports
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
# Paths from rst_n and i_trst_n into a reset synchronizer are false paths.
# At the top level both raw resets reach nothing else, and i_trst_n reaches
# only the TAP's own synchronizer. A unit laid out alone takes the
# synchronized engine reset on rst_n, which stays timed with the block port
# budget. The synchronizer is flattened into its parent or kept as a module.
port_budget clk $clk_period 0.40 [get_ports rst_n]
if {[llength $tck_ports] > 0} {
  port_budget tck $tck_period 0.40 [get_ports i_trst_n]
}
set reset_synchronizers [concat [get_cells -hierarchical -quiet {*u_rst_sync.*}] \
  [get_cells -quiet {u_rst_sync/* */u_rst_sync/*}]]
if {[llength $reset_synchronizers] > 0} {
  set_false_path -from [get_ports -quiet {rst_n i_trst_n}] -to $reset_synchronizers
}

# TAP crossing
# The request, the acknowledge and the flags cross through two-flop
# synchronizers, whose first stages are false paths. The 49 payload bits
# and the 34 result bits are held under the handshake and taken at least
# two clk periods after their launch, so these and any other paths between
# the clocks get one clk period without clock latency and no hold check.
if {[llength $tck_ports] > 0} {
  set clk_stages [get_cells -hierarchical -quiet {*u_tap_cdc.u_req_sync.stage_r*}]
  set tck_stages [get_cells -hierarchical -quiet {*u_tap.u_sync.stage_r*}]
  if {[llength $clk_stages] == 0 || [llength $tck_stages] == 0} {
    error "constraint.sdc: a first stage of the TAP crossing synchronizers is missing"
  }
  foreach {from to stages} [list tck clk $clk_stages clk tck $tck_stages] {
    set_max_delay $clk_period -ignore_clock_latency -from [get_clocks $from] -to [get_clocks $to]
    set_false_path -hold -from [get_clocks $from] -to [get_clocks $to]
    set_false_path -from [get_clocks $from] -to $stages
  }
}

# Stop on a port without a budget
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_full_name $port]
  if {$name ni {clk i_tck} && $name ni $budgeted} {
    error "constraint.sdc: port $name has no input or output delay"
  }
}
