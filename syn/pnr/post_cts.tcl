# Time the resets once the clock tree is built
#
# Before placement a reset is one net to thousands of registers, so it is
# left without a delay and untimed. By now placement has buffered it and the
# clock tree gives real latencies, so it gets the budgets of the data inputs
# of kpd_pnr.sdc, and the repairs after global routing see its paths.
set reset_delay_max 666
set reset_delay_min 50

foreach name {rst_n dp_rst_n} {
  set port [get_ports -quiet $name]
  if {[llength $port] > 0} {
    set_input_delay -max $reset_delay_max -clock clk $port
    set_input_delay -min $reset_delay_min -clock clk $port
    puts "post_cts: $name timed from here on"
  }
}
