set clk_period 10.417
set clk_port [get_ports clk_i]

create_clock -name clk -period $clk_period $clk_port
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.05 [get_clocks clk]

# ports face flops of the neighbouring units
set data_inputs [delete_from_list [all_inputs] [list $clk_port [get_ports -quiet rst_ni]]]
set_input_delay -clock clk -max 2.0 $data_inputs
set_input_delay -clock clk -min 0.2 $data_inputs
set_output_delay -clock clk -max 2.0 [all_outputs]
set_output_delay -clock clk -min 0.0 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.02 [all_outputs]

# The reset is not buffered before placement, so it is left out of timing until it is. Its
# delays only keep the port constrained.
if {[llength [get_ports -quiet rst_ni]] > 0} {
  set_input_delay -clock clk -max 2.0 [get_ports rst_ni]
  set_input_delay -clock clk -min 0.2 [get_ports rst_ni]
  set_false_path -from [get_ports rst_ni]
}
