set clk_period 10.417
set clk_port [get_ports clk_i]

create_clock -name clk -period $clk_period $clk_port
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.05 [get_clocks clk]

# port groups
set axil_in [get_ports axil_req_i*]
set stream_in [get_ports {s_llr_i* s_enc_i*}]
set ready_in [get_ports {m_out_ready_i m_enc_ready_i}]
set axil_out [get_ports axil_rsp_o*]
set ready_out [get_ports {s_llr_ready_o s_enc_ready_o}]
set stream_out [get_ports {m_out_o* m_enc_o*}]
set irq_out [get_ports irq_o]

# register requests pass the interconnect's address decode and arbitration
set_input_delay -clock clk -max 4.0 $axil_in
# stream data and valid leave the source's own flops and cross the floorplan
set_input_delay -clock clk -max 2.5 $stream_in
# a sink may form its ready from its own valid and fill state in the same cycle
set_input_delay -clock clk -max 5.0 $ready_in
# every input can come straight from a flop of the same clock with no logic
set_input_delay -clock clk -min 0.3 [concat $axil_in $stream_in $ready_in]

# register responses pass the interconnect's response multiplexer
set_output_delay -clock clk -max 4.0 $axil_out
# a source may use ready combinationally to advance its own pointer
set_output_delay -clock clk -max 4.0 $ready_out
# stream outputs and the interrupt are captured by a flop after routing only
set_output_delay -clock clk -max 2.5 [concat $stream_out $irq_out]
# the capturing flop sits at the port and needs no hold margin beyond the uncertainty
set_output_delay -clock clk -min 0.0 [concat $axil_out $ready_out $stream_out $irq_out]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X [concat $axil_in $stream_in $ready_in]
set_load 0.02 [all_outputs]

# The test enable is held low in functional mode and switches only with the scan flow's
# shift, but it is timed like a slow control input into every clock-gate check.
set_input_delay -clock clk -max 2.5 [get_ports test_en_i]
set_input_delay -clock clk -min 0.3 [get_ports test_en_i]
set_driving_cell -lib_cell sg13g2_buf_4 -pin X [get_ports test_en_i]

# rst_ni asserts asynchronously, so its delays only keep the port constrained
set_input_delay -clock clk -max 2.5 [get_ports rst_ni]
set_input_delay -clock clk -min 0.3 [get_ports rst_ni]

# The reset reaches thousands of flops by one unbuffered net until the layout builds its
# tree, so before placement its arrival means nothing and the port and every asynchronous
# reset pin are left untimed. A layout run must drop both exceptions once the tree is built,
# so that recovery and removal are checked.
set_false_path -from [get_ports rst_ni]
foreach reset_pin {*/RESET_B */SET_B} {
  set pins [get_pins -quiet -hierarchical $reset_pin]
  if {[llength $pins] > 0} {
    set_false_path -to $pins
  }
}
