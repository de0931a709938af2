# the same pass on global-route parasitics, then setup repair wins back what the hold cells took,
# with the moved cells routed again
proc sht_hold_repair_grt {} {
  set margin 0
  if {[info exists ::env(HOLD_SLACK_MARGIN)]} {
    set margin $::env(HOLD_SLACK_MARGIN)
  }
  estimate_parasitics -global_routing
  global_route -start_incremental
  repair_timing -hold -hold_margin $margin -max_buffer_percent 60 -verbose
  repair_timing -setup -setup_margin 0 -repair_tns 100 -verbose
  detailed_placement
  global_route -end_incremental
}
sht_hold_repair_grt
