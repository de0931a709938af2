# worst setup and hold slack of each corner, and the signal nets left without wires, of a routed unit
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# port hold is timed here even where the repair was told to leave it
unset_path_exceptions -hold -from [delete_from_list [all_inputs] [get_ports i_clk]]
unset_path_exceptions -hold -to [all_outputs]

# earliest and latest arrival of core_clk at the registers of one corner
proc tree_span {corner} {
  sta::redirect_string_begin
  report_clock_latency -clock [get_clocks core_clk] -corner $corner -digits 2
  set text [sta::redirect_string_end]
  set early ""
  set late ""
  foreach line [split $text "\n"] {
    if {[regexp {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency\s*$} $line -> low high]} {
      if {$early eq "" || $low < $early} {
        set early $low
      }
      if {$late eq "" || $high > $late} {
        set late $high
      }
    }
  }
  if {$early eq ""} {
    error "no clock latency read at corner $corner"
  }
  return [list $early $late]
}

set report $::env(REPORTS_DIR)/6_corners.rpt
set handle [open $report w]

# The layout gives the port clock one latency that spans the trees of both corners, which charges
# every path between ports with the difference of the corners. Each corner is read here with the
# span of its own tree, as a neighbour on the same tree at that corner would see it.
if {[info exists ::env(PNR_REPORT_HOOK)]} {
  source $::env(PNR_REPORT_HOOK)
}
foreach corner $::env(CORNERS) {
  lassign [tree_span $corner] early late
  set_clock_latency -source -early $early [get_clocks core_clk_ports]
  set_clock_latency -source -late $late [get_clocks core_clk_ports]
  puts $handle [format "latency %s %.1f %.1f" $corner $early $late]
  foreach {check kind} {setup max hold min} {
    # the worst path of every path group, so that paths between ports count as well
    set paths [find_timing_paths -path_delay $kind -corner [sta::find_corner $corner] \
      -group_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      error "no $check path at corner $corner"
    }
    set worst ""
    foreach path $paths {
      set slack [get_property $path slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
    puts $handle [format "slack %s %s %.1f" $corner $check $worst]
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
