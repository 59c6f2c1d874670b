module dj_fv_llrin_top
  import dj_pkg::*;
#(
    localparam int unsigned PARTS = 2
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input dj_llr_axis_t                 s_llr_i,
    input logic                         job_valid_i,
    input dj_job_t                      job_i,
    input logic                         frame_ready_i,
    input logic                         llr_free_i,
    input logic         [LLR_BUF_W-1:0] llr_free_buf_i,
    input logic         [    PARTS-1:0] llr_rd_en_i,
    input logic         [LLR_BUF_W-1:0] llr_rd_buf_i,
    input logic         [    COL_W-1:0] llr_rd_col_i,
    input dj_code_t                     code          [8][2]
);

  // Three buffers as shipped, so a fourth frame must wait for a free. Eight lanes and eight block
  // columns keep frames to a few beats and columns.
  localparam dj_cfg_t CFG = '{
      lanes: 8,
      parts: PARTS,
      msg_w: 5,
      max_mb: 6,
      max_nb: 8,
      codes: 8,
      sq_depth: 32,
      cq_depth: 32,
      llr_bufs: 3,
      hd_bufs: 4,
      dense_rows: 8
  };

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  reset_first :
  assume property (@(posedge clk_i) !init_q || !rst_ni);

  // A bank bound to a job cannot be written, so the table is held constant. It is an input held
  // by an assumption, because read_slang leaves an anyconst array undriven.
  dj_code_t code_q[8][2];

  always_ff @(posedge clk_i) code_q <= code;

  table_constant :
  assume property (@(posedge clk_i) init_q || code == code_q);

  dj_llrin #(
      .CFG(CFG)
  ) u_llrin (
      .clk_i         (clk_i),
      .test_en_i     (1'b0),
      .rst_ni        (rst_ni),
      .s_llr_i       (s_llr_i),
      .s_llr_ready_o (),
      .job_valid_i   (job_valid_i),
      .job_i         (job_i),
      .job_ready_o   (),
      .code_i        (code),
      .frame_valid_o (),
      .frame_o       (),
      .frame_ready_i (frame_ready_i),
      .llr_free_i    (llr_free_i),
      .llr_free_buf_i(llr_free_buf_i),
      .llr_rd_en_i   (llr_rd_en_i),
      .llr_rd_buf_i  (llr_rd_buf_i),
      .llr_rd_col_i  (llr_rd_col_i),
      .llr_rd_data_o (),
      .len_err_o     (),
      .stray_err_o   (),
      .idle_o        ()
  );

endmodule
