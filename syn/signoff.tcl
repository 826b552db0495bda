# per-corner worst and total negative slack and routed nets of the final design, read by syn/pnr_table.py
set block [ord::get_db_block]
set signal_nets 0
set routed_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] == "POWER" || [$net getSigType] == "GROUND"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] != "NULL"} {
    incr routed_nets
  }
}

set report [open [file join $::env(REPORTS_DIR) wbl_signoff.txt] w]
puts $report "design $::env(DESIGN_NAME)"
puts $report "signal_nets $signal_nets"
puts $report "routed_nets $routed_nets"
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check delay} {setup max hold min} {
    set slack [expr {[sta::worst_slack_scene $scene $delay] * 1e12}]
    set tns [expr {[sta::total_negative_slack_scene_cmd $scene $delay] * 1e12}]
    puts $report [format "%s_%s %.1f" $check $corner $slack]
    puts $report [format "%s_tns_%s %.1f" $check $corner $tns]
  }
}
close $report
