# worst setup and hold slack of each corner, and the signal nets left without wires, of a routed unit
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set report $::env(REPORTS_DIR)/6_corners.rpt
set handle [open $report w]
foreach corner $::env(CORNERS) {
  foreach {check kind} {setup max hold min} {
    set path [lindex [find_timing_paths -path_delay $kind -corner [sta::find_corner $corner] \
      -group_path_count 1] 0]
    if {$path eq ""} {
      error "no $check path at corner $corner"
    }
    puts $handle [format "slack %s %s %.1f" $corner $check [get_property $path slack]]
  }
}

# a net with two or more pins and no wire is left unrouted
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $handle "unrouted $unrouted"
close $handle
