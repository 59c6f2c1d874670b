`ifndef DJ_FV_TABWAIT_PORTS_SVH
`define DJ_FV_TABWAIT_PORTS_SVH

// The write-wait properties, connected in dj_ldpc or in a wrapper that names CFG, the AXI4-Lite
// ports and the units u_regs and u_enc as dj_ldpc does. The reset is the one the units run on.
`define DJ_FV_TABWAIT(reset) \
dj_fv_tabwait #( \
    .MIN_KB((2 * CFG.parts > CFG.max_mb + 1) ? 2 * CFG.parts - CFG.max_mb : 1) \
) u_fv_tabwait ( \
    .clk_i       (clk_i), \
    .rst_ni      (reset), \
    .aw_valid    (axil_req_i.aw_valid), \
    .aw_ready    (axil_rsp_o.aw_ready), \
    .aw_addr     (axil_req_i.aw.addr), \
    .w_valid     (axil_req_i.w_valid), \
    .w_ready     (axil_rsp_o.w_ready), \
    .b_valid     (axil_rsp_o.b_valid), \
    .aw_held     (u_regs.aw_held_q), \
    .w_held      (u_regs.w_held_q), \
    .held_addr   (u_regs.aw_addr_q), \
    .intake_state(u_enc.u_in.state_q), \
    .word_valid  (u_enc.word_valid), \
    .word        (u_enc.word), \
    .run         (u_enc.u_core.run_q), \
    .row         (u_enc.u_core.row_q), \
    .run_z       (u_enc.u_core.i_word_q.z), \
    .g_valid     (u_enc.u_core.g_valid_q), \
    .g_last      (u_enc.u_core.g_last_q), \
    .t_valid     (u_enc.u_core.t_valid_q), \
    .t_last      (u_enc.u_core.t_last_q), \
    .e_valid     (u_enc.u_core.e_valid_q), \
    .e_last      (u_enc.u_core.e_last_q), \
    .acc_full    (u_enc.u_core.acc_full_q), \
    .fix_busy    (u_enc.u_core.fix_busy_q), \
    .taken       (u_enc.u_core.taken_q), \
    .pending     (u_enc.u_core.pending_q), \
    .dense_pipe  ({u_enc.u_core.dense_read_q, u_enc.u_core.dense_table_q, \
                   u_enc.u_core.dense_valid_q}), \
    .par_valid   (u_enc.par_valid), \
    .par_ready   (u_enc.par_ready), \
    .par_free    (u_enc.par_free) \
)

`endif
