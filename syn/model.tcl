# Black box timing model

foreach lib $::env(AQ_LIBS) {
  read_liberty $lib
}
read_verilog $::env(AQ_NETLIST)
link_design $::env(AQ_TOP)
read_sdc $::env(AQ_SDC)
puts "sta: $::env(AQ_CORNER) loaded $::env(AQ_TOP) from $::env(AQ_NETLIST)"

write_timing_model -library_name $::env(AQ_TOP)_model -cell_name $::env(AQ_TOP) $::env(AQ_MODEL)
puts "sta: $::env(AQ_CORNER) wrote $::env(AQ_MODEL)"
