# Black box boundaries

foreach module $::env(SYNTH_BLACKBOXES) {
  # Keep the black box as a boundary
  # The flow's keep_hierarchy pass estimates the size of each module and
  # stops at a black box without a cost, so each black box is marked as a
  # kept boundary, which it counts as zero gates. The "=" lets the selection
  # match a black box.
  setattr -mod -set keep_hierarchy 1 =$module

  # Drop the parameters of its instances
  # OpenSTA does not read a parameter list on a cell instance, and the
  # timing model is one cell for every value.
  set cells [tee -q -s result.string dump t:$module]
  foreach {line name} [regexp -all -inline -line {^\s*parameter \\(\S+)} $cells] {
    setparam -unset $name t:$module
  }
}
