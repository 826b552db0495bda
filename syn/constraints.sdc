set sdc_version 2.0

# clock, 575 MHz in picoseconds
set clk_period 1739
create_clock -name clk -period $clk_period [get_ports clk]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# port budgets
# Every unit port faces a neighbouring unit, so each side of a unit-to-unit path is given
# 70 percent of the period and the other 30 percent is reserved for the neighbour's logic
# and the wire. The minimum delay stands for a neighbour flop on the same edge. It is taken
# from the clock source, so after CTS it falls short by the insertion delay of the tree and
# hold repair then buffers every input path.
set io_max [expr {0.30 * $clk_period}]
set io_min 20
set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max $data_outputs
set_output_delay -clock clk -min $io_min $data_outputs

# port electrical environment
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 $data_outputs

# reset until clock tree synthesis
# The synchronous reset rst_n reaches the data logic of every flop as one unbuffered net
# until placement repairs it, so its delay before then is not real. The path from rst_n
# is false up to CTS, where syn/pre_cts.tcl removes this exception and rst_n is timed
# like any other input.
set reset_ports [get_ports -quiet rst_n]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
