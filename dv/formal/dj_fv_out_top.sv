module dj_fv_out_top
  import dj_pkg::*;
#(
    localparam int unsigned PARTS = 2,
    localparam int unsigned LANES = 16
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               adm_valid_i,
    input dj_adm_t                            adm_i,
    input logic                               done_valid_i,
    input dj_done_t                           done_i,
    input logic     [PARTS-1:0]               hd_we_i,
    input logic     [PARTS-1:0][HD_BUF_W-1:0] hd_buf_i,
    input logic     [PARTS-1:0][   COL_W-1:0] hd_col_i,
    input logic     [PARTS-1:0][   LANES-1:0] hd_data_i,
    input logic                               m_out_ready_i,
    input logic                               cq_full_i,
    input logic                               cq_registered_i,
    input logic                               cq_pop_i
);

  localparam int unsigned MAX_NB = 12;

  // Two buffers and a list of four are enough for one job to overtake another and for the list
  // to fill. A code of up to 11 information columns of 16 lanes leaves in one or two beats.
  localparam dj_cfg_t CFG = '{
      lanes: LANES,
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

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  reset_first :
  assume property (@(posedge clk_i) !init_q || !rst_ni);

  // dj_out leaves reset a cycle after the units that feed it, which send nothing in that cycle
  logic rst_q;

  always_ff @(posedge clk_i) rst_q <= rst_ni;

  quiet_after_reset :
  assume property (@(posedge clk_i) rst_q || (!adm_valid_i && !done_valid_i && hd_we_i == '0));

  // The table is held constant, because a bank bound to a job cannot be written. Every bank a
  // job can name passed commit validation.
  (* anyconst *) dj_code_t code[8][2];

  function automatic logic shape_ok(input dj_code_t code);
    logic [NB_W-1:0] kb;
    logic            ok;
    kb = code.nb - NB_W'(code.mb);
    ok = code.z >= Z_W'(2) && 32'(code.z) <= LANES && 32'(code.nb) >= 2 * PARTS
        && 32'(code.nb) <= MAX_NB && code.mb >= MB_W'(1) && code.mb <= MB_W'(6)
        && NB_W'(code.mb) < code.nb && 32'(code.n_punct) < 32'(code.z)
        && 32'(code.n_short) < 32'(kb) * (32'(code.z) - 32'(code.n_punct))
        && 32'(code.n_fix) <= NFIX_MAX;
    for (int unsigned position = 0; position < NFIX_MAX; position++) begin
      if (position < 32'(code.n_fix)) begin
        ok = ok && code.fpos[position].col < code.mb && code.fpos[position].lane < code.z;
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

  dj_out_axis_t m_out;
  logic         cq_push;
  dj_cpl_t      cq_entry;
  logic         cq_full;
  logic         stat_valid;
  dj_cpl_t      stat;

  dj_out #(
      .CFG(CFG)
  ) u_out (
      .clk_i         (clk_i),
      .test_en_i     (1'b0),
      .rst_ni        (rst_ni),
      .adm_valid_i   (adm_valid_i),
      .adm_i         (adm_i),
      .adm_ready_o   (),
      .done_valid_i  (done_valid_i),
      .done_i        (done_i),
      .hd_we_i       (hd_we_i),
      .hd_buf_i      (hd_buf_i),
      .hd_col_i      (hd_col_i),
      .hd_data_i     (hd_data_i),
      .code_i        (code),
      .m_out_o       (m_out),
      .m_out_ready_i (m_out_ready_i),
      .hd_free_o     (),
      .hd_free_buf_o (),
      .cq_push_o     (cq_push),
      .cq_entry_o    (cq_entry),
      .cq_full_i     (cq_full),
      .release_o     (),
      .release_code_o(),
      .release_bank_o(),
      .stat_valid_o  (stat_valid),
      .stat_o        (stat),
      .idle_o        ()
  );

  // statistics post in the cycle after every last beat, with the job's status
  logic    last_q;
  dj_cpl_t last_user_q;

  always_ff @(posedge clk_i) begin
    last_q      <= rst_ni && m_out.tvalid && m_out_ready_i && m_out.tlast;
    last_user_q <= m_out.tuser;
  end

  stat_after_end :
  assert property (@(posedge clk_i) !rst_ni || (stat_valid == last_q
      && (!stat_valid || stat == last_user_q) && (!cq_push || cq_entry == last_user_q)));

  // A completion queue of two entries with free pops. Its push is taken at once or through an
  // input register, as chosen by the solver. The full flag may also rise at any other time.
  localparam int unsigned CQ_DEPTH = 2;

  logic       cq_registered_q;
  logic       cq_held_q;
  logic       cq_take;
  logic [1:0] cq_count_q;

  assign cq_take = cq_registered_i ? cq_held_q : cq_push;

  always_ff @(posedge clk_i) begin
    cq_registered_q <= cq_registered_i;
    if (!rst_ni) begin
      cq_held_q  <= 1'b0;
      cq_count_q <= '0;
    end else begin
      cq_held_q  <= cq_push;
      cq_count_q <= cq_count_q + 2'(cq_take) - 2'(cq_pop_i);
    end
  end

  assign cq_full = cq_full_i || 32'(cq_count_q) >= CQ_DEPTH;

  cq_register_fixed :
  assume property (@(posedge clk_i) init_q || cq_registered_i == cq_registered_q);
  cq_pop_when_held :
  assume property (@(posedge clk_i) !rst_ni || !cq_pop_i || cq_count_q != '0);

  cq_push_room :
  assert property (@(posedge clk_i) !rst_ni || !cq_take || 32'(cq_count_q) < CQ_DEPTH);

  cq_push_into_last :
  cover property (@(posedge clk_i) rst_ni && cq_registered_i && cq_take
      && 32'(cq_count_q) == CQ_DEPTH - 1 && !cq_pop_i);

endmodule
