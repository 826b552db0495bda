yosys -import

# register arrays of the unit as the default front end would infer them
set slang_args [list -D SYNTHESIS --keep-hierarchy --top $::env(DESIGN_NAME)]
foreach lib $::env(ADDITIONAL_LIBS) {
  read_liberty -lib $lib
  lappend slang_args --blackboxed-module [file rootname [file tail $lib]]
}
if {$::env(DESIGN_NAME) == "wbl_top"} {
  foreach module $::env(WBL_BLOCKS) {
    lappend slang_args --blackboxed-module $module
  }
}
foreach dir $::env(VERILOG_INCLUDE_DIRS) {
  lappend slang_args -I$dir
}
lappend slang_args {*}$::env(VERILOG_DEFINES) {*}$::env(VERILOG_FILES)
read_slang {*}$slang_args
hierarchy -top $::env(DESIGN_NAME)
memory_collect

set limit 4096
set out [open $::env(REPORTS_DIR)/wbl_arrays.txt w]
puts $out [format "%-60s %6s %6s %8s" "array" "rows" "width" "bits"]
foreach path [split [string trim [tee -q -s result.string select -list t:\$mem_v2]] "\n"] {
  if {$path == ""} {
    continue
  }
  set index [string first "/" $path]
  set module [string range $path 0 [expr {$index - 1}]]
  set cell [string range $path [expr {$index + 1}] end]
  set width [rtlil::get_param -uint $module $cell WIDTH]
  set size [rtlil::get_param -uint $module $cell SIZE]
  set bits [expr {$width * $size}]
  if {$bits > $limit} {
    set name [rtlil::get_param -string $module $cell MEMID]
    puts $out [format "%-60s %6d %6d %8d" "$module $name" $size $width $bits]
  }
}
close $out
