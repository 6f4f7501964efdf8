# Kenton-PDCCH layout constraints, 450 MHz, times in ps

set clock_period 2222
set reset_ports  {rst_n dp_rst_n}

# Budgets at the ports of a unit, as seen from the neighbouring logic
set input_delay_max  666
set input_delay_min  50
set output_delay_max 666
set output_delay_min 50

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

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

# The resets get no delay here, so they stay untimed until their buffer
# trees exist. post_cts.tcl gives them the same budgets once the clock
# tree is built.
