# Constraints for one unit synthesized alone: the router's clock, a fifth of the period on each side

set clock_period 1876
set input_max 375
set input_min 40
set output_max 375
set output_min -40

# Clock, virtual for a unit without one
if {[llength [get_ports -quiet clk_i]] > 0} {
  create_clock -name clk -period $clock_period [get_ports clk_i]
} else {
  create_clock -name clk -period $clock_period
}

# Every port but clock and reset, which stays untimed as in the router's constraints
set data_inputs {}
foreach port [get_ports -filter "direction == input" *] {
  if {[get_name $port] ni {clk_i rst_ni}} {
    lappend data_inputs $port
  }
}
set data_outputs [get_ports -filter "direction == output" *]

set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk $data_outputs
set_output_delay -min $output_min -clock clk $data_outputs
