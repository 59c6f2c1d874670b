module dj_fv_sched_top
  import dj_pkg::*;
#(
    localparam int unsigned PARTS  = 2,
    localparam int unsigned MAX_NB = 8
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     frame_valid_i,
    input dj_frame_t                frame_i,
    input logic                     adm_ready_i,
    input logic                     hd_free_i,
    input logic      [HD_BUF_W-1:0] hd_free_buf_i,
    input logic                     synd_ok_i,
    input logic      [  FLIP_W-1:0] synd_flips_i,
    input dj_code_t                 code         [8][2]
);

  // Passes of two to four columns keep an iteration under 30 cycles. Two hard-decision buffers
  // let a third frame wait for one while both slots decode.
  localparam dj_cfg_t CFG = '{
      lanes: 16,
      parts: PARTS,
      msg_w: 5,
      max_mb: 6,
      max_nb: MAX_NB,
      codes: 8,
      sq_depth: 32,
      cq_depth: 32,
      llr_bufs: 3,
      hd_bufs: 2,
      dense_rows: 8
  };

  // the partitions return the syndrome of a pass 8 cycles after its last column issues
  localparam int unsigned SYND_DELAY = 8;

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  reset_first :
  assume property (@(posedge clk_i) !init_q || !rst_ni);

  // The table is constant and every bank passed commit validation. It is an input held by an
  // assumption, because read_slang leaves an anyconst array undriven and its checks become x.
  dj_code_t code_q[8][2];

  always_ff @(posedge clk_i) code_q <= code;

  table_constant :
  assume property (@(posedge clk_i) init_q || code == code_q);

  function automatic logic shape_ok(input dj_code_t shape);
    return shape.z >= Z_W'(2) && shape.z <= Z_W'(CFG.lanes) && 32'(shape.nb) >= 2 * PARTS
        && 32'(shape.nb) <= MAX_NB && shape.mb >= MB_W'(1) && NB_W'(shape.mb) < shape.nb
        && shape.k_split >= K_W'(1) && shape.k_split <= K_W'(8) && shape.k_full >= K_W'(1)
        && shape.k_full <= K_W'(8) && shape.n_punct < NPUNCT_W'(shape.z);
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

  // a job's limit is 1 to 31, because ITER_LIMIT refuses 0
  limit_nonzero :
  assume property (@(posedge clk_i) !frame_valid_i || frame_i.job.limit != '0);

  dj_issue_t                  issue;
  logic      [SYND_DELAY-1:0] synd_valid_q;
  logic      [SYND_DELAY-1:0] synd_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      synd_valid_q <= '0;
      synd_slot_q  <= '0;
    end else begin
      synd_valid_q <= {synd_valid_q[SYND_DELAY-2:0], issue.valid && issue.last_col};
      synd_slot_q  <= {synd_slot_q[SYND_DELAY-2:0], issue.slot};
    end
  end

  dj_sched #(
      .CFG(CFG)
  ) u_sched (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .frame_valid_i (frame_valid_i),
      .frame_i       (frame_i),
      .frame_ready_o (),
      .code_i        (code),
      .llr_free_o    (),
      .llr_free_buf_o(),
      .adm_valid_o   (),
      .adm_o         (),
      .adm_ready_i   (adm_ready_i),
      .hd_free_i     (hd_free_i),
      .hd_free_buf_i (hd_free_buf_i),
      .issue_o       (issue),
      .part_en_o     (),
      .short_lanes_o (),
      .synd_valid_i  (synd_valid_q[SYND_DELAY-1]),
      .synd_slot_i   (synd_slot_q[SYND_DELAY-1]),
      .synd_ok_i     (synd_ok_i),
      .synd_flips_i  (synd_flips_i),
      .done_valid_o  (),
      .done_o        (),
      .idle_o        ()
  );

endmodule
