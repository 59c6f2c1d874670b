module dj_enc
  import dj_pkg::*;
  import dj_enc_pkg::*;
#(
    parameter dj_cfg_t CFG = DJ_CFG_SHIP,
    parameter type enc_in_axis_t = dj_enc_in_axis_t,
    parameter type enc_out_axis_t = dj_enc_out_axis_t,
    localparam int unsigned CODES = CFG.codes,
    localparam int unsigned LANES = CFG.lanes,
    localparam int unsigned MAX_MB = CFG.max_mb,
    localparam int unsigned GEN_W = CFG.max_nb * CFG.max_mb
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             test_en_i,
    input  enc_in_axis_t                     s_enc_i,
    output logic                             s_enc_ready_o,
    output enc_out_axis_t                    m_enc_o,
    input  logic                             m_enc_ready_i,
    input  dj_code_t                         code_i         [CODES][2],
    input  logic          [       CODES-1:0] valid_i,
    input  logic          [       CODES-1:0] active_i,
    output logic                             acquire_o,
    output logic          [      SLOT_W-1:0] acquire_code_o,
    output logic                             acquire_bank_o,
    output logic                             release_o,
    output logic          [      SLOT_W-1:0] release_code_o,
    output logic                             release_bank_o,
    input  logic                             hold_i,
    output logic                             busy_o,
    output logic                             gen_rd_en_o,
    output logic          [      SLOT_W-1:0] gen_rd_code_o,
    output logic                             gen_rd_bank_o,
    output logic          [         Z_W-1:0] gen_rd_row_o,
    input  logic          [       GEN_W-1:0] gen_rd_data_i,
    output logic                             dense_rd_en_o,
    output logic          [      SLOT_W-1:0] dense_rd_code_o,
    output logic                             dense_rd_bank_o,
    output logic          [             2:0] dense_rd_row_o,
    input  logic          [MAX_MB*LANES-1:0] dense_rd_data_i,
    output logic                             stray_err_o,
    output logic                             code_err_o,
    output logic                             len_err_o
);

  // intake to engines and output buffer
  logic                                 col_valid;
  dj_enc_col_t                          col;
  logic         [ LANES-1:0]            col_data;
  logic                                 word_valid;
  dj_enc_word_t                         word;
  logic                                 word_ready;

  // engines to output
  logic                                 par_valid;
  dj_enc_word_t                         par_word;
  logic                                 par_ready;
  logic         [MAX_MB-1:0][LANES-1:0] parity;
  logic                                 par_free;

  dj_enc_in #(
      .CFG          (CFG),
      .enc_in_axis_t(enc_in_axis_t)
  ) u_in (
      .clk_i         (clk_i),
      .test_en_i     (test_en_i),
      .rst_ni        (rst_ni),
      .s_enc_i       (s_enc_i),
      .s_enc_ready_o (s_enc_ready_o),
      .code_i        (code_i),
      .valid_i       (valid_i),
      .active_i      (active_i),
      .acquire_o     (acquire_o),
      .acquire_code_o(acquire_code_o),
      .acquire_bank_o(acquire_bank_o),
      .col_valid_o   (col_valid),
      .col_o         (col),
      .col_data_o    (col_data),
      .word_valid_o  (word_valid),
      .word_o        (word),
      .word_ready_i  (word_ready),
      .stray_err_o   (stray_err_o),
      .code_err_o    (code_err_o),
      .len_err_o     (len_err_o)
  );

  dj_enc_core #(
      .CFG(CFG)
  ) u_core (
      .clk_i          (clk_i),
      .test_en_i      (test_en_i),
      .rst_ni         (rst_ni),
      .stage_we_i     (col_valid),
      .stage_col_i    (col.col),
      .stage_data_i   (col_data),
      .word_valid_i   (word_valid),
      .word_i         (word),
      .word_ready_o   (word_ready),
      .hold_i         (hold_i),
      .busy_o         (busy_o),
      .gen_rd_en_o    (gen_rd_en_o),
      .gen_rd_code_o  (gen_rd_code_o),
      .gen_rd_bank_o  (gen_rd_bank_o),
      .gen_rd_row_o   (gen_rd_row_o),
      .gen_rd_data_i  (gen_rd_data_i),
      .dense_rd_en_o  (dense_rd_en_o),
      .dense_rd_code_o(dense_rd_code_o),
      .dense_rd_bank_o(dense_rd_bank_o),
      .dense_rd_row_o (dense_rd_row_o),
      .dense_rd_data_i(dense_rd_data_i),
      .par_valid_o    (par_valid),
      .par_word_o     (par_word),
      .par_ready_i    (par_ready),
      .parity_o       (parity),
      .par_free_i     (par_free)
  );

  dj_enc_out #(
      .CFG           (CFG),
      .enc_out_axis_t(enc_out_axis_t)
  ) u_out (
      .clk_i         (clk_i),
      .test_en_i     (test_en_i),
      .rst_ni        (rst_ni),
      .col_valid_i   (col_valid),
      .col_i         (col),
      .col_data_i    (col_data),
      .par_valid_i   (par_valid),
      .par_word_i    (par_word),
      .par_ready_o   (par_ready),
      .parity_i      (parity),
      .par_free_o    (par_free),
      .m_enc_o       (m_enc_o),
      .m_enc_ready_i (m_enc_ready_i),
      .release_o     (release_o),
      .release_code_o(release_code_o),
      .release_bank_o(release_bank_o)
  );

`ifndef SYNTHESIS
  // verilog_format: off
  input_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_enc_i.tvalid && !s_enc_ready_o |=> $stable(s_enc_i));
  // verilog_format: on

  // slot state seen by the start beat, one cycle before its binding
  logic start_valid_q;
  logic start_active_q;

  always_ff @(posedge clk_i) begin
    start_valid_q  <= valid_i[s_enc_i.tuser.code];
    start_active_q <= active_i[s_enc_i.tuser.code];
  end

  acquire_valid_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acquire_o |-> start_valid_q && start_active_q == acquire_bank_o);

  quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !s_enc_ready_o && !m_enc_o.tvalid);
`endif

endmodule
