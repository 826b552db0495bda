# time rst_n from CTS on, now that placement has buffered it
set reset_ports [get_ports -quiet rst_n]
if {[llength $reset_ports] > 0} {
  unset_path_exceptions -from $reset_ports
}
