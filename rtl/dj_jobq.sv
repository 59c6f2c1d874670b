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
  logic                     sq_take;
  logic                     sq_pop;
  logic                     sq_held_q;
  dj_job_t                  sq_job_q;
  logic                     sq_ready;
  logic    [SQ_COUNT_W-1:0] sq_count_q;
  logic    [SQ_COUNT_W-1:0] sq_queued;
  logic                     cq_take;
  logic                     cq_held_q;
  dj_cpl_t                  cq_entry_q;
  logic                     cq_ready;
  logic                     cq_valid;
  logic    [CQ_COUNT_W-1:0] cq_count;
  logic                     acquire_q;
  logic                     reject_q;

  // bind the descriptor to the active bank of its slot
  assign bank = tab_active_i[desc_i.code];
  assign job_reject = !tab_valid_i[desc_i.code] || (desc_i.mode == MODE_RSVD)
      || (desc_i.check == CHECK_RSVD);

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
      job.approx = (desc_i.check == CHECK_APPROX)
          || ((desc_i.check == CHECK_DEFAULT) && code_i[desc_i.code][bank].approx_default);
    end
  end

  // The binding is decided at the push and leaves from flops one cycle later, because the
  // path from push_i through the unit into dj_codetab missed setup. The reference count then
  // rises a cycle late. This is safe because the register file takes one write at a time, so
  // no commit or table write reaches dj_codetab in the push cycle or the cycle after it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acquire_q <= 1'b0;
      reject_q  <= 1'b0;
    end else begin
      acquire_q <= push_i && !job_reject;
      reject_q  <= push_i && job_reject;
    end
  end

  assign acquire_o = acquire_q;
  assign acquire_code_o = sq_job_q.code;
  assign acquire_bank_o = sq_job_q.bank;
  assign reject_o = reject_q;

  // push capture
  // Each queue is written from a capture register instead of its input port, so the hold
  // padding for the short paths from dj_regs and dj_out sits on one flop per bit rather than
  // on every queue entry. A captured push enters its queue one cycle later.
  assign sq_take = push_i && !full_o;
  assign cq_take = cq_push_i && !cq_full_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_held_q <= 1'b0;
      cq_held_q <= 1'b0;
    end else begin
      sq_held_q <= sq_take;
      cq_held_q <= cq_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      sq_job_q <= job;
    end
    if (cq_push_i) begin
      cq_entry_q <= cq_entry_i;
    end
  end

  // submission queue
  dj_fifo #(
      .data_t(dj_job_t),
      .DEPTH (CFG.sq_depth)
  ) u_sq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(sq_held_q),
      .push_ready_o(sq_ready),
      .push_data_i (sq_job_q),
      .pop_valid_o (job_valid_o),
      .pop_ready_i (job_ready_i),
      .pop_data_o  (job_o),
      .count_o     (sq_queued)
  );

  // count and full include the captured push
  assign sq_pop = job_valid_o && job_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_count_q <= '0;
    end else begin
      sq_count_q <= sq_count_q + SQ_COUNT_W'(sq_take) - SQ_COUNT_W'(sq_pop);
    end
  end

  assign full_o = (sq_count_q == SQ_COUNT_W'(CFG.sq_depth));
  assign sq_count_o = QCOUNT_W'(sq_count_q);

  // completion queue
  dj_fifo #(
      .data_t(dj_cpl_t),
      .DEPTH (CFG.cq_depth)
  ) u_cq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(cq_held_q),
      .push_ready_o(cq_ready),
      .push_data_i (cq_entry_q),
      .pop_valid_o (cq_valid),
      .pop_ready_i (cq_pop_i),
      .pop_data_o  (cq_head_o),
      .count_o     (cq_count)
  );

  // count of queued entries only, full also counts the captured one
  assign cq_full_o = (cq_count == CQ_COUNT_W'(CFG.cq_depth))
      || (cq_held_q && (cq_count == CQ_COUNT_W'(CFG.cq_depth - 1)));
  assign cq_count_o = QCOUNT_W'(cq_count);

`ifndef SYNTHESIS
  initial assert (CFG.sq_depth < (1 << QCOUNT_W) && CFG.cq_depth < (1 << QCOUNT_W));

  sq_no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o);

  cq_no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cq_push_i |-> !cq_full_o);

  cq_no_pop_when_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cq_pop_i |-> cq_valid);

  sq_capture_drains :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sq_held_q |-> sq_ready);

  cq_capture_drains :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cq_held_q |-> cq_ready);

  sq_count_matches_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(sq_count_q) == 32'(sq_queued) + 32'(sq_held_q) && 32'(sq_count_q) <= CFG.sq_depth);

  bound_job_on_valid_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_i && !job_reject |=> acquire_o && acquire_code_o == $past(desc_i.code)
      && acquire_bank_o == $past(bank));
`endif

endmodule
