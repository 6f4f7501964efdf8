# Kenton-PDCCH timing constraints, 450 MHz, times in ps

set clock_period 2222
set reset_ports  {rst_n dp_rst_n}

# Budgets at the ports of the block, as seen from the neighbouring logic
set input_delay_max  666
set input_delay_min  50
set output_delay_max 666
set output_delay_min 50

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Data ports, without the clock and the resets
set data_inputs {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {$name ne "clk" && [lsearch -exact $reset_ports $name] < 0} {
    lappend data_inputs $port
  }
}

set_input_delay  -max $input_delay_max  -clock clk $data_inputs
set_input_delay  -min $input_delay_min  -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# The resets are synchronous, but each one fans out to thousands of
# registers through a buffer tree that only exists after placement. They
# are left untimed here, and are timed after clock tree synthesis, when
# the tree is built and its real delay is known.
foreach name $reset_ports {
  set port [get_ports -quiet $name]
  if {[llength $port] > 0} {
    set_false_path -from $port
  }
}
