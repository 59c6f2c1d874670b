`include "dj_fv_tabwait_ports.svh"

module dj_fv_tabwait_top
  import dj_pkg::*;
#(
    localparam int unsigned PARTS  = 2,
    localparam int unsigned LANES  = 16,
`ifdef DJ_FV_ONE_COLUMN
    localparam int unsigned MAX_MB = 3,
`else
    localparam int unsigned MAX_MB = 2,
`endif
    localparam int unsigned MAX_NB = 8
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input dj_axil_req_t                      axil_req_i,
    input logic                              sq_full_i,
    input logic            [   QCOUNT_W-1:0] sq_count_i,
    input dj_cpl_t                           cq_head_i,
    input logic            [   QCOUNT_W-1:0] cq_count_i,
    input logic            [      ERR_W-1:0] err_event_i,
    input logic                              idle_i,
    input logic            [AXIL_DATA_W-1:0] stats_rdata_i,
    input dj_enc_in_axis_t                   s_enc_i,
    input logic                              m_enc_ready_i,
    input dj_code_t                          code           [8][2],
    input logic            [            7:0] tab_valid,
    input logic            [            7:0] tab_active
);

  // Codes of up to 16 rows reach both terms of the bound, the rows of the last codeword and the
  // dense rows of the one before it.
  localparam dj_cfg_t CFG = '{
      lanes: LANES,
      parts: PARTS,
      msg_w: 5,
      max_mb: MAX_MB,
      max_nb: MAX_NB,
      codes: 8,
      sq_depth: 32,
      cq_depth: 32,
      llr_bufs: 3,
      hd_bufs: 2,
      dense_rows: 8
  };

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  reset_first :
  assume property (@(posedge clk_i) !init_q || !rst_ni);

  // The encoder reads its slot table only at a start beat, so the table is an input that may
  // change in any cycle. Every bank passed commit validation. The code table's own copy is
  // left out, because its commit check is a free value.
  function automatic logic shape_ok(input dj_code_t shape);
    logic [NB_W-1:0] kb;
    logic            ok;
    kb = shape.nb - NB_W'(shape.mb);
    ok = shape.z >= Z_W'(2) && 32'(shape.z) <= LANES && 32'(shape.nb) >= 2 * PARTS
        && 32'(shape.nb) <= MAX_NB && shape.mb >= MB_W'(1) && 32'(shape.mb) <= MAX_MB
        && NB_W'(shape.mb) < shape.nb && 32'(shape.n_punct) < 32'(shape.z)
        && 32'(shape.n_short) < 32'(kb) * (32'(shape.z) - 32'(shape.n_punct))
        && 32'(shape.n_fix) <= NFIX_MAX;
    for (int unsigned position = 0; position < NFIX_MAX; position++) begin
      if (position < 32'(shape.n_fix)) begin
        ok = ok && shape.fpos[position].col < shape.mb && shape.fpos[position].lane < shape.z;
      end
    end
    return ok;
  endfunction

  logic banks_ok;

  always_comb begin
    banks_ok = 1'b1;
    for (int unsigned slot = 0; slot < 8; slot++) begin
      banks_ok = banks_ok && shape_ok(code[slot][0]) && shape_ok(code[slot][1]);
    end
  end

  banks_valid :
  assume property (@(posedge clk_i) banks_ok);

  // register file, code table and encoder as connected in dj_ldpc, without the decoder
  dj_axil_rsp_t                                axil_rsp_o;
  logic                                        tab_req_valid;
  dj_tab_req_t                                 tab_req;
  logic                                        tab_req_ready;
  logic                                        tab_rsp_err;
  logic         [                   7:0]       tab_valid_reg;
  logic         [                   7:0]       tab_active_reg;
  logic         [                   7:0]       tab_busy;
  logic                                        tab_wr_valid;
  logic         [            SLOT_W-1:0]       tab_wr_code;
  logic                                        tab_wr_bank;
  dj_tab_region_e                              tab_wr_region;
  logic         [       TAB_INDEX_W-1:0]       tab_wr_index;
  logic         [                  31:0]       tab_wr_data;
  logic                                        enc_busy;
  logic                                        enc_hold;
  logic                                        enc_acquire;
  logic         [            SLOT_W-1:0]       enc_acquire_code;
  logic                                        enc_acquire_bank;
  logic                                        enc_release;
  logic         [            SLOT_W-1:0]       enc_release_code;
  logic                                        enc_release_bank;
  logic                                        gen_rd_en;
  logic         [            SLOT_W-1:0]       gen_rd_code;
  logic                                        gen_rd_bank;
  logic         [               Z_W-1:0]       gen_rd_row;
  logic         [     MAX_NB*MAX_MB-1:0]       gen_rd_data;
  logic                                        dense_rd_en;
  logic         [            SLOT_W-1:0]       dense_rd_code;
  logic                                        dense_rd_bank;
  logic         [                   2:0]       dense_rd_row;
  logic         [      MAX_MB*LANES-1:0]       dense_rd_data;

  dj_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .axil_req_i     (axil_req_i),
      .axil_rsp_o     (axil_rsp_o),
      .irq_o          (),
      .sq_push_o      (),
      .sq_desc_o      (),
      .sq_full_i      (sq_full_i),
      .sq_count_i     (sq_count_i),
      .cq_head_i      (cq_head_i),
      .cq_count_i     (cq_count_i),
      .cq_pop_o       (),
      .iter_limit_o   (),
      .tab_req_valid_o(tab_req_valid),
      .tab_req_o      (tab_req),
      .tab_req_ready_i(tab_req_ready),
      .tab_rsp_err_i  (tab_rsp_err),
      .tab_valid_i    (tab_valid_reg),
      .tab_active_i   (tab_active_reg),
      .tab_busy_i     (tab_busy),
      .err_event_i    (err_event_i),
      .idle_i         (idle_i),
      .stats_clear_o  (),
      .stats_rd_o     (),
      .stats_addr_o   (),
      .stats_rdata_i  (stats_rdata_i)
  );

  // the decoder holds no bank, which only removes refused writes
  dj_codetab #(
      .CFG(CFG)
  ) u_codetab (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tab_req_valid_i   (tab_req_valid),
      .tab_req_i         (tab_req),
      .tab_req_ready_o   (tab_req_ready),
      .tab_rsp_err_o     (tab_rsp_err),
      .code_o            (),
      .valid_o           (tab_valid_reg),
      .active_o          (tab_active_reg),
      .busy_o            (tab_busy),
      .acquire_i         (1'b0),
      .acquire_code_i    ('0),
      .acquire_bank_i    (1'b0),
      .release_i         (1'b0),
      .release_code_i    ('0),
      .release_bank_i    (1'b0),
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

  // the decoder reads no shift row
  dj_codetab_ram #(
      .CFG(CFG)
  ) u_codetab_ram (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wr_valid_i     (tab_wr_valid),
      .wr_code_i      (tab_wr_code),
      .wr_bank_i      (tab_wr_bank),
      .wr_region_i    (tab_wr_region),
      .wr_index_i     (tab_wr_index),
      .wr_data_i      (tab_wr_data),
      .enc_busy_i     (enc_busy),
      .shift_rd_en_i  (1'b0),
      .shift_rd_code_i('0),
      .shift_rd_bank_i(1'b0),
      .shift_rd_col_i ('0),
      .shift_rd_data_o(),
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

  dj_enc #(
      .CFG(CFG)
  ) u_enc (
      .clk_i          (clk_i),
      .test_en_i      (1'b0),
      .rst_ni         (rst_ni),
      .s_enc_i        (s_enc_i),
      .s_enc_ready_o  (),
      .m_enc_o        (),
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
      .stray_err_o    (),
      .code_err_o     (),
      .len_err_o      ()
  );

  `DJ_FV_TABWAIT(rst_ni);

endmodule
