bind dj_fifo dj_fv_fifo #(
    .DATA_W ($bits(data_t)),
    .DEPTH  (DEPTH),
    .PTR_W  (PTR_W),
    .COUNT_W(COUNT_W)
) u_fv_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(push_valid_i),
    .push_ready_o(push_ready_o),
    .push_data_i (push_data_i),
    .pop_valid_o (pop_valid_o),
    .pop_ready_i (pop_ready_i),
    .pop_data_o  (pop_data_o),
    .count_o     (count_o),
    .entries_q   (entries_q),
    .wr_ptr_q    (wr_ptr_q),
    .rd_ptr_q    (rd_ptr_q)
);

bind dj_jobq dj_fv_jobq #(
    .CODES   (CFG.codes),
    .SQ_DEPTH(CFG.sq_depth),
    .CQ_DEPTH(CFG.cq_depth)
) u_fv_jobq (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .push_i        (push_i),
    .desc_i        (desc_i),
    .full_o        (full_o),
    .sq_count_o    (sq_count_o),
    .iter_limit_i  (iter_limit_i),
    .code_i        (code_i),
    .tab_valid_i   (tab_valid_i),
    .tab_active_i  (tab_active_i),
    .acquire_o     (acquire_o),
    .acquire_code_o(acquire_code_o),
    .acquire_bank_o(acquire_bank_o),
    .reject_o      (reject_o),
    .job_valid_o   (job_valid_o),
    .job_o         (job_o),
    .job_ready_i   (job_ready_i),
    .cq_push_i     (cq_push_i),
    .cq_entry_i    (cq_entry_i),
    .cq_full_o     (cq_full_o),
    .cq_head_o     (cq_head_o),
    .cq_count_o    (cq_count_o),
    .cq_pop_i      (cq_pop_i)
);

bind dj_out dj_fv_out #(
    .BUFS(CFG.hd_bufs)
) u_fv_out (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .adm_valid_i   (adm_valid_i),
    .adm_i         (adm_i),
    .adm_ready_o   (adm_ready_o),
    .done_valid_i  (done_valid_i),
    .done_i        (done_i),
    .out_valid     (m_out_o.tvalid),
    .out_last      (m_out_o.tlast),
    .out_user      (m_out_o.tuser),
    .m_out_ready_i (m_out_ready_i),
    .hd_free_o     (hd_free_o),
    .hd_free_buf_o (hd_free_buf_o),
    .cq_push_o     (cq_push_o),
    .cq_entry_o    (cq_entry_o),
    .release_o     (release_o),
    .release_code_o(release_code_o),
    .release_bank_o(release_bank_o),
    .done_q        (done_q),
    .capture_held  (adm_held_q),
    .capture_entry (adm_q),
    .list_count    (list_count),
    .list_entries  (u_list.entries_q),
    .list_rd       (u_list.rd_ptr_q)
);

bind dj_sched dj_fv_sched #(
    .HD_BUFS (CFG.hd_bufs),
    .LLR_BUFS(CFG.llr_bufs),
    .PARTS   (CFG.parts),
    .MAX_NB  (CFG.max_nb),
    .CODES   (CFG.codes)
) u_fv_sched (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .frame_valid_i (frame_valid_i),
    .frame_i       (frame_i),
    .adm_valid_o   (adm_valid_o),
    .adm_o         (adm_o),
    .adm_ready_i   (adm_ready_i),
    .llr_free_o    (llr_free_o),
    .llr_free_buf_o(llr_free_buf_o),
    .hd_free_i     (hd_free_i),
    .hd_free_buf_i (hd_free_buf_i),
    .done_valid_o  (done_valid_o),
    .done_o        (done_o),
    .admit         (admit),
    .admit_slot    (admit_slot),
    .result_hit    (result_hit),
    .stop          (stop),
    .ready         (ready_now),
    .issue         (issue_o),
    .last_col      ({slot_q[1].last_col, slot_q[0].last_col}),
    .active        (~slot_free),
    .hd_buf        ({slot_q[1].hd_buf, slot_q[0].hd_buf}),
    .llr_buf       ({slot_q[1].llr_buf, slot_q[0].llr_buf}),
    .hd_busy       (hd_busy_q),
    .hd_next_valid (hd_next_valid_q),
    .hd_next       (hd_next_q),
    .last_slot     (last_slot_q),
    .code_i        (code_i),
    .approx        ({slot_q[1].approx, slot_q[0].approx}),
    .offset        ({slot_q[1].d, slot_q[0].d})
);

bind dj_llrin dj_fv_llrin #(
    .BUFS(CFG.llr_bufs)
) u_fv_llrin (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .job_valid_i   (job_valid_i),
    .job_i         (job_i),
    .job_ready_o   (job_ready_o),
    .frame_valid_o (frame_valid_o),
    .frame_o       (frame_o),
    .frame_ready_i (frame_ready_i),
    .llr_free_i    (llr_free_i),
    .llr_free_buf_i(llr_free_buf_i),
    .buf_pick      (buf_pick),
    .stage_a       (stage_a_q),
    .stage_b       (stage_b_q),
    .a_job         (a_job_q),
    .b_job         (b_job_q),
    .buf_state     ({<<2{buf_state_q}}),
    .ctx_valid     (ctx_valid_q),
    .ctx_job       (ctx_job_q),
    .ctx_buf       (ctx_buf_q),
    .record_count  (record_count),
    .records       (u_records.entries_q),
    .record_rd     (u_records.rd_ptr_q)
);

`ifndef FORMAL
// The decoder's binding reaches dj_codetab a cycle after the push, which is safe only while no
// table request comes in the push cycle or the one after it.
module dj_fv_bind_top #(
    parameter int unsigned CODES  = 8,
    parameter int unsigned SLOT_W = 3
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     sq_push,
    input logic                     tab_req_valid,
    input logic                     acquire,
    input logic [       SLOT_W-1:0] acquire_code,
    input logic                     acquire_bank,
    input logic [        CODES-1:0] tab_valid,
    input logic [        CODES-1:0] tab_active
);

  no_table_request_near_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sq_push |-> !tab_req_valid ##1 !tab_req_valid);

  binding_on_active_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acquire |-> tab_valid[acquire_code] && tab_active[acquire_code] == acquire_bank);

endmodule

bind dj_ldpc dj_fv_bind_top #(
    .CODES (CODES),
    .SLOT_W(SLOT_W)
) u_fv_bind_top (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .sq_push      (sq_push),
    .tab_req_valid(tab_req_valid),
    .acquire      (acquire),
    .acquire_code (acquire_code),
    .acquire_bank (acquire_bank),
    .tab_valid    (tab_valid),
    .tab_active   (tab_active)
);

`include "dv/formal/dj_fv_tabwait_ports.svh"

bind dj_ldpc `DJ_FV_TABWAIT(rst_n);
`endif
