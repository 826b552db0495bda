set sdc_version 2.0

# clock, 575 MHz in picoseconds
set clk_period 1739
create_clock -name clk -period $clk_period [get_ports clk]

set design [current_design]
set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# port budgets
# The two ends of a path between units share one period. A registered end, which only
# launches from or captures into a register, keeps 30 percent and leaves 70 percent to the
# other end. Where both ends are registered, the sending end keeps 30 percent. A port not
# listed below faces a registered end, so its external delay is 30 percent. The tables of
# doc/implementation.rst give every boundary between the blocks of wbl_top.
set share_short [expr {0.30 * $clk_period}]
set share_long [expr {0.70 * $clk_period}]

# ports that keep 30 percent of the period on this side
set registered_ports [dict create \
  wbl_l1 {m_xreq_valid m_xreq_flit m_fault_valid m_fault_rec m_fault_ready} \
  wbl_xbar_req {s_flit_ready m_flit_valid m_flit} \
  wbl_xbar_req_output {m_pop m_flit_valid m_flit} \
  wbl_xbar_rsp {s_egress_flit_valid s_egress_flit m_flit_valid m_flit
                m_egress_grant_valid m_egress_grant_dst} \
  wbl_slice {m_req_credit_valid m_req_credit_tenant m_req_credit_count
             m_egress_nonempty m_egress_multiple
             m_maint_done m_error_valid m_error_addr
             s_probe_ready m_probe_done_valid m_probe_done_ready m_probe_done_id m_probe_done_status} \
  wbl_slice_ingress {m_credit_valid m_credit_tenant m_credit_count
                     m_pick_valid m_pick_walk m_pick_maint m_pick_tenant m_pick_slot m_pick_flits} \
  wbl_ctrl {s_apb_pready s_apb_prdata s_apb_pslverr
            cfg_tag_base cfg_check_mode cfg_sys_base cfg_sys_limit cfg_way_mask cfg_weight cfg_quota
            cfg_tenant_hold cfg_maint_weight
            m_maint_start m_maint_op m_maint_select m_maint_tenant m_maint_base m_maint_limit
            l1_tenant_idle slice_tenant_idle hit_event miss_event irq_fault irq_error} \
  wbl_probe_router {m_slice_valid m_slice_id m_slice_local
                    m_probe_rsp_valid m_probe_rsp_id m_probe_rsp_status} \
]

set registered {}
if {[dict exists $registered_ports $design]} {
  set registered [dict get $registered_ports $design]
}

# insertion delay
# The delays are taken from the clock pin of one register of the unit, so they include the
# insertion delay that the propagated clock has at that pin in each corner. A neighbour's
# register on the same tree level sees the same insertion delay, and before CTS the
# reference adds nothing. A unit without a register falls back to the clock port.
set clock_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  set cell [get_cells -of_objects $pin]
  if {![string match "fakeram*" [get_property [get_lib_cells -of_objects $cell] name]]} {
    lappend clock_pins [list [get_full_name $pin] $pin]
  }
}
set reference {}
if {[llength $clock_pins] > 0} {
  set reference [list -reference_pin [lindex [lsort -index 0 $clock_pins] 0 1]]
}

# a neighbour register holds its output for at least its clock-to-output delay after the
# edge, 33 ps for DFFHQNx1 at BC, so both ends assume 20 ps
set io_min 20

foreach {direction ports} [list input $data_inputs output $data_outputs] {
  foreach port $ports {
    regsub {\[[0-9]+\]$} [get_full_name $port] {} bus
    if {[lsearch -exact $registered $bus] >= 0} {
      set io_max $share_long
    } else {
      set io_max $share_short
    }
    if {$direction == "input"} {
      set_input_delay -clock clk {*}$reference -max $io_max $port
      set_input_delay -clock clk {*}$reference -min $io_min $port
    } else {
      set_output_delay -clock clk {*}$reference -max $io_max $port
      set_output_delay -clock clk {*}$reference -min [expr {-$io_min}] $port
    }
  }
}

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
