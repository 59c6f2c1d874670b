module dj_fv_jobq_top
  import dj_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  push_i,
    input dj_desc_t              desc_i,
    input logic     [ITER_W-1:0] iter_limit_i,
    input dj_code_t              code_i      [8][2],
    input logic     [       7:0] tab_valid_i,
    input logic     [       7:0] tab_active_i,
    input logic                  job_ready_i,
    input logic                  cq_push_i,
    input dj_cpl_t               cq_entry_i,
    input logic                  cq_pop_i
);

  // queues of 3 and 2 entries wrap their pointers and fill within a short depth
  localparam dj_cfg_t CFG = '{
      lanes: 80,
      parts: 4,
      msg_w: 5,
      max_mb: 6,
      max_nb: 72,
      codes: 8,
      sq_depth: 3,
      cq_depth: 2,
      llr_bufs: 3,
      hd_bufs: 4,
      dense_rows: 8
  };

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  reset_first :
  assume property (@(posedge clk_i) !init_q || !rst_ni);

  dj_jobq #(
      .CFG(CFG)
  ) u_jobq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (push_i),
      .desc_i        (desc_i),
      .full_o        (),
      .sq_count_o    (),
      .iter_limit_i  (iter_limit_i),
      .code_i        (code_i),
      .tab_valid_i   (tab_valid_i),
      .tab_active_i  (tab_active_i),
      .acquire_o     (),
      .acquire_code_o(),
      .acquire_bank_o(),
      .reject_o      (),
      .job_valid_o   (),
      .job_o         (),
      .job_ready_i   (job_ready_i),
      .cq_push_i     (cq_push_i),
      .cq_entry_i    (cq_entry_i),
      .cq_full_o     (),
      .cq_head_o     (),
      .cq_count_o    (),
      .cq_pop_i      (cq_pop_i)
  );

endmodule
