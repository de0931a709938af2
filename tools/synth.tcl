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

set cells {}
foreach kind {INVBUF SIMPLE AO OA} {
  lappend cells {*}[glob $lib_dir/asap7sc7p5t_${kind}_RVT_SS_nldm_*.lib.gz]
}
lappend cells {*}[glob $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib]
foreach macro {fakeram7_256x256 fakeram7_2048x39 fakeregfile_128x64} {
  lappend cells $lib_dir/$macro.lib
}

read_liberty {*}$cells
file mkdir $out/cache
set_build_cache $out/cache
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
