module dj_ldpc
  import dj_pkg::*;
#(
    parameter dj_cfg_t CFG = DJ_CFG_SHIP,
    parameter type axil_req_t = dj_axil_req_t,
    parameter type axil_rsp_t = dj_axil_rsp_t,
    parameter type llr_axis_t = dj_llr_axis_t,
    parameter type out_axis_t = dj_out_axis_t,
    parameter type enc_in_axis_t = dj_enc_in_axis_t,
    parameter type enc_out_axis_t = dj_enc_out_axis_t
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          test_en_i,
    input  axil_req_t     axil_req_i,
    output axil_rsp_t     axil_rsp_o,
    output logic          irq_o,
    input  llr_axis_t     s_llr_i,
    output logic          s_llr_ready_o,
    output out_axis_t     m_out_o,
    input  logic          m_out_ready_i,
    input  enc_in_axis_t  s_enc_i,
    output logic          s_enc_ready_o,
    output enc_out_axis_t m_enc_o,
    input  logic          m_enc_ready_i
);

  localparam int unsigned PARTS = CFG.parts;
  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned CODES = CFG.codes;
  localparam int unsigned ROWS = dj_rows(CFG);
  localparam int unsigned SHIFT_W = dj_shift_w(CFG);
  localparam int unsigned LLR_WORD_W = CFG.lanes * CFG.msg_w;

  logic rst_n;

  // reset
  dj_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // registers to queues and table
  logic                        sq_push;
  dj_desc_t                    sq_desc;
  logic                        sq_full;
  logic     [  QCOUNT_W-1:0]   sq_count;
  dj_cpl_t                     cq_head;
  logic     [  QCOUNT_W-1:0]   cq_count;
  logic                        cq_pop;
  logic     [    ITER_W-1:0]   iter_limit;
  logic                        tab_req_valid;
  dj_tab_req_t                 tab_req;
  logic                        tab_req_ready;
  logic                        tab_rsp_err;
  logic     [     CODES-1:0]   tab_valid;
  logic     [     CODES-1:0]   tab_active;
  logic     [     CODES-1:0]   tab_busy;
  dj_code_t                    code         [CODES][2];
  logic                        tab_wr_valid;
  logic     [    SLOT_W-1:0]   tab_wr_code;
  logic                        tab_wr_bank;
  dj_tab_region_e              tab_wr_region;
  logic     [TAB_INDEX_W-1:0]  tab_wr_index;
  logic     [          31:0]   tab_wr_data;
  logic     [     ERR_W-1:0]   err_event;
  logic                        stats_clear;
  logic                        stats_rd;
  logic     [AXIL_ADDR_W-1:0]  stats_addr;
  logic     [AXIL_DATA_W-1:0]  stats_rdata;
  logic                        idle;

  // job binding and bank references
  logic                        acquire;
  logic     [    SLOT_W-1:0]   acquire_code;
  logic                        acquire_bank;
  logic                        release_job;
  logic     [    SLOT_W-1:0]   release_code;
  logic                        release_bank;
  logic                        reject_err;

  // jobs and frames
  logic                        job_valid;
  dj_job_t                     job;
  logic                        job_ready;
  logic                        frame_valid;
  dj_frame_t                   frame;
  logic                        frame_ready;
  logic                        llr_free;
  logic     [ LLR_BUF_W-1:0]   llr_free_buf;
  logic                        llr_len_err;
  logic                        llr_stray_err;
  logic                        llrin_idle;
  logic                        adm_valid;
  dj_adm_t                     adm;
  logic                        adm_ready;
  logic                        hd_free;
  logic     [  HD_BUF_W-1:0]   hd_free_buf;
  logic                        done_valid;
  dj_done_t                    done;
  logic                        sched_idle;
  logic                        cq_push;
  dj_cpl_t                     cq_entry;
  logic                        cq_full;
  logic                        stat_valid;
  dj_cpl_t                     stat;
  logic                        out_idle;

  // decode pipeline
  dj_issue_t                   issue;
  logic     [     PARTS-1:0]   part_en;
  logic     [     PARTS-1:0][Z_W-1:0] short_lanes;
  logic     [     PARTS-1:0][CFG.max_mb-1:0][SHIFT_W-1:0] shift_rd_data;
  logic     [     PARTS-1:0]   llr_rd_en;
  logic     [     PARTS-1:0][LLR_WORD_W-1:0] llr_rd_data;
  logic     [     PARTS-1:0]   hd_we;
  logic     [     PARTS-1:0][HD_BUF_W-1:0] hd_buf;
  logic     [     PARTS-1:0][COL_W-1:0] hd_col;
  logic     [     PARTS-1:0][LANES-1:0] hd_data;
  logic     [     PARTS-1:0]   flip_valid;
  logic     [     PARTS-1:0]   flip_slot;
  logic     [     PARTS-1:0]   flip_last;
  logic     [     PARTS-1:0][LANES-1:0] flip;
  logic     [     PARTS-1:0]   x_valid;
  logic     [     PARTS-1:0]   x_slot;
  logic     [     PARTS-1:0][ROWS-1:0] x_sign;
  logic     [     PARTS-1:0][ROWS-1:0] x_parity;
  logic     [     PARTS-1:0]   x_full;
  logic     [     PARTS-1:0][ROWS-1:0][dj_mag_w(CFG)-1:0] x_min1;
  logic     [     PARTS-1:0][ROWS-1:0][dj_mag_w(CFG)-1:0] x_min2;
  logic     [      ROWS-1:0][dj_mag_w(CFG)-1:0] merge_min1;
  logic     [      ROWS-1:0][dj_mag_w(CFG)-1:0] merge_min2;
  logic     [     PARTS-1:0][ROWS-1:0] merge_owner;
  logic     [      ROWS-1:0]   sign_total;
  logic                        synd_valid;
  logic                        synd_slot;
  logic                        synd_ok;
  logic     [    FLIP_W-1:0]   synd_flips;

  // encoder
  logic                        enc_busy;
  logic                        enc_hold;
  logic                        enc_acquire;
  logic     [    SLOT_W-1:0]   enc_acquire_code;
  logic                        enc_acquire_bank;
  logic                        enc_release;
  logic     [    SLOT_W-1:0]   enc_release_code;
  logic                        enc_release_bank;
  logic                        gen_rd_en;
  logic     [    SLOT_W-1:0]   gen_rd_code;
  logic                        gen_rd_bank;
  logic     [       Z_W-1:0]   gen_rd_row;
  logic     [CFG.max_nb*CFG.max_mb-1:0] gen_rd_data;
  logic                        dense_rd_en;
  logic     [    SLOT_W-1:0]   dense_rd_code;
  logic                        dense_rd_bank;
  logic     [           2:0]   dense_rd_row;
  logic     [ROWS-1:0]         dense_rd_data;
  logic                        enc_stray_err;
  logic                        enc_code_err;
  logic                        enc_len_err;

  // error events from the units
  always_comb begin
    err_event                = '0;
    err_event[ERR_REJECT]    = reject_err;
    err_event[ERR_LLR_LEN]   = llr_len_err;
    err_event[ERR_LLR_STRAY] = llr_stray_err;
    err_event[ERR_ENC_LEN]   = enc_len_err;
    err_event[ERR_ENC_CODE]  = enc_code_err;
    err_event[ERR_ENC_STRAY] = enc_stray_err;
  end

  assign idle = llrin_idle && sched_idle && out_idle && (sq_count == '0);

  // control plane
  dj_regs #(
      .CFG       (CFG),
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t)
  ) u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .axil_req_i     (axil_req_i),
      .axil_rsp_o     (axil_rsp_o),
      .irq_o          (irq_o),
      .sq_push_o      (sq_push),
      .sq_desc_o      (sq_desc),
      .sq_full_i      (sq_full),
      .sq_count_i     (sq_count),
      .cq_head_i      (cq_head),
      .cq_count_i     (cq_count),
      .cq_pop_o       (cq_pop),
      .iter_limit_o   (iter_limit),
      .tab_req_valid_o(tab_req_valid),
      .tab_req_o      (tab_req),
      .tab_req_ready_i(tab_req_ready),
      .tab_rsp_err_i  (tab_rsp_err),
      .tab_valid_i    (tab_valid),
      .tab_active_i   (tab_active),
      .tab_busy_i     (tab_busy),
      .err_event_i    (err_event),
      .idle_i         (idle),
      .stats_clear_o  (stats_clear),
      .stats_rd_o     (stats_rd),
      .stats_addr_o   (stats_addr),
      .stats_rdata_i  (stats_rdata)
  );

  dj_jobq #(
      .CFG(CFG)
  ) u_jobq (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .push_i        (sq_push),
      .desc_i        (sq_desc),
      .full_o        (sq_full),
      .sq_count_o    (sq_count),
      .iter_limit_i  (iter_limit),
      .code_i        (code),
      .tab_valid_i   (tab_valid),
      .tab_active_i  (tab_active),
      .acquire_o     (acquire),
      .acquire_code_o(acquire_code),
      .acquire_bank_o(acquire_bank),
      .reject_o      (reject_err),
      .job_valid_o   (job_valid),
      .job_o         (job),
      .job_ready_i   (job_ready),
      .cq_push_i     (cq_push),
      .cq_entry_i    (cq_entry),
      .cq_full_o     (cq_full),
      .cq_head_o     (cq_head),
      .cq_count_o    (cq_count),
      .cq_pop_i      (cq_pop)
  );

  dj_codetab #(
      .CFG(CFG)
  ) u_codetab (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .tab_req_valid_i   (tab_req_valid),
      .tab_req_i         (tab_req),
      .tab_req_ready_o   (tab_req_ready),
      .tab_rsp_err_o     (tab_rsp_err),
      .code_o            (code),
      .valid_o           (tab_valid),
      .active_o          (tab_active),
      .busy_o            (tab_busy),
      .acquire_i         (acquire),
      .acquire_code_i    (acquire_code),
      .acquire_bank_i    (acquire_bank),
      .release_i         (release_job),
      .release_code_i    (release_code),
      .release_bank_i    (release_bank),
      .enc_acquire_i     (enc_acquire),
      .enc_acquire_code_i(enc_acquire_code),
      .enc_acquire_bank_i(enc_acquire_bank),
      .enc_release_i     (enc_release),
      .enc_release_code_i(enc_release_code),
      .enc_release_bank_i(enc_release_bank),
      .enc_busy_i        (enc_busy),
      .enc_hold_o        (enc_hold),
      .ram_wr_valid_o    (tab_wr_valid),
      .ram_wr_code_o     (tab_wr_code),
      .ram_wr_bank_o     (tab_wr_bank),
      .ram_wr_region_o   (tab_wr_region),
      .ram_wr_index_o    (tab_wr_index),
      .ram_wr_data_o     (tab_wr_data)
  );

  // code-table RAMs, a unit of their own beside the parameter registers
  dj_codetab_ram #(
      .CFG(CFG)
  ) u_codetab_ram (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .wr_valid_i     (tab_wr_valid),
      .wr_code_i      (tab_wr_code),
      .wr_bank_i      (tab_wr_bank),
      .wr_region_i    (tab_wr_region),
      .wr_index_i     (tab_wr_index),
      .wr_data_i      (tab_wr_data),
      .enc_busy_i     (enc_busy),
      .shift_rd_en_i  (issue.valid),
      .shift_rd_code_i(issue.code),
      .shift_rd_bank_i(issue.bank),
      .shift_rd_col_i (issue.col),
      .shift_rd_data_o(shift_rd_data),
      .gen_rd_en_i    (gen_rd_en),
      .gen_rd_code_i  (gen_rd_code),
      .gen_rd_bank_i  (gen_rd_bank),
      .gen_rd_row_i   (gen_rd_row),
      .gen_rd_data_o  (gen_rd_data),
      .dense_rd_en_i  (dense_rd_en),
      .dense_rd_code_i(dense_rd_code),
      .dense_rd_bank_i(dense_rd_bank),
      .dense_rd_row_i (dense_rd_row),
      .dense_rd_data_o(dense_rd_data)
  );

  dj_stats #(
      .CFG(CFG)
  ) u_stats (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .stat_valid_i(stat_valid),
      .stat_i      (stat),
      .clear_i     (stats_clear),
      .rd_en_i     (stats_rd),
      .rd_addr_i   (stats_addr),
      .rd_data_o   (stats_rdata)
  );

  // intake
  assign llr_rd_en = issue.valid ? part_en : '0;

  dj_llrin #(
      .CFG       (CFG),
      .llr_axis_t(llr_axis_t)
  ) u_llrin (
      .clk_i         (clk_i),
      .test_en_i     (test_en_i),
      .rst_ni        (rst_n),
      .s_llr_i       (s_llr_i),
      .s_llr_ready_o (s_llr_ready_o),
      .job_valid_i   (job_valid),
      .job_i         (job),
      .job_ready_o   (job_ready),
      .code_i        (code),
      .frame_valid_o (frame_valid),
      .frame_o       (frame),
      .frame_ready_i (frame_ready),
      .llr_free_i    (llr_free),
      .llr_free_buf_i(llr_free_buf),
      .llr_rd_en_i   (llr_rd_en),
      .llr_rd_buf_i  (issue.llr_buf),
      .llr_rd_col_i  (issue.col),
      .llr_rd_data_o (llr_rd_data),
      .len_err_o     (llr_len_err),
      .stray_err_o   (llr_stray_err),
      .idle_o        (llrin_idle)
  );

  // scheduler
  dj_sched #(
      .CFG(CFG)
  ) u_sched (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .frame_valid_i (frame_valid),
      .frame_i       (frame),
      .frame_ready_o (frame_ready),
      .code_i        (code),
      .llr_free_o    (llr_free),
      .llr_free_buf_o(llr_free_buf),
      .adm_valid_o   (adm_valid),
      .adm_o         (adm),
      .adm_ready_i   (adm_ready),
      .hd_free_i     (hd_free),
      .hd_free_buf_i (hd_free_buf),
      .issue_o       (issue),
      .part_en_o     (part_en),
      .short_lanes_o (short_lanes),
      .synd_valid_i  (synd_valid),
      .synd_slot_i   (synd_slot),
      .synd_ok_i     (synd_ok),
      .synd_flips_i  (synd_flips),
      .done_valid_o  (done_valid),
      .done_o        (done),
      .idle_o        (sched_idle)
  );

  // partitions
  for (genvar part = 0; part < PARTS; part++) begin : g_part
    dj_part #(
        .CFG (CFG),
        .PART(part)
    ) u_part (
        .clk_i        (clk_i),
        .test_en_i    (test_en_i),
        .rst_ni       (rst_n),
        .issue_i      (issue),
        .en_i         (part_en[part]),
        .short_lanes_i(short_lanes[part]),
        .shift_i      (shift_rd_data[part]),
        .llr_i        (llr_rd_data[part]),
        .hd_we_o      (hd_we[part]),
        .hd_buf_o     (hd_buf[part]),
        .hd_col_o     (hd_col[part]),
        .hd_data_o    (hd_data[part]),
        .flip_valid_o (flip_valid[part]),
        .flip_slot_o  (flip_slot[part]),
        .flip_last_o  (flip_last[part]),
        .flip_o       (flip[part]),
        .x_valid_o    (x_valid[part]),
        .x_slot_o     (x_slot[part]),
        .x_full_o     (x_full[part]),
        .sign_o       (x_sign[part]),
        .parity_o     (x_parity[part]),
        .min1_o       (x_min1[part]),
        .min2_o       (x_min2[part]),
        .sign_i       (sign_total),
        .merge_min1_i (merge_min1),
        .merge_min2_i (merge_min2),
        .merge_owner_i(merge_owner[part])
    );
  end

  dj_mexch #(
      .CFG(CFG)
  ) u_mexch (
      .clk_i    (clk_i),
      .test_en_i(test_en_i),
      .rst_ni   (rst_n),
      .x_valid_i(x_valid),
      .x_full_i (x_full),
      .min1_i   (x_min1),
      .min2_i   (x_min2),
      .min1_o   (merge_min1),
      .min2_o   (merge_min2),
      .owner_o  (merge_owner)
  );

  dj_synd #(
      .CFG(CFG)
  ) u_synd (
      .clk_i         (clk_i),
      .test_en_i     (test_en_i),
      .rst_ni        (rst_n),
      .flip_valid_i  (flip_valid),
      .flip_slot_i   (flip_slot),
      .flip_last_i   (flip_last),
      .flip_i        (flip),
      .x_valid_i     (x_valid),
      .x_slot_i      (x_slot),
      .sign_i        (x_sign),
      .parity_i      (x_parity),
      .sign_o        (sign_total),
      .result_valid_o(synd_valid),
      .result_slot_o (synd_slot),
      .result_ok_o   (synd_ok),
      .result_flips_o(synd_flips)
  );

  // encoder
  dj_enc #(
      .CFG           (CFG),
      .enc_in_axis_t (enc_in_axis_t),
      .enc_out_axis_t(enc_out_axis_t)
  ) u_enc (
      .clk_i          (clk_i),
      .test_en_i      (test_en_i),
      .rst_ni         (rst_n),
      .s_enc_i        (s_enc_i),
      .s_enc_ready_o  (s_enc_ready_o),
      .m_enc_o        (m_enc_o),
      .m_enc_ready_i  (m_enc_ready_i),
      .code_i         (code),
      .valid_i        (tab_valid),
      .active_i       (tab_active),
      .acquire_o      (enc_acquire),
      .acquire_code_o (enc_acquire_code),
      .acquire_bank_o (enc_acquire_bank),
      .release_o      (enc_release),
      .release_code_o (enc_release_code),
      .release_bank_o (enc_release_bank),
      .hold_i         (enc_hold),
      .busy_o         (enc_busy),
      .gen_rd_en_o    (gen_rd_en),
      .gen_rd_code_o  (gen_rd_code),
      .gen_rd_bank_o  (gen_rd_bank),
      .gen_rd_row_o   (gen_rd_row),
      .gen_rd_data_i  (gen_rd_data),
      .dense_rd_en_o  (dense_rd_en),
      .dense_rd_code_o(dense_rd_code),
      .dense_rd_bank_o(dense_rd_bank),
      .dense_rd_row_o (dense_rd_row),
      .dense_rd_data_i(dense_rd_data),
      .stray_err_o    (enc_stray_err),
      .code_err_o     (enc_code_err),
      .len_err_o      (enc_len_err)
  );

  // ordered output
  dj_out #(
      .CFG       (CFG),
      .out_axis_t(out_axis_t)
  ) u_out (
      .clk_i         (clk_i),
      .test_en_i     (test_en_i),
      .rst_ni        (rst_n),
      .adm_valid_i   (adm_valid),
      .adm_i         (adm),
      .adm_ready_o   (adm_ready),
      .done_valid_i  (done_valid),
      .done_i        (done),
      .hd_we_i       (hd_we),
      .hd_buf_i      (hd_buf),
      .hd_col_i      (hd_col),
      .hd_data_i     (hd_data),
      .code_i        (code),
      .m_out_o       (m_out_o),
      .m_out_ready_i (m_out_ready_i),
      .hd_free_o     (hd_free),
      .hd_free_buf_o (hd_free_buf),
      .cq_push_o     (cq_push),
      .cq_entry_o    (cq_entry),
      .cq_full_i     (cq_full),
      .release_o     (release_job),
      .release_code_o(release_code),
      .release_bank_o(release_bank),
      .stat_valid_o  (stat_valid),
      .stat_o        (stat),
      .idle_o        (out_idle)
  );

`ifndef SYNTHESIS
  no_ready_in_reset :
  assert property (@(posedge clk_i) !rst_n |-> !s_llr_ready_o && !m_out_o.tvalid
                   && !s_enc_ready_o && !m_enc_o.tvalid
                   && !axil_rsp_o.aw_ready && !axil_rsp_o.w_ready && !axil_rsp_o.ar_ready
                   && !axil_rsp_o.b_valid && !axil_rsp_o.r_valid);

  // the code-table RAMs store exactly the encoder RAM writes that dj_codetab answers
  logic tab_wr_enc_ram;

  assign tab_wr_enc_ram = tab_wr_valid && (tab_wr_region == TAB_GEN || tab_wr_region == TAB_DENSE);

  tab_ram_write_answered :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      tab_wr_enc_ram |=> tab_req_ready == !$past(enc_busy) && !tab_rsp_err);
`endif

endmodule
