source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set design $::env(DESIGN_NAME)
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# abstract lef
# The top is only synthesized and timed, never placed, so the view needs a master with the
# block's pins but no real pin positions. Pins are spread along the four edges of a square
# sized for the cell area at 50 percent utilization. No timing model is written, because
# write_timing_model ran for over 15 minutes on wbl_slice without finishing.
set area 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set pins {}
foreach bterm [$block getBTerms] {
  set type [$bterm getSigType]
  if {$type == "POWER" || $type == "GROUND"} {
    continue
  }
  lappend pins [list [$bterm getName] [$bterm getIoType]]
}
set pitch 0.144
set side [expr {max(sqrt($area / 0.5), ([llength $pins] / 4 + 2) * $pitch)}]
set side [expr {ceil($side / 0.27) * 0.27}]
set per_edge [expr {[llength $pins] / 4 + 1}]

set out [open $::env(RESULTS_DIR)/$design.lef w]
puts $out "VERSION 5.8 ;"
puts $out "BUSBITCHARS \"\[\]\" ;"
puts $out "DIVIDERCHAR \"/\" ;"
puts $out "MACRO $design"
puts $out "  CLASS BLOCK ;"
puts $out "  ORIGIN 0 0 ;"
puts $out [format "  SIZE %.3f BY %.3f ;" $side $side]
puts $out "  SYMMETRY X Y ;"
set index 0
foreach pin $pins {
  lassign $pin name direction
  set edge [expr {$index / $per_edge}]
  set offset [expr {($index % $per_edge + 1) * $pitch}]
  switch $edge {
    0 { set x $offset; set y 0.0; set layer M4 }
    1 { set x [expr {$side - 0.072}]; set y $offset; set layer M5 }
    2 { set x $offset; set y [expr {$side - 0.072}]; set layer M4 }
    default { set x 0.0; set y $offset; set layer M5 }
  }
  puts $out "  PIN $name"
  puts $out "    DIRECTION $direction ;"
  puts $out "    USE SIGNAL ;"
  puts $out "    PORT"
  puts $out "      LAYER $layer ;"
  puts $out [format "        RECT %.3f %.3f %.3f %.3f ;" $x $y [expr {$x + 0.072}] [expr {$y + 0.072}]]
  puts $out "    END"
  puts $out "  END $name"
  incr index
}
puts $out "  OBS"
puts $out "    LAYER M1 ;"
puts $out [format "      RECT 0.000 0.000 %.3f %.3f ;" $side $side]
puts $out "  END"
puts $out "END $design"
puts $out "END LIBRARY"
close $out
puts [format "abstract %s area_um2 %.1f side_um %.3f pins %d" $design $area $side [llength $pins]]
