source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set reports [file dirname [file dirname $::env(REPORTS_DIR)]]

# instances of each block under the top
set count [dict create]
foreach inst [[ord::get_db_block] getInsts] {
  set name [[$inst getMaster] getName]
  if {[lsearch -exact $::env(WBL_BLOCKS) $name] >= 0} {
    dict incr count $name
  }
}

proc summary { reports design } {
  set file [open [file join $reports $design base wbl_timing_summary.txt]]
  set fields [split [gets $file]]
  close $file
  return [dict create cells [lindex $fields 3] macros [lindex $fields 5] \
    slack [lindex $fields 7] failing [lindex $fields 11]]
}

set out [open $::env(REPORTS_DIR)/wbl_whole.txt w]
puts $out [format "%-18s %9s %9s %7s %12s %9s" module instances cells macros slack_wc_ps failing]
set total_cells 0
set total_macros 0
set worst ""
foreach design [concat $::env(DESIGN_NAME) $::env(WBL_BLOCKS)] {
  if {$design == $::env(DESIGN_NAME)} {
    set instances 1
  } else {
    set instances [expr {[dict exists $count $design] ? [dict get $count $design] : 0}]
  }
  set row [summary $reports $design]
  dict with row {
    puts $out [format "%-18s %9d %9d %7d %12s %9d" $design $instances $cells $macros $slack \
      $failing]
    incr total_cells [expr {$instances * $cells}]
    incr total_macros [expr {$instances * $macros}]
    if {$slack != "none" && ($worst == "" || $slack < $worst)} {
      set worst $slack
    }
  }
}
puts $out [format "%-18s %9s %9d %7d %12s" total "" $total_cells $total_macros $worst]
close $out
