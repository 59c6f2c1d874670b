set clk_period 10.417
set clk_port [get_ports clk_i]

create_clock -name clk -period $clk_period $clk_port
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.05 [get_clocks clk]

set reset_port [get_ports -quiet rst_ni]
set data_inputs [delete_from_list [all_inputs] [concat $clk_port $reset_port]]
set data_outputs [all_outputs]

# ports between units face flops of the neighbouring unit
set_input_delay -clock clk -max 2.0 $data_inputs
set_input_delay -clock clk -min 0.2 $data_inputs
set_output_delay -clock clk -max 2.0 $data_outputs
set_output_delay -clock clk -min 0.0 $data_outputs

# ports that are also block ports keep the block budget
set_input_delay -clock clk -max 4.0 [get_ports -quiet axil_req_i*]
set_input_delay -clock clk -max 2.5 [get_ports -quiet {s_llr_i* s_enc_i*}]
set_input_delay -clock clk -max 5.0 [get_ports -quiet {m_out_ready_i m_enc_ready_i}]
set_output_delay -clock clk -max 4.0 [get_ports -quiet {axil_rsp_o* s_llr_ready_o s_enc_ready_o}]
set_output_delay -clock clk -max 2.5 [get_ports -quiet {m_out_o* m_enc_o* irq_o}]
set_input_delay -clock clk -min 0.3 [get_ports -quiet {axil_req_i* s_llr_i* s_enc_i*}]
set_input_delay -clock clk -min 0.3 [get_ports -quiet {m_out_ready_i m_enc_ready_i}]

# The table request runs from the dj_regs address flops through the dj_codetab request
# check and back to ERR_STATUS in one cycle. Its 10.167 ns after uncertainty are split
# into 2.8 ns in dj_regs up to the request ports, 4.2 ns for the check in dj_codetab and
# 3.167 ns from the response ports to the dj_regs flops.
set_output_delay -clock clk -max 7.367 [get_ports -quiet {tab_req_valid_o tab_req_o*}]
set_input_delay -clock clk -max 7.0 [get_ports -quiet {tab_req_ready_i tab_rsp_err_i}]
set_input_delay -clock clk -max 2.8 [get_ports -quiet {tab_req_valid_i tab_req_i*}]
set_output_delay -clock clk -max 3.167 [get_ports -quiet {tab_req_ready_o tab_rsp_err_o}]

# A write completes without tab_req_ready_i unless it targets TAB_DATA, and only writes
# to other registers raise these strobes, so the ready never reaches them.
set strobes [get_ports -quiet {sq_push_o cq_pop_o stats_clear_o}]
if {[llength $strobes] > 0} {
  set_false_path -from [get_ports tab_req_ready_i] -to $strobes
}

# The generator RAM (2048 x 64) takes about 9 ns from clock to data at the slow corner.
# Its data goes straight into the e_gen_q flops of dj_enc_core, so that side is given
# 0.8 ns and the read side the rest.
set_output_delay -clock clk -max 0.8 [get_ports -quiet gen_rd_data_o*]
set_input_delay -clock clk -max 9.367 [get_ports -quiet gen_rd_data_i*]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.02 $data_outputs

# The reset leaves the block's synchronizer flop, so recovery and removal are timed from
# the port once the layout has built its tree.
if {[llength $reset_port] > 0} {
  set_input_delay -clock clk -max 2.0 $reset_port
  set_input_delay -clock clk -min 0.2 $reset_port
  set_driving_cell -lib_cell sg13g2_buf_4 -pin X $reset_port
}
