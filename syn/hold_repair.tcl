# Hold repair pads every output against a port clock that spans the trees of both corners, and in
# a unit with thousands of outputs that used up the repair's default budget of buffers (20% of the
# instances) with register-to-macro paths left short. This pass runs after the stage's own repair,
# with a larger budget, so that every end meets the same margin.
proc sht_hold_repair {} {
  set margin 0
  if {[info exists ::env(HOLD_SLACK_MARGIN)]} {
    set margin $::env(HOLD_SLACK_MARGIN)
  }
  estimate_parasitics -placement
  repair_timing -hold -hold_margin $margin -max_buffer_percent 60 -verbose
  detailed_placement
  check_placement -verbose
}
sht_hold_repair
