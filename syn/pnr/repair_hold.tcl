# ============================================================================
# repair_hold.tcl : finish hold repair after clock tree synthesis
# ============================================================================
# The stage's own hold repair stops at a fifth of the cell count. The RAM
# macros ask for 50 ps of hold beside the 50 ps uncertainty on every data
# and address pin, which can take more buffers than that. The repair keeps
# the stage's hold margin, because extraction after routing takes some of it.
set hold_margin 0
if {[info exists ::env(HOLD_SLACK_MARGIN)]} {
  set hold_margin $::env(HOLD_SLACK_MARGIN)
}

# Buffers that the repair may add, as a share of the cells
set hold_buffers 50
if {[info exists ::env(HOLD_BUFFER_PERCENT)]} {
  set hold_buffers $::env(HOLD_BUFFER_PERCENT)
}

if {[worst_slack -min] < $hold_margin} {
  repair_timing -hold -hold_margin $hold_margin -max_buffer_percent $hold_buffers -verbose
  detailed_placement
  check_placement -verbose
}
