# Kept boundaries and black boxes

# Keep every channel engine as a module
# The flow would flatten aq_chan into the top, because its own logic is
# below the minimum kept size, and map that logic once per channel. slang
# names each elaborated module after its first instance
# (aq_chan$aq_top.g_chan[0].u_chan), so SYNTH_KEEP_MODULES cannot name it
# and the pattern is set here.
setattr -mod -set keep_hierarchy 1 aq_chan aq_chan\$*

# Mark the black boxes
if { [env_var_exists_and_non_empty SYNTH_BLACKBOXES] } {
  source [file join [file dirname [info script]] blackbox.tcl]
}
