module dj_fv_jobq
  import dj_pkg::*;
#(
    parameter int unsigned CODES = 8,
    parameter int unsigned SQ_DEPTH = 32,
    parameter int unsigned CQ_DEPTH = 32
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    push_i,
    input dj_desc_t                desc_i,
    input logic                    full_o,
    input logic     [QCOUNT_W-1:0] sq_count_o,
    input logic     [  ITER_W-1:0] iter_limit_i,
    input dj_code_t                code_i        [CODES][2],
    input logic     [   CODES-1:0] tab_valid_i,
    input logic     [   CODES-1:0] tab_active_i,
    input logic                    acquire_o,
    input logic     [  SLOT_W-1:0] acquire_code_o,
    input logic                    acquire_bank_o,
    input logic                    reject_o,
    input logic                    job_valid_o,
    input dj_job_t                 job_o,
    input logic                    job_ready_i,
    input logic                    cq_push_i,
    input dj_cpl_t                 cq_entry_i,
    input logic                    cq_full_o,
    input dj_cpl_t                 cq_head_o,
    input logic     [QCOUNT_W-1:0] cq_count_o,
    input logic                    cq_pop_i
);

  logic pick_job;
  logic pick_entry;

`ifdef FORMAL
  (* anyseq *)logic pick_job_seq;
  (* anyseq *)logic pick_entry_seq;
  assign pick_job   = pick_job_seq;
  assign pick_entry = pick_entry_seq;
`else
  logic [1:0] draw_q;
  always_ff @(posedge clk_i) draw_q <= 2'($urandom);
  assign pick_job   = draw_q[0];
  assign pick_entry = draw_q[1];
`endif

  // job as the descriptor rules bind it at the push
  dj_job_t expected;
  logic    expected_reject;

  always_comb begin
    expected_reject = !tab_valid_i[desc_i.code] || (desc_i.mode == MODE_RSVD)
        || (desc_i.check == CHECK_RSVD);
    expected        = '0;
    expected.tag    = desc_i.tag;
    expected.code   = desc_i.code;
    expected.et     = desc_i.et;
    expected.cpl    = desc_i.cpl;
    expected.reject = expected_reject;
    expected.limit  = (desc_i.limit != '0) ? desc_i.limit : iter_limit_i;
    expected.bank   = tab_active_i[desc_i.code];
    unique case (desc_i.mode)
      MODE_SPLIT: expected.full = 1'b0;
      MODE_FULL:  expected.full = 1'b1;
      default:    expected.full = code_i[desc_i.code][tab_active_i[desc_i.code]].full_default;
    endcase
    unique case (desc_i.check)
      CHECK_EXACT:  expected.approx = 1'b0;
      CHECK_APPROX: expected.approx = 1'b1;
      default:      expected.approx = code_i[desc_i.code][tab_active_i[desc_i.code]].approx_default;
    endcase
  end

  // binding as decided at the push, expected at the ports one cycle later
  logic              bind_acquire_q;
  logic              bind_reject_q;
  logic [SLOT_W-1:0] bind_code_q;
  logic              bind_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bind_acquire_q <= 1'b0;
      bind_reject_q  <= 1'b0;
    end else begin
      bind_acquire_q <= push_i && !expected_reject;
      bind_reject_q  <= push_i && expected_reject;
    end
  end

  always_ff @(posedge clk_i) begin
    bind_code_q <= desc_i.code;
    bind_bank_q <= expected.bank;
  end

  // a reject job carries only its tag, completion bit and status
  function automatic logic job_matches(input dj_job_t seen, input dj_job_t want);
    if (want.reject) begin
      return seen.reject && seen.tag == want.tag && seen.cpl == want.cpl;
    end
    return seen == want;
  endfunction

  // queue occupancy from the transfers
  // A push shows at the pop side, and in the completion count, from the second cycle on.
  localparam int unsigned SQ_W = $clog2(SQ_DEPTH + 1);
  localparam int unsigned CQ_W = $clog2(CQ_DEPTH + 1);

  logic            sq_pop;
  logic            cq_take;
  logic [SQ_W-1:0] sq_held_q;
  logic [CQ_W-1:0] cq_held_q;
  logic            sq_fresh_q;
  logic            cq_fresh_q;
  logic [SQ_W-1:0] sq_shown;
  logic [CQ_W-1:0] cq_shown;

  assign sq_shown = sq_held_q - SQ_W'(sq_fresh_q);
  assign cq_shown = cq_held_q - CQ_W'(cq_fresh_q);
  assign sq_pop   = job_valid_o && job_ready_i;
  assign cq_take  = cq_pop_i && cq_shown != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_held_q  <= '0;
      cq_held_q  <= '0;
      sq_fresh_q <= 1'b0;
      cq_fresh_q <= 1'b0;
    end else begin
      sq_held_q  <= sq_held_q + SQ_W'(push_i) - SQ_W'(sq_pop);
      cq_held_q  <= cq_held_q + CQ_W'(cq_push_i) - CQ_W'(cq_take);
      sq_fresh_q <= push_i;
      cq_fresh_q <= cq_push_i;
    end
  end

  // one tracked job and one tracked completion entry
  logic               job_q;
  dj_job_t            job_want_q;
  logic               job_by_default_q;
  logic    [SQ_W-1:0] job_ahead_q;
  logic               job_leaves;
  logic               entry_q;
  dj_cpl_t            entry_want_q;
  logic    [CQ_W-1:0] entry_ahead_q;
  logic               entry_at_head;

  assign job_leaves    = job_q && sq_pop && job_ahead_q == '0;
  assign entry_at_head = entry_q && entry_ahead_q == '0 && cq_shown != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q         <= 1'b0;
      job_ahead_q   <= '0;
      entry_q       <= 1'b0;
      entry_ahead_q <= '0;
    end else begin
      if (push_i && pick_job && !job_q) begin
        job_q       <= 1'b1;
        job_ahead_q <= sq_held_q - SQ_W'(sq_pop);
      end else if (job_leaves) begin
        job_q <= 1'b0;
      end else if (job_q) begin
        job_ahead_q <= job_ahead_q - SQ_W'(sq_pop);
      end

      if (cq_push_i && pick_entry && !entry_q) begin
        entry_q       <= 1'b1;
        entry_ahead_q <= cq_held_q - CQ_W'(cq_take);
      end else if (entry_at_head && cq_take) begin
        entry_q <= 1'b0;
      end else if (entry_q) begin
        entry_ahead_q <= entry_ahead_q - CQ_W'(cq_take);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i && pick_job && !job_q) begin
      job_want_q       <= expected;
      job_by_default_q <= (desc_i.check == CHECK_DEFAULT);
    end
    if (cq_push_i && pick_entry && !entry_q) begin
      entry_want_q <= cq_entry_i;
    end
  end

`ifdef FORMAL
  // port rules of the neighbours: dj_regs refuses a push to a full queue and a pop of an
  // empty one, and dj_out starts a job with a completion entry only when there is room
  sq_push_with_room :
  assume property (@(posedge clk_i) !rst_ni || !push_i || !full_o);
  cq_push_with_room :
  assume property (@(posedge clk_i) !rst_ni || !cq_push_i || !cq_full_o);
  cq_pop_with_entry :
  assume property (@(posedge clk_i) !rst_ni || !cq_pop_i || cq_count_o != '0);

  // binding one cycle after the push
  jobq_binds_after_push :
  assert property (@(posedge clk_i) !rst_ni
      || (acquire_o == bind_acquire_q && reject_o == bind_reject_q
          && (!acquire_o || (acquire_code_o == bind_code_q && acquire_bank_o == bind_bank_q))));

  // order and contents
  jobq_job_in_place :
  assert property (@(posedge clk_i) !rst_ni || !job_leaves || job_matches(job_o, job_want_q));
  jobq_entry_at_head :
  assert property (@(posedge clk_i) !rst_ni || !entry_at_head || cq_head_o == entry_want_q);

  // flags against contents
  jobq_sq_flags :
  assert property (@(posedge clk_i) !rst_ni || (32'(sq_count_o) == 32'(sq_held_q)
      && full_o == (32'(sq_held_q) == SQ_DEPTH) && job_valid_o == (sq_shown != '0)));
  jobq_cq_flags :
  assert property (@(posedge clk_i) !rst_ni || (32'(cq_count_o) == 32'(cq_shown)
      && cq_full_o == (32'(cq_held_q) == CQ_DEPTH)));

  jobq_bound_job_out :
  cover property (@(posedge clk_i) rst_ni && job_leaves && !job_want_q.reject && job_want_q.bank
      && job_want_q.full && 32'(job_ahead_q) == 0 && 32'(sq_held_q) == SQ_DEPTH);
  jobq_bind_back_to_back :
  cover property (@(posedge clk_i) rst_ni && acquire_o && push_i && !expected_reject
      && desc_i.code == acquire_code_o && expected.bank != acquire_bank_o);
  jobq_reject_out :
  cover property (@(posedge clk_i) rst_ni && job_leaves && job_want_q.reject && job_want_q.cpl);
  jobq_default_approx_out :
  cover property (@(posedge clk_i) rst_ni && job_leaves && !job_want_q.reject && job_want_q.approx
      && job_by_default_q);
  jobq_entry_out :
  cover property (@(posedge clk_i) rst_ni && entry_at_head && cq_take && cq_push_i);
  jobq_entry_behind_full :
  cover property (@(posedge clk_i) rst_ni && entry_q && 32'(entry_ahead_q) == CQ_DEPTH - 1);
  jobq_push_fills :
  cover property (@(posedge clk_i) rst_ni && push_i && sq_fresh_q && 32'(sq_held_q) == SQ_DEPTH - 1);
  jobq_entry_fills :
  cover property (@(posedge clk_i) rst_ni && cq_push_i && cq_fresh_q && 32'(cq_held_q) == CQ_DEPTH - 1);
`else
  sq_push_with_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o);
  cq_push_with_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cq_push_i |-> !cq_full_o);
  cq_pop_with_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cq_pop_i |-> cq_count_o != '0);

  jobq_binds_after_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acquire_o == bind_acquire_q && reject_o == bind_reject_q);
  jobq_binds_active_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acquire_o |-> acquire_code_o == bind_code_q && acquire_bank_o == bind_bank_q);

  // The reference count rises one cycle after the push. No commit can flip the slot in the
  // push cycle, so the bound bank is still active and valid when the count rises, and no
  // table write can reach it before.
  jobq_bound_bank_still_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acquire_o |-> tab_valid_i[acquire_code_o] && tab_active_i[acquire_code_o] == acquire_bank_o);

  jobq_job_in_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_leaves |-> job_matches(
      job_o, job_want_q
  ));
  jobq_entry_at_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_at_head |-> cq_head_o == entry_want_q);

  jobq_sq_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(sq_count_o) == 32'(sq_held_q)
      && full_o == (32'(sq_held_q) == SQ_DEPTH) && job_valid_o == (sq_shown != '0));
  jobq_cq_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(cq_count_o) == 32'(cq_shown)
      && cq_full_o == (32'(cq_held_q) == CQ_DEPTH));
`endif

endmodule
