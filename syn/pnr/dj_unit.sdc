set clk_period 10.417
set clk_port [get_ports clk_i]

if {[info exists ::env(DESIGN_NAME)]} {
  set unit $::env(DESIGN_NAME)
} else {
  set unit [get_name [current_design]]
}

# The top-level tree is balanced so that the flops of every unit see one insertion delay.
# Every port budget therefore counts from a virtual clock that reaches the port when this
# unit's own tree reaches its flops. Each figure is the largest latency to a flop or macro
# clock pin at the slow and at the fast corner of the routed tree of the unit's previous
# finished run (flow report 6_routed_latency.rpt), or the estimate of the clock tree step
# where the unit has no such run. The final report times every run again against its own
# routed tree, and that timing decides the run.
set latencies {
  dj_regs    {0.590 0.261}
  dj_codetab {0.780 0.389}
  dj_codetab_ram {2.087 1.130}
  dj_jobq    {0.656 0.297}
  dj_stats   {0.582 0.275}
  dj_out     {2.001 0.923}
  dj_synd    {0.827 0.381}
  dj_sched   {0.408 0.187}
  dj_part:DJ_CFG_L4   {1.227 0.556}
  dj_mexch:DJ_CFG_L8  {1.020 0.456}
  dj_enc:DJ_CFG_L8    {1.557 0.688}
  dj_llrin:DJ_CFG_L16 {1.765 0.950}
}
# a reduced build has a tree of its own, so its figure is keyed by unit and CFG
set key $unit
if {[info exists ::env(PNR_CFG)] && $::env(PNR_CFG) ne ""} {
  set key $unit:$::env(PNR_CFG)
}
if {![dict exists $latencies $key]} {
  error "no clock latency for $key"
}
lassign [dict get $latencies $key] latency_slow latency_fast
# figure of the routed tree, set by the final report
if {[info exists ::latency_override]} {
  lassign $::latency_override latency_slow latency_fast
}

create_clock -name clk -period $clk_period $clk_port
create_clock -name clk_io -period $clk_period
set_clock_uncertainty -setup 0.25 [get_clocks {clk clk_io}]
set_clock_uncertainty -hold 0.05 [get_clocks {clk clk_io}]

# The latency is given as source latency, because the flow drops the network latency of
# a virtual clock after clock tree synthesis. One source latency holds at both corners, so
# the slow figure is set and every minimum delay is moved by the fast corner's difference.
set_clock_latency -source $latency_slow [get_clocks clk_io]
set fast_shift [expr {$latency_slow - $latency_fast}]

# A net between units is cut at both ends. Its deadline is the time after the clock edge
# by which the sender drives its port. The sender sees the rest of the period as output
# delay and every receiver sees the deadline plus the top-level wire as input delay, so
# the two units and the wire share one period.
set wire 1.0

# deadline classes, from the logic each sender has after its flops in synthesis
set flop 1.5
set logic 3.0
set late 4.5
# a flop beside a macro field, whose place is set by the macros rather than by its port
set field 2.5

# hold is split at the clock edge itself, so a sender pads no early flop past its deadline
set hold_edge 0.0

# Each entry gives the deadline, the sending ports and the receiving ports as unit and
# port pairs. A port in several entries takes the earliest deadline as sender and the
# latest as receiver. A number instead of a class is a path that passes through the
# sender from one of its inputs, so it is that input's arrival plus its logic there.
set nets [subst {
  $flop  {dj_regs sq_desc_o dj_regs iter_limit_o}  {dj_jobq desc_i dj_jobq iter_limit_i}
  $logic {dj_jobq full_o}  {dj_regs sq_full_i}
  4.9    {dj_regs sq_push_o}  {dj_jobq push_i}
  $flop  {dj_jobq sq_count_o dj_jobq cq_count_o}  {dj_regs sq_count_i dj_regs cq_count_i dj_regs idle_i}
  $logic {dj_jobq cq_head_o}  {dj_regs cq_head_i}
  4.0    {dj_regs cq_pop_o}  {dj_jobq cq_pop_i}
  $flop  {dj_jobq acquire_o dj_jobq acquire_code_o dj_jobq acquire_bank_o dj_jobq reject_o}
         {dj_codetab acquire_i dj_codetab acquire_code_i dj_codetab acquire_bank_i dj_regs err_event_i}
  $logic {dj_jobq job_valid_o dj_jobq job_o}  {dj_llrin job_valid_i dj_llrin job_i}
  $logic {dj_jobq cq_full_o}  {dj_out cq_full_i}

  $logic {dj_regs tab_req_valid_o dj_regs tab_req_o}  {dj_codetab tab_req_valid_i dj_codetab tab_req_i}
  $flop  {dj_codetab tab_req_ready_o dj_codetab tab_rsp_err_o}  {dj_regs tab_req_ready_i dj_regs tab_rsp_err_i}
  $flop  {dj_codetab enc_hold_o}  {dj_enc hold_i}
  $flop  {dj_codetab valid_o dj_codetab active_o}
         {dj_regs tab_valid_i dj_regs tab_active_i dj_jobq tab_valid_i dj_jobq tab_active_i dj_enc valid_i dj_enc active_i}
  $logic {dj_codetab busy_o}  {dj_regs tab_busy_i}
  $flop  {dj_codetab code_o}  {dj_jobq code_i dj_llrin code_i dj_sched code_i dj_out code_i dj_enc code_i}
  $flop  {dj_codetab ram_wr_valid_o dj_codetab ram_wr_code_o dj_codetab ram_wr_bank_o dj_codetab ram_wr_region_o
          dj_codetab ram_wr_index_o dj_codetab ram_wr_data_o}
         {dj_codetab_ram wr_valid_i dj_codetab_ram wr_code_i dj_codetab_ram wr_bank_i dj_codetab_ram wr_region_i
          dj_codetab_ram wr_index_i dj_codetab_ram wr_data_i}
  $flop  {dj_codetab_ram shift_rd_data_o}  {dj_part shift_i}
  $field {dj_codetab_ram gen_rd_data_o dj_codetab_ram dense_rd_data_o}  {dj_enc gen_rd_data_i dj_enc dense_rd_data_i}

  $logic {dj_regs stats_clear_o}  {dj_stats clear_i}
  $flop  {dj_regs stats_addr_o dj_regs stats_rd_o}  {dj_stats rd_addr_i dj_stats rd_en_i}
  $flop  {dj_stats rd_data_o}  {dj_regs stats_rdata_i}

  $flop  {dj_llrin len_err_o dj_llrin stray_err_o}  {dj_regs err_event_i}
  $logic {dj_llrin idle_o dj_out idle_o}  {dj_regs idle_i}
  5.0    {dj_llrin job_ready_o}  {dj_jobq job_ready_i}
  $logic {dj_llrin frame_valid_o dj_llrin frame_o}  {dj_sched frame_valid_i dj_sched frame_i}
  $field {dj_llrin llr_rd_data_o}  {dj_part llr_i}

  $flop  {dj_sched issue_o}
         {dj_codetab_ram shift_rd_en_i dj_codetab_ram shift_rd_code_i dj_codetab_ram shift_rd_bank_i
          dj_codetab_ram shift_rd_col_i
          dj_llrin llr_rd_en_i dj_llrin llr_rd_buf_i dj_llrin llr_rd_col_i dj_part issue_i}
  $flop  {dj_sched part_en_o}  {dj_part en_i dj_llrin llr_rd_en_i}
  $flop  {dj_sched short_lanes_o}  {dj_part short_lanes_i}
  $flop  {dj_sched llr_free_o dj_sched llr_free_buf_o}  {dj_llrin llr_free_i dj_llrin llr_free_buf_i}
  $flop  {dj_sched done_valid_o dj_sched done_o}  {dj_out done_valid_i dj_out done_i}
  5.0    {dj_sched adm_valid_o dj_sched adm_o}  {dj_out adm_valid_i dj_out adm_i}
  5.5    {dj_sched frame_ready_o}  {dj_llrin frame_ready_i}
  5.0    {dj_sched idle_o}  {dj_regs idle_i}

  $flop  {dj_part hd_we_o dj_part hd_buf_o dj_part hd_col_o dj_part hd_data_o}
         {dj_out hd_we_i dj_out hd_buf_i dj_out hd_col_i dj_out hd_data_i}
  $flop  {dj_part flip_slot_o dj_part flip_last_o}  {dj_synd flip_slot_i dj_synd flip_last_i}
  $logic {dj_part flip_valid_o}  {dj_synd flip_valid_i}
  $late  {dj_part flip_o}  {dj_synd flip_i}
  $flop  {dj_part x_valid_o}  {dj_mexch x_valid_i dj_synd x_valid_i}
  $flop  {dj_part x_slot_o}  {dj_synd x_slot_i}
  $flop  {dj_part x_full_o}  {dj_mexch x_full_i}
  $logic {dj_part sign_o dj_part parity_o}  {dj_synd sign_i dj_synd parity_i}
  $logic {dj_part min1_o dj_part min2_o}  {dj_mexch min1_i dj_mexch min2_i}
  $flop  {dj_mexch min1_o dj_mexch min2_o dj_mexch owner_o}
         {dj_part merge_min1_i dj_part merge_min2_i dj_part merge_owner_i}
  6.5    {dj_synd sign_o}  {dj_part sign_i}
  $flop  {dj_synd result_valid_o dj_synd result_slot_o dj_synd result_ok_o dj_synd result_flips_o}
         {dj_sched synd_valid_i dj_sched synd_slot_i dj_sched synd_ok_i dj_sched synd_flips_i}

  $flop  {dj_out adm_ready_o}  {dj_sched adm_ready_i}
  $flop  {dj_out hd_free_o dj_out hd_free_buf_o}  {dj_sched hd_free_i dj_sched hd_free_buf_i}
  $flop  {dj_out cq_push_o dj_out cq_entry_o}  {dj_jobq cq_push_i dj_jobq cq_entry_i}
  $flop  {dj_out stat_valid_o dj_out stat_o}  {dj_stats stat_valid_i dj_stats stat_i}
  $flop  {dj_out release_o dj_out release_code_o dj_out release_bank_o}
         {dj_codetab release_i dj_codetab release_code_i dj_codetab release_bank_i}

  $flop  {dj_enc acquire_o dj_enc acquire_code_o dj_enc acquire_bank_o}
         {dj_codetab enc_acquire_i dj_codetab enc_acquire_code_i dj_codetab enc_acquire_bank_i}
  $flop  {dj_enc release_o dj_enc release_code_o dj_enc release_bank_o}
         {dj_codetab enc_release_i dj_codetab enc_release_code_i dj_codetab enc_release_bank_i}
  $logic {dj_enc busy_o}  {dj_codetab enc_busy_i dj_codetab_ram enc_busy_i}
  $flop  {dj_enc gen_rd_en_o dj_enc gen_rd_code_o dj_enc gen_rd_bank_o dj_enc gen_rd_row_o}
         {dj_codetab_ram gen_rd_en_i dj_codetab_ram gen_rd_code_i dj_codetab_ram gen_rd_bank_i
          dj_codetab_ram gen_rd_row_i}
  $flop  {dj_enc dense_rd_en_o dj_enc dense_rd_code_o dj_enc dense_rd_bank_o dj_enc dense_rd_row_o}
         {dj_codetab_ram dense_rd_en_i dj_codetab_ram dense_rd_code_i dj_codetab_ram dense_rd_bank_i
          dj_codetab_ram dense_rd_row_i}
  $flop  {dj_enc stray_err_o dj_enc code_err_o dj_enc len_err_o}  {dj_regs err_event_i}
}]

# block ports keep the block budget, because each sits beside the unit that owns it
set block_inputs {
  axil_req_i 4.0
  s_llr_i 2.5
  s_enc_i 2.5
  m_out_ready_i 5.0
  m_enc_ready_i 5.0
}
set block_outputs {
  axil_rsp_o 4.0
  s_llr_ready_o 4.0
  s_enc_ready_o 4.0
  m_out_o 2.5
  m_enc_o 2.5
  irq_o 2.5
}
set block_input_min 0.3
set block_output_min 0.0

# The test enable and the synchronized reset reach every unit from the top level. The
# test enable is timed as a block input that crosses the wire. The reset leaves the
# synchronizer flop into a top-level tree, which is given 1.0 ns beside the wire.
set broadcast_inputs [subst {
  test_en_i [expr {2.5 + $wire}] $block_input_min
  rst_ni [expr {$flop + $wire + 1.0}] $hold_edge
}]

proc unit_ports {name} {
  return [get_ports -quiet -regexp "${name}(\\\[.*\\\])?"]
}

# budgets of this unit
set input_max [dict create]
set output_max [dict create]
foreach {deadline senders receivers} $nets {
  foreach {owner port} $senders {
    if {$owner eq $unit && (![dict exists $output_max $port] || $deadline < [dict get $output_max $port])} {
      dict set output_max $port $deadline
    }
  }
  foreach {owner port} $receivers {
    if {$owner eq $unit && (![dict exists $input_max $port] || $deadline > [dict get $input_max $port])} {
      dict set input_max $port $deadline
    }
  }
}

set budgeted {}
proc budget_input {ports max_delay min_delay} {
  global fast_shift
  set_input_delay -clock clk_io -max $max_delay $ports
  set_input_delay -clock clk_io -min [expr {$min_delay - $fast_shift}] $ports
}
proc budget_output {ports max_delay min_delay} {
  global fast_shift
  set_output_delay -clock clk_io -max $max_delay $ports
  set_output_delay -clock clk_io -min [expr {$min_delay + $fast_shift}] $ports
}

dict for {port deadline} $input_max {
  budget_input [unit_ports $port] [expr {$deadline + $wire}] $hold_edge
  lappend budgeted $port
}
dict for {port deadline} $output_max {
  budget_output [unit_ports $port] [expr {$clk_period - $deadline}] [expr {-$hold_edge}]
  lappend budgeted $port
}
foreach {port delay} $block_inputs {
  set ports [unit_ports $port]
  if {[llength $ports] == 0} continue
  budget_input $ports $delay $block_input_min
  lappend budgeted $port
}
foreach {port delay min_delay} $broadcast_inputs {
  set ports [unit_ports $port]
  if {[llength $ports] == 0} continue
  budget_input $ports $delay $min_delay
  lappend budgeted $port
}
foreach {port delay} $block_outputs {
  set ports [unit_ports $port]
  if {[llength $ports] == 0} continue
  budget_output $ports $delay $block_output_min
  lappend budgeted $port
}

# every port but the clock needs a budget
set missing {}
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_full_name $port]
  regsub {\[.*$} $name {} name
  if {$name ne "clk_i" && [lsearch -exact $budgeted $name] < 0 && [lsearch -exact $missing $name] < 0} {
    lappend missing $name
  }
}
if {[llength $missing] > 0} {
  error "no port budget for $unit: $missing"
}

set data_inputs [delete_from_list [all_inputs] $clk_port]
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.02 [all_outputs]

# A write completes without tab_req_ready_i unless it targets TAB_DATA, and only writes
# to other registers raise these strobes, so the ready never reaches them.
set strobes [get_ports -quiet {sq_push_o cq_pop_o stats_clear_o}]
if {[llength $strobes] > 0} {
  set_false_path -from [get_ports tab_req_ready_i] -to $strobes
}

# The reset reaches thousands of flops by one unbuffered net until placement repair builds
# its tree, so the port and every asynchronous reset pin are left untimed until then. The
# flow drops both exceptions before clock tree synthesis, so the repair of that step and
# every later one time recovery and removal.
set reset_port [get_ports -quiet rst_ni]
if {[llength $reset_port] > 0} {
  set_false_path -from $reset_port
  foreach reset_pin {*/RESET_B */SET_B} {
    set pins [get_pins -quiet -hierarchical $reset_pin]
    if {[llength $pins] > 0} {
      set_false_path -to $pins
    }
  }
}
