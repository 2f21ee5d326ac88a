# Kept boundaries and black boxes

# Mark the black boxes
if { [env_var_exists_and_non_empty SYNTH_BLACKBOXES] } {
  source [file join [file dirname [info script]] blackbox.tcl]
}

# Keep every channel engine as a module
# The flow keeps a module whose estimated size, less the kept modules below
# it, is above SYNTH_MINIMUM_KEEP_SIZE. That flattens aq_chan into the top
# and maps its own logic once per channel. The size pass never looks inside
# a module that is already kept, so marking aq_chan alone would flatten
# every unit of the channel into it. The flow's own choice is therefore made
# here on a copy of the design, and aq_chan is kept in addition. slang names
# each elaborated module after its first instance
# (aq_chan$aq_top.g_chan[0].u_chan), so SYNTH_KEEP_MODULES cannot name it.
if { $::env(SYNTH_HIERARCHICAL) && [env_var_exists_and_non_empty SYNTH_MINIMUM_KEEP_SIZE] } {
  design -save canonical
  synth -run :fine
  convert_liberty_areas
  keep_hierarchy -min_cost $::env(SYNTH_MINIMUM_KEEP_SIZE)
  set kept [tee -q -s result.string select -list-mod A:keep_hierarchy]
  design -load canonical
  foreach module $kept {
    setattr -mod -set keep_hierarchy 1 =$module
  }
  setattr -mod -set keep_hierarchy 1 aq_chan aq_chan\$*
  puts "canonicalize: [llength $kept] modules kept by size, and aq_chan"
}
