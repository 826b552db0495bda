source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report $::env(REPORTS_DIR)/wbl_timing.rpt
set summary $::env(REPORTS_DIR)/wbl_timing_summary.txt

# path groups
set data_inputs [all_inputs -no_clocks]
# the top over black-box blocks has no register of its own
set groups {in2out}
if {[llength [all_registers]] > 0} {
  group_path -name reg2reg -from [all_registers] -to [all_registers]
  group_path -name in2reg -from $data_inputs -to [all_registers]
  group_path -name reg2out -from [all_registers] -to [all_outputs]
  set groups {reg2reg in2reg reg2out in2out}
}
group_path -name in2out -from $data_inputs -to [all_outputs]

# a design without a constrained path reports an infinite slack
proc ps { seconds } {
  if {abs($seconds) > 1.0} {
    return "none"
  }
  return [format "%.1f" [expr {$seconds * 1e12}]]
}

# worst path of a group: start, end, cells between them
proc worst_path { group } {
  set ends [find_timing_paths -path_delay max -corner WC -path_group $group -group_path_count 1]
  if {[llength $ends] == 0} {
    return [format "%-8s no constrained path" $group]
  }
  set path_end [lindex $ends 0]
  set pins [lreverse [[$path_end path] pins]]
  set first 0
  if {[llength $pins] > 1 && [get_full_name [lindex $pins 0]] == "clk"} {
    set first 1
  }
  set depth 0
  foreach pin [lrange $pins $first end] {
    if {![$pin is_top_level_port] && [$pin is_driver]} {
      incr depth
    }
  }
  if {$first == 1} {
    incr depth -1
  }
  set start [get_full_name [lindex $pins $first]]
  set end [get_full_name [lindex $pins end]]
  return [format "%-8s slack_ps %8s depth %3d start %s end %s" $group \
    [ps [$path_end slack]] $depth $start $end]
}

# the abstracts of the top's blocks are counted in their own runs
set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $::env(WBL_BLOCKS) [$master getName]] >= 0} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
}
set worst [sta::worst_slack_cmd max]
set tns [sta::total_negative_slack_cmd max]
set failing [sta::endpoint_violation_count max]

report_checks -path_delay max -corner WC -group_path_count 10 -endpoint_path_count 1 \
  -format end > $report
foreach group $groups {
  report_checks -path_delay max -corner WC -path_group $group -fields {fanout} -digits 1 \
    -format full >> $report
}
report_checks -path_delay min -corner BC -format end >> $report

# start points of the failing paths, buses merged
proc failing_starts { group } {
  set names {}
  foreach path_end [find_timing_paths -path_delay max -corner WC -path_group $group \
    -group_path_count 500 -endpoint_path_count 1 -slack_max 0] {
    set pins [lreverse [[$path_end path] pins]]
    set pin [lindex $pins 0]
    if {[llength $pins] > 1 && [get_full_name $pin] == "clk"} {
      set pin [lindex $pins 1]
    }
    set name [get_full_name $pin]
    regsub {\[[0-9]+\].*$} $name {} name
    regsub {_reg.*$} $name {_reg} name
    dict incr names $name
  }
  set line [format "%-8s failing from:" $group]
  foreach {name count} $names {
    append line " $name ($count)"
  }
  return $line
}

set out [open $summary w]
puts $out [format "design %s cells %d macros %d worst_slack_wc_ps %s tns_wc_ps %s failing_endpoints %d" \
  $::env(DESIGN_NAME) $cells $macros [ps $worst] [ps $tns] $failing]
foreach group $groups {
  puts $out [worst_path $group]
}
foreach group $groups {
  puts $out [failing_starts $group]
}
close $out
