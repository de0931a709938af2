# full-size synthesis of the block at the slow corner
set top [lindex $argv 0]
set out [lindex $argv 1]
set root [file normalize [file join [file dirname [info script]] ..]]
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

proc file_list {path} {
  set dir [file dirname $path]
  set files {}
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[string match "-F *" $line]} {
      lappend files {*}[file_list [file join $dir [string trim [string range $line 3 end]]]]
    } else {
      lappend files [file normalize [file join $dir $line]]
    }
  }
  close $handle
  return $files
}

# macros of each RAM wrapper, counted from the written netlist; instances that differ
# only in a generate index are counted together
proc macro_counts {netlist macros} {
  set counts [dict create]
  set seen [dict create]
  set totals [dict create]
  set handle [open $netlist]
  while {[gets $handle line] >= 0} {
    if {[regexp {^\s*(\S+)\s+\\?(\S+)\s*\(} $line -> cell name] && $cell in $macros} {
      set instance [regsub {\.?g_macro\..*$} $name ""]
      set array [regsub -all {\[[0-9]+\]} $instance {[*]}]
      if {$array eq ""} {
        set array "(top)"
      }
      dict incr counts "$cell $array"
      dict set seen "$cell $array" $instance 1
      dict incr totals $cell
    }
  }
  close $handle
  set lines [list [format "%6s %6s  %-20s %s" macros copies macro array]]
  foreach key [lsort [dict keys $counts]] {
    lappend lines [format "%6d %6d  %-20s %s" [dict get $counts $key] \
      [dict size [dict get $seen $key]] [lindex $key 0] [lindex $key 1]]
  }
  foreach cell $macros {
    set total [expr {[dict exists $totals $cell] ? [dict get $totals $cell] : 0}]
    lappend lines [format "%6d %6s  %-20s total" $total "" $cell]
  }
  return [join $lines "\n"]
}

set cells {}
foreach kind {INVBUF SIMPLE AO OA} {
  lappend cells {*}[glob $lib_dir/asap7sc7p5t_${kind}_RVT_SS_nldm_*.lib.gz]
}
lappend cells {*}[glob $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib]
set macros {fakeram7_256x256 fakeram7_2048x39 fakeregfile_128x64}
foreach macro $macros {
  lappend cells $lib_dir/$macro.lib
}

read_liberty {*}$cells
file mkdir $out/cache
set_build_cache $out/cache

# With SYNTH_UNIT_BORDERS set, the units keep their borders, where the layout cuts the block, and
# the cell usage is given unit by unit. Each is built in place with the times of the whole block.
if {[info exists ::env(SYNTH_UNIT_BORDERS)] && $::env(SYNTH_UNIT_BORDERS)} {
  set_keep_hierarchy -in_place sht_regs sht_ingress sht_mcast sht_admit sht_cellbuf sht_qm sht_mcast_count \
    sht_spill sht_refill sht_dram_blk sht_dram_arb sht_sched sht_deq sht_stats
}
read_rtl -top $top -ignore_assertions {*}[file_list $root/rtl/sht.f]
set_thread_count 8
set_design_rules -same_polarity
read_sdc $root/syn/sht.sdc
synthesize
report_results
report_checks -path_count 20 -format end
report_checks -path_count 5
report_cell_usage
report_estimate -path_count 4 > $out/synth_estimate.txt
report_checks -path_count 5000 -format end > $out/synth_ends.txt
report_checks -path_count 200 > $out/synth_paths.txt
write_netlist $out/$top.v
set usage [macro_counts $out/$top.v $macros]
set handle [open $out/synth_macros.txt w]
puts $handle $usage
close $handle
puts "macros by RAM instance:"
puts $usage
