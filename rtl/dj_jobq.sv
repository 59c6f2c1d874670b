module dj_jobq
  import dj_pkg::*;
#(
    parameter dj_cfg_t CFG = DJ_CFG_SHIP
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     push_i,
    // the reserved descriptor bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  dj_desc_t                 desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                     full_o,
    output logic     [ QCOUNT_W-1:0] sq_count_o,
    input  logic     [   ITER_W-1:0] iter_limit_i,
    input  dj_code_t                 code_i        [CFG.codes][2],
    input  logic     [CFG.codes-1:0] tab_valid_i,
    input  logic     [CFG.codes-1:0] tab_active_i,
    output logic                     acquire_o,
    output logic     [   SLOT_W-1:0] acquire_code_o,
    output logic                     acquire_bank_o,
    output logic                     reject_o,
    output logic                     job_valid_o,
    output dj_job_t                  job_o,
    input  logic                     job_ready_i,
    input  logic                     cq_push_i,
    input  dj_cpl_t                  cq_entry_i,
    output logic                     cq_full_o,
    output dj_cpl_t                  cq_head_o,
    output logic     [ QCOUNT_W-1:0] cq_count_o,
    input  logic                     cq_pop_i
);

  localparam int unsigned SQ_COUNT_W = $clog2(CFG.sq_depth + 1);
  localparam int unsigned CQ_COUNT_W = $clog2(CFG.cq_depth + 1);

  dj_job_t                  job;
  logic                     job_reject;
  logic                     bank;
  logic                     sq_ready;
  logic                     cq_ready;
  logic                     cq_valid;
  logic    [SQ_COUNT_W-1:0] sq_count;
  logic    [CQ_COUNT_W-1:0] cq_count;

  // bind the descriptor to the active bank of its slot
  assign bank = tab_active_i[desc_i.code];
  assign job_reject = !tab_valid_i[desc_i.code] || (desc_i.mode == MODE_RSVD);

  always_comb begin
    job        = '0;
    job.tag    = desc_i.tag;
    job.code   = desc_i.code;
    job.et     = desc_i.et;
    job.cpl    = desc_i.cpl;
    job.reject = job_reject;
    job.limit  = (desc_i.limit == '0) ? iter_limit_i : desc_i.limit;
    if (!job_reject) begin
      job.bank = bank;
      job.full = (desc_i.mode == MODE_FULL)
          || ((desc_i.mode == MODE_DEFAULT) && code_i[desc_i.code][bank].full_default);
    end
  end

  assign acquire_o = push_i && !job_reject;
  assign acquire_code_o = desc_i.code;
  assign acquire_bank_o = bank;
  assign reject_o = push_i && job_reject;

  // submission queue
  dj_fifo #(
      .data_t(dj_job_t),
      .DEPTH (CFG.sq_depth)
  ) u_sq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_i),
      .push_ready_o(sq_ready),
      .push_data_i (job),
      .pop_valid_o (job_valid_o),
      .pop_ready_i (job_ready_i),
      .pop_data_o  (job_o),
      .count_o     (sq_count)
  );

  assign full_o = !sq_ready;
  assign sq_count_o = QCOUNT_W'(sq_count);

  // completion queue
  dj_fifo #(
      .data_t(dj_cpl_t),
      .DEPTH (CFG.cq_depth)
  ) u_cq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(cq_push_i),
      .push_ready_o(cq_ready),
      .push_data_i (cq_entry_i),
      .pop_valid_o (cq_valid),
      .pop_ready_i (cq_pop_i),
      .pop_data_o  (cq_head_o),
      .count_o     (cq_count)
  );

  assign cq_full_o  = !cq_ready;
  assign cq_count_o = QCOUNT_W'(cq_count);

`ifndef SYNTHESIS
  initial assert (CFG.sq_depth < (1 << QCOUNT_W) && CFG.cq_depth < (1 << QCOUNT_W));

  sq_no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> sq_ready);

  cq_no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cq_push_i |-> cq_ready);

  cq_no_pop_when_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cq_pop_i |-> cq_valid);

  full_matches_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      full_o == (32'(sq_count) == CFG.sq_depth));

  bound_job_on_valid_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acquire_o |-> tab_valid_i[acquire_code_o] && acquire_bank_o == tab_active_i[acquire_code_o]);
`endif

endmodule
