module dj_fv_sched
  import dj_pkg::*;
#(
    parameter int unsigned HD_BUFS = 4,
    parameter int unsigned LLR_BUFS = 3,
    parameter int unsigned PARTS = 2,
    parameter int unsigned MAX_NB = 8,
    parameter int unsigned CODES = 8,
    parameter int unsigned SLACK = 10
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 frame_valid_i,
    input dj_frame_t                            frame_i,
    input logic                                 adm_valid_o,
    input dj_adm_t                              adm_o,
    input logic                                 adm_ready_i,
    input logic                                 llr_free_o,
    input logic      [LLR_BUF_W-1:0]            llr_free_buf_o,
    input logic                                 hd_free_i,
    input logic      [ HD_BUF_W-1:0]            hd_free_buf_i,
    input logic                                 done_valid_o,
    input dj_done_t                             done_o,
    input logic                                 admit,
    input logic                                 admit_slot,
    input logic      [          1:0]            result_hit,
    input logic      [          1:0]            stop,
    input logic      [          1:0]            ready,
    input dj_issue_t                            issue,
    input logic      [          1:0][COL_W-1:0] last_col,
    input logic      [          1:0]            active,
    input logic      [          1:0][HD_BUF_W-1:0] hd_buf,
    input logic      [          1:0][LLR_BUF_W-1:0] llr_buf,
    input logic      [ HD_BUFS-1:0]            hd_busy,
    input logic                                 hd_next_valid,
    input logic      [ HD_BUF_W-1:0]            hd_next,
    input logic                                 last_slot,
    input dj_code_t                             code_i       [CODES][2],
    input logic      [          1:0]            approx,
    input logic      [          1:0][D_W-1:0]   offset
);

  localparam int unsigned INDEX_W = (HD_BUFS > 1) ? $clog2(HD_BUFS) : 1;

  logic pick;

`ifdef FORMAL
  (* anyseq *) logic pick_seq;
  assign pick = pick_seq;
`else
  always_ff @(posedge clk_i) pick <= 1'($urandom);
`endif

  // buffers held from admission to their free
  logic [ HD_BUFS-1:0] hd_owned_q;
  logic [ HD_BUFS-1:0] hd_result_q;
  logic [LLR_BUFS-1:0] llr_owned_q;
  logic                adm_hd_free;
  logic                frame_llr_free;
  logic                done_own;
  logic                llr_free_own;

  assign adm_hd_free = 32'(adm_o.hd_buf) < HD_BUFS && !hd_owned_q[INDEX_W'(adm_o.hd_buf)];
  assign frame_llr_free = 32'(frame_i.llr_buf) < LLR_BUFS && !llr_owned_q[frame_i.llr_buf];
  assign done_own = 32'(done_o.hd_buf) < HD_BUFS && hd_owned_q[INDEX_W'(done_o.hd_buf)]
      && !hd_result_q[INDEX_W'(done_o.hd_buf)];
  assign llr_free_own = 32'(llr_free_buf_o) < LLR_BUFS && llr_owned_q[llr_free_buf_o];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hd_owned_q  <= '0;
      hd_result_q <= '0;
      llr_owned_q <= '0;
    end else begin
      for (int unsigned buffer = 0; buffer < HD_BUFS; buffer++) begin
        if (hd_free_i && 32'(hd_free_buf_i) == buffer) begin
          hd_owned_q[buffer]  <= 1'b0;
          hd_result_q[buffer] <= 1'b0;
        end
        if (done_valid_o && 32'(done_o.hd_buf) == buffer) begin
          hd_result_q[buffer] <= 1'b1;
        end
        if (admit && 32'(adm_o.hd_buf) == buffer) begin
          hd_owned_q[buffer] <= 1'b1;
        end
      end
      for (int unsigned buffer = 0; buffer < LLR_BUFS; buffer++) begin
        if (llr_free_o && 32'(llr_free_buf_o) == buffer) begin
          llr_owned_q[buffer] <= 1'b0;
        end
        if (admit && 32'(frame_i.llr_buf) == buffer) begin
          llr_owned_q[buffer] <= 1'b1;
        end
      end
    end
  end

  // one tracked frame: its result and its LLR free come together, once
  logic                 job_q;
  logic [ HD_BUF_W-1:0] job_hd_q;
  logic [LLR_BUF_W-1:0] job_llr_q;
  logic                 job_done;

  assign job_done = job_q && done_valid_o && done_o.hd_buf == job_hd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q     <= 1'b0;
      job_hd_q  <= '0;
      job_llr_q <= '0;
    end else if (admit && pick && !job_q) begin
      job_q     <= 1'b1;
      job_hd_q  <= adm_o.hd_buf;
      job_llr_q <= frame_i.llr_buf;
    end else if (job_done) begin
      job_q <= 1'b0;
    end
  end

  // check node of each slot's job, taken at its admission
  dj_code_t                admit_code;
  logic     [1:0]          want_approx_q;
  logic     [1:0][D_W-1:0] want_offset_q;
  logic                    check_ok;

  assign admit_code = code_i[frame_i.job.code][frame_i.job.bank];

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < 2; slot++) begin
      if (admit && admit_slot == slot[0]) begin
        want_approx_q[slot] <= frame_i.job.approx;
        want_offset_q[slot] <= frame_i.job.full ? admit_code.d_full : admit_code.d_split;
      end
    end
  end

  always_comb begin
    check_ok = 1'b1;
    for (int unsigned slot = 0; slot < 2; slot++) begin
      if (active[slot]) begin
        check_ok = check_ok && approx[slot] == want_approx_q[slot]
            && offset[slot] == want_offset_q[slot];
      end
    end
  end

  // slot of the last pass, and a pass start with both slots ready
  logic pass_start;
  logic pass_seen_q;
  logic last_pass_q;
  logic last_pass;
  logic contest;
  logic contest_q;
  logic contest_last_q;

  assign pass_start = issue.valid && issue.first_col;
  assign last_pass  = pass_start ? issue.slot : last_pass_q;
  assign contest    = ready == 2'b11 && !(issue.valid && !issue.last_col)
      && (pass_seen_q || pass_start);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_seen_q    <= 1'b0;
      last_pass_q    <= 1'b0;
      contest_q      <= 1'b0;
      contest_last_q <= 1'b0;
    end else begin
      if (pass_start) begin
        pass_seen_q <= 1'b1;
        last_pass_q <= issue.slot;
      end
      contest_q      <= contest;
      contest_last_q <= last_pass;
    end
  end

  // iteration time per slot, from admission or the last result, while the slot decodes
  localparam int unsigned TIME_W = 8;

  logic [TIME_W-1:0] elapsed_q[2];
  logic [TIME_W-1:0] partner_q[2];
  logic [TIME_W-1:0] passes   [2];
  logic [TIME_W-1:0] partner  [2];
  logic [TIME_W-1:0] bound    [2];

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot
    assign passes[slot] = TIME_W'(last_col[slot]) + 1'b1;
    assign partner[slot] = active[1-slot] ? passes[1-slot] : '0;
    assign bound[slot]   = passes[slot] + TIME_W'(SLACK)
        + ((partner_q[slot] > partner[slot]) ? partner_q[slot] : partner[slot]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        elapsed_q[slot] <= '0;
        partner_q[slot] <= '0;
      end else if ((admit && admit_slot == slot[0]) || result_hit[slot]) begin
        elapsed_q[slot] <= '0;
        partner_q[slot] <= partner[slot];
      end else begin
        if (elapsed_q[slot] != '1) begin
          elapsed_q[slot] <= elapsed_q[slot] + 1'b1;
        end
        if (partner[slot] > partner_q[slot]) begin
          partner_q[slot] <= partner[slot];
        end
      end
    end
  end

  // buffers against the slots, the reservation and the last result
  localparam int unsigned MAX_PASSES = (MAX_NB + PARTS - 1) / PARTS;

  logic pool_ok;
  logic slots_ok;
  logic job_ok;
  logic ranges_ok;

  function automatic logic hd_pending(input logic [HD_BUF_W-1:0] buffer);
    return 32'(buffer) < HD_BUFS && hd_owned_q[INDEX_W'(buffer)] && !hd_result_q[INDEX_W'(buffer)];
  endfunction

  function automatic logic llr_held(input logic [LLR_BUF_W-1:0] buffer);
    return 32'(buffer) < LLR_BUFS && llr_owned_q[buffer];
  endfunction

  always_comb begin
    pool_ok = (hd_result_q & ~hd_owned_q) == '0
        && (!hd_next_valid || (32'(hd_next) < HD_BUFS && !hd_owned_q[INDEX_W'(hd_next)]));
    for (int unsigned buffer = 0; buffer < HD_BUFS; buffer++) begin
      pool_ok = pool_ok
          && hd_busy[buffer] == (hd_owned_q[buffer] || (hd_next_valid && 32'(hd_next) == buffer));
    end
  end

  always_comb begin
    slots_ok = (active != 2'b11 || (hd_buf[0] != hd_buf[1] && llr_buf[0] != llr_buf[1]))
        && (!done_valid_o || hd_pending(done_o.hd_buf)) && llr_free_o == done_valid_o
        && (!llr_free_o || llr_held(llr_free_buf_o));
    for (int unsigned slot = 0; slot < 2; slot++) begin
      if (active[slot]) begin
        slots_ok = slots_ok && hd_pending(hd_buf[slot]) && llr_held(llr_buf[slot])
            && !(done_valid_o && done_o.hd_buf == hd_buf[slot])
            && !(llr_free_o && llr_free_buf_o == llr_buf[slot]);
      end
    end
  end

  always_comb begin
    job_ok = !job_q || (done_valid_o && done_o.hd_buf == job_hd_q && llr_free_buf_o == job_llr_q);
    for (int unsigned slot = 0; slot < 2; slot++) begin
      if (active[slot] && hd_buf[slot] == job_hd_q && llr_buf[slot] == job_llr_q) begin
        job_ok = 1'b1;
      end
    end
  end

  always_comb begin
    ranges_ok = !issue.valid || (active[issue.slot] && issue.col <= last_col[issue.slot]);
    for (int unsigned slot = 0; slot < 2; slot++) begin
      ranges_ok = ranges_ok && 32'(partner_q[slot]) <= MAX_PASSES
          && (!active[slot] || 32'(last_col[slot]) < MAX_PASSES);
    end
  end

`ifdef FORMAL
  // dj_llrin hands over a frame only in a buffer it holds for it, and dj_out frees a
  // hard-decision buffer once, after its result
  frame_in_free_buffer :
  assume property (@(posedge clk_i) !rst_ni || !frame_valid_i || frame_i.job.reject
      || frame_llr_free);
  free_after_result :
  assume property (@(posedge clk_i) !rst_ni || !hd_free_i
      || (32'(hd_free_buf_i) < HD_BUFS && hd_owned_q[INDEX_W'(hd_free_buf_i)]
          && hd_result_q[INDEX_W'(hd_free_buf_i)]));

  // exclusive ownership
  sched_hd_exclusive :
  assert property (@(posedge clk_i) !rst_ni || !admit || adm_hd_free);
  sched_one_result :
  assert property (@(posedge clk_i) !rst_ni || !done_valid_o || done_own);
  sched_llr_free_once :
  assert property (@(posedge clk_i) !rst_ni || !llr_free_o || llr_free_own);
  sched_llr_free_with_result :
  assert property (@(posedge clk_i) !rst_ni || !job_done
      || (llr_free_o && llr_free_buf_o == job_llr_q));
  sched_llr_kept_until_result :
  assert property (@(posedge clk_i) !rst_ni || !job_q || job_done || !llr_free_o
      || llr_free_buf_o != job_llr_q);

  // progress
  sched_iteration_bound_0 :
  assert property (@(posedge clk_i) !rst_ni || !active[0] || elapsed_q[0] < bound[0]);
  sched_iteration_bound_1 :
  assert property (@(posedge clk_i) !rst_ni || !active[1] || elapsed_q[1] < bound[1]);

  // the slots alternate passes
  sched_slots_alternate :
  assert property (@(posedge clk_i) !rst_ni || !contest_q
      || (pass_start && issue.slot != contest_last_q));

  // induction invariants
  sched_hd_pool :
  assert property (@(posedge clk_i) !rst_ni || pool_ok);
  sched_slot_buffers :
  assert property (@(posedge clk_i) !rst_ni || slots_ok);
  sched_job_held :
  assert property (@(posedge clk_i) !rst_ni || job_ok);
  sched_ranges :
  assert property (@(posedge clk_i) !rst_ni || ranges_ok);
  sched_last_pass :
  assert property (@(posedge clk_i) !rst_ni || !(pass_seen_q || pass_start)
      || last_pass == last_slot);
  sched_slot_check_node :
  assert property (@(posedge clk_i) !rst_ni || check_ok);

  // every column of a pass carries its job's check node
  sched_pass_check_node :
  assert property (@(posedge clk_i) !rst_ni || !issue.valid
      || (issue.approx == want_approx_q[issue.slot] && issue.d == want_offset_q[issue.slot]));

  sched_pair_done :
  cover property (@(posedge clk_i) rst_ni && job_done && active != '0);
  sched_held_iteration :
  cover property (@(posedge clk_i) rst_ni && result_hit[0] && partner_q[0] != '0
      && elapsed_q[0] + 3 >= bound[0]);
  sched_contest_after_1 :
  cover property (@(posedge clk_i) rst_ni && contest_q && contest_last_q);
  sched_check_nodes_differ :
  cover property (@(posedge clk_i) rst_ni && issue.valid && issue.first_col && active == 2'b11
      && want_approx_q[0] != want_approx_q[1] && want_offset_q[0] != want_offset_q[1]);
`else
  frame_in_free_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      frame_valid_i && !frame_i.job.reject |-> frame_llr_free);
  free_after_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hd_free_i
      |-> 32'(hd_free_buf_i) < HD_BUFS && hd_owned_q[INDEX_W'(hd_free_buf_i)] && hd_result_q[INDEX_W'(hd_free_buf_i)]);

  sched_hd_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) admit |-> adm_hd_free);
  sched_one_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_o |-> done_own);
  sched_llr_free_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) llr_free_o |-> llr_free_own);
  sched_llr_free_with_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_done |-> llr_free_o && llr_free_buf_o == job_llr_q);
  sched_llr_kept_until_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_q && !job_done && llr_free_o |-> llr_free_buf_o != job_llr_q);

  sched_slots_alternate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      contest_q |-> pass_start && issue.slot != contest_last_q);

  sched_iteration_bound_0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active[0] |-> elapsed_q[0] < bound[0]);
  sched_iteration_bound_1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active[1] |-> elapsed_q[1] < bound[1]);

  sched_hd_pool :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pool_ok);
  sched_slot_buffers :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slots_ok);
  sched_job_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_ok);
  sched_ranges :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ranges_ok);
  sched_last_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_seen_q || pass_start |-> last_pass == last_slot);

  sched_pass_check_node :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue.valid
      |-> issue.approx == want_approx_q[issue.slot] && issue.d == want_offset_q[issue.slot]);
  sched_slot_check_node :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_ok);
`endif

endmodule
