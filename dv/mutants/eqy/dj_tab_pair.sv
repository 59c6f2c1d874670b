// The table request handshake is checked with its only consumer, because the mutated ready
// differs at the code table port whenever no request is pending.
module dj_tab_pair
  import dj_pkg::*;
#(
    parameter dj_cfg_t CFG = DJ_CFG_SHIP,
    localparam int unsigned CODES = CFG.codes,
    localparam int unsigned PARTS = CFG.parts,
    localparam int unsigned MAX_MB = CFG.max_mb,
    localparam int unsigned SHIFT_W = dj_shift_w(CFG),
    localparam int unsigned GEN_W = CFG.max_nb * CFG.max_mb,
    localparam int unsigned DENSE_W = CFG.max_mb * CFG.lanes
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  dj_axil_req_t                                axil_req_i,
    output dj_axil_rsp_t                                axil_rsp_o,
    output logic                                        irq_o,
    output logic                                        sq_push_o,
    output dj_desc_t                                    sq_desc_o,
    input  logic                                        sq_full_i,
    input  logic         [QCOUNT_W-1:0]                 sq_count_i,
    input  dj_cpl_t                                     cq_head_i,
    input  logic         [QCOUNT_W-1:0]                 cq_count_i,
    output logic                                        cq_pop_o,
    output logic         [  ITER_W-1:0]                 iter_limit_o,
    input  logic         [   ERR_W-1:0]                 err_event_i,
    input  logic                                        idle_i,
    output logic                                        stats_clear_o,
    output logic         [AXIL_ADDR_W-1:0]              stats_addr_o,
    input  logic         [AXIL_DATA_W-1:0]              stats_rdata_i,
    output dj_code_t                                    code_o           [CODES][2],
    input  logic                                        acquire_i,
    input  logic         [  SLOT_W-1:0]                 acquire_code_i,
    input  logic                                        acquire_bank_i,
    input  logic                                        release_i,
    input  logic         [  SLOT_W-1:0]                 release_code_i,
    input  logic                                        release_bank_i,
    input  logic                                        enc_acquire_i,
    input  logic         [  SLOT_W-1:0]                 enc_acquire_code_i,
    input  logic                                        enc_acquire_bank_i,
    input  logic                                        enc_release_i,
    input  logic         [  SLOT_W-1:0]                 enc_release_code_i,
    input  logic                                        enc_release_bank_i,
    input  logic                                        enc_busy_i,
    output logic                                        enc_hold_o,
    input  logic                                        shift_rd_en_i,
    input  logic         [  SLOT_W-1:0]                 shift_rd_code_i,
    input  logic                                        shift_rd_bank_i,
    input  logic         [   COL_W-1:0]                 shift_rd_col_i,
    output logic         [   PARTS-1:0][MAX_MB-1:0][SHIFT_W-1:0] shift_rd_data_o,
    input  logic                                        gen_rd_en_i,
    input  logic         [  SLOT_W-1:0]                 gen_rd_code_i,
    input  logic                                        gen_rd_bank_i,
    input  logic         [     Z_W-1:0]                 gen_rd_row_i,
    output logic         [   GEN_W-1:0]                 gen_rd_data_o,
    input  logic                                        dense_rd_en_i,
    input  logic         [  SLOT_W-1:0]                 dense_rd_code_i,
    input  logic                                        dense_rd_bank_i,
    input  logic         [         2:0]                 dense_rd_row_i,
    output logic         [ DENSE_W-1:0]                 dense_rd_data_o
);

  logic              tab_req_valid;
  dj_tab_req_t       tab_req;
  logic              tab_req_ready;
  logic              tab_rsp_err;
  logic [CODES-1:0] tab_valid;
  logic [CODES-1:0] tab_active;
  logic [CODES-1:0] tab_busy;

  dj_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .axil_req_i     (axil_req_i),
      .axil_rsp_o     (axil_rsp_o),
      .irq_o          (irq_o),
      .sq_push_o      (sq_push_o),
      .sq_desc_o      (sq_desc_o),
      .sq_full_i      (sq_full_i),
      .sq_count_i     (sq_count_i),
      .cq_head_i      (cq_head_i),
      .cq_count_i     (cq_count_i),
      .cq_pop_o       (cq_pop_o),
      .iter_limit_o   (iter_limit_o),
      .tab_req_valid_o(tab_req_valid),
      .tab_req_o      (tab_req),
      .tab_req_ready_i(tab_req_ready),
      .tab_rsp_err_i  (tab_rsp_err),
      .tab_valid_i    (tab_valid),
      .tab_active_i   (tab_active),
      .tab_busy_i     (tab_busy),
      .err_event_i    (err_event_i),
      .idle_i         (idle_i),
      .stats_clear_o  (stats_clear_o),
      .stats_addr_o   (stats_addr_o),
      .stats_rdata_i  (stats_rdata_i)
  );

  dj_codetab #(
      .CFG(CFG)
  ) u_codetab (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tab_req_valid_i   (tab_req_valid),
      .tab_req_i         (tab_req),
      .tab_req_ready_o   (tab_req_ready),
      .tab_rsp_err_o     (tab_rsp_err),
      .code_o            (code_o),
      .valid_o           (tab_valid),
      .active_o          (tab_active),
      .busy_o            (tab_busy),
      .acquire_i         (acquire_i),
      .acquire_code_i    (acquire_code_i),
      .acquire_bank_i    (acquire_bank_i),
      .release_i         (release_i),
      .release_code_i    (release_code_i),
      .release_bank_i    (release_bank_i),
      .enc_acquire_i     (enc_acquire_i),
      .enc_acquire_code_i(enc_acquire_code_i),
      .enc_acquire_bank_i(enc_acquire_bank_i),
      .enc_release_i     (enc_release_i),
      .enc_release_code_i(enc_release_code_i),
      .enc_release_bank_i(enc_release_bank_i),
      .enc_busy_i        (enc_busy_i),
      .enc_hold_o        (enc_hold_o),
      .shift_rd_en_i     (shift_rd_en_i),
      .shift_rd_code_i   (shift_rd_code_i),
      .shift_rd_bank_i   (shift_rd_bank_i),
      .shift_rd_col_i    (shift_rd_col_i),
      .shift_rd_data_o   (shift_rd_data_o),
      .gen_rd_en_i       (gen_rd_en_i),
      .gen_rd_code_i     (gen_rd_code_i),
      .gen_rd_bank_i     (gen_rd_bank_i),
      .gen_rd_row_i      (gen_rd_row_i),
      .gen_rd_data_o     (gen_rd_data_o),
      .dense_rd_en_i     (dense_rd_en_i),
      .dense_rd_code_i   (dense_rd_code_i),
      .dense_rd_bank_i   (dense_rd_bank_i),
      .dense_rd_row_i    (dense_rd_row_i),
      .dense_rd_data_o   (dense_rd_data_o)
  );

endmodule
