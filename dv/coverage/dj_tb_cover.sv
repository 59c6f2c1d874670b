module dj_tb_cover
  import dj_pkg::*;
#(
    parameter dj_cfg_t CFG = DJ_CFG_SHIP
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           idle_i,
    input logic         [   QCOUNT_W-1:0] sq_count_i,
    input logic                           sq_push_i,
    input dj_desc_t                       sq_desc_i,
    input logic                           sq_refused_i,
    input logic                           cq_full_i,
    input logic         [  CFG.codes-1:0] tab_valid_i,
    input logic         [  CFG.codes-1:0] tab_active_i,
    input dj_code_t                       code_i         [CFG.codes][2],
    input dj_llr_axis_t                   s_llr_i,
    input logic                           s_llr_ready_i,
    input logic                           llr_buf_free_i,
    input logic                           adm_valid_i,
    input dj_adm_t                        adm_i,
    input logic                           adm_ready_i,
    input logic         [CFG.hd_bufs-1:0] hd_busy_i,
    input logic                           done_valid_i,
    input dj_done_t                       done_i,
    input logic                           stat_valid_i,
    input dj_cpl_t                        stat_i,
    input logic                           out_valid_i,
    input logic                           out_last_i,
    input logic                           out_ready_i,
    input logic                           enc_in_valid_i,
    input logic                           enc_in_ready_i,
    input logic                           enc_out_valid_i,
    input logic                           enc_out_ready_i
);

  localparam int unsigned ENC_HOLD_CYCLES = 64;
  localparam int unsigned ORDER_W = 6;

  // code cases that load on the shipped build, identified by their shape
  typedef struct packed {
    logic [Z_W-1:0]  z;
    logic [NB_W-1:0] nb;
    logic [MB_W-1:0] mb;
  } shape_t;

  localparam shape_t C2048 = '{z: 64, nb: 32, mb: 6};
  localparam shape_t C5256 = '{z: 73, nb: 72, mb: 6};
  localparam shape_t S8 = '{z: 31, nb: 8, mb: 6};
  localparam shape_t C1920 = '{z: 64, nb: 30, mb: 6};
  localparam shape_t W4 = '{z: 64, nb: 32, mb: 4};
  localparam shape_t Z80 = '{z: 80, nb: 24, mb: 6};

  // push and admission
  dj_code_t push_code;
  logic     push_good;
  dj_code_t adm_code;
  shape_t   adm_shape;
  logic     admitted;

  assign push_code = code_i[sq_desc_i.code][tab_active_i[sq_desc_i.code]];
  assign push_good = sq_push_i && tab_valid_i[sq_desc_i.code] && sq_desc_i.mode != MODE_RSVD;
  assign adm_code  = code_i[adm_i.job.code][adm_i.job.bank];
  assign adm_shape = '{z: adm_code.z, nb: adm_code.nb, mb: adm_code.mb};
  assign admitted  = adm_valid_i && adm_ready_i && !adm_i.job.reject;

  // stream tracking
  logic llr_beat;
  logic out_beat;
  logic out_stall;
  logic enc_out_stall;

  assign llr_beat = s_llr_i.tvalid && s_llr_ready_i;
  assign out_beat = out_valid_i && out_ready_i;
  assign out_stall = out_valid_i && !out_ready_i;
  assign enc_out_stall = enc_out_valid_i && !enc_out_ready_i;

  bit                         left_reset = 1'b0;
  bit                         llr_open = 1'b0;
  bit                         llr_zero = 1'b0;
  bit                         zero_frame = 1'b0;
  bit                         job_stalled = 1'b0;
  bit                         run_admitted = 1'b0;
  bit          [HD_BUF_W-1:0] run_buffer = '0;
  int unsigned                enc_run = 0;
  bit                         cpl_order           [2**ORDER_W];
  bit          [ ORDER_W-1:0] order_head = '0;
  bit          [ ORDER_W-1:0] order_tail = '0;
  logic                       order_any;
  logic                       cpl_head;
  logic                       llr_in_frame;
  logic                       llr_zero_next;

  assign order_any = order_head != order_tail;
  assign cpl_head = order_any && cpl_order[order_head];
  assign llr_in_frame = llr_beat && (s_llr_i.tuser || llr_open);
  assign llr_zero_next = (s_llr_i.tuser || llr_zero) && s_llr_i.tdata == '0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      llr_open     <= 1'b0;
      zero_frame   <= 1'b0;
      job_stalled  <= 1'b0;
      run_admitted <= 1'b0;
      enc_run      <= 0;
      order_head   <= '0;
      order_tail   <= '0;
    end else begin
      left_reset <= 1'b1;

      // LLR frames at the port
      zero_frame <= llr_in_frame && s_llr_i.tlast && llr_zero_next;
      if (llr_in_frame) begin
        llr_zero <= llr_zero_next;
        llr_open <= !s_llr_i.tlast;
      end

      // jobs in output order
      if (adm_valid_i && adm_ready_i) begin
        cpl_order[order_tail] <= adm_i.job.cpl;
        order_tail <= order_tail + 1'b1;
      end
      if (out_beat && out_last_i && order_any) order_head <= order_head + 1'b1;
      if (out_stall) job_stalled <= 1'b1;
      else if (out_beat && out_last_i) job_stalled <= 1'b0;

      // a job admitted and decoded inside one output stall
      if (!out_stall) begin
        run_admitted <= 1'b0;
      end else if (admitted && !run_admitted) begin
        run_admitted <= 1'b1;
        run_buffer   <= adm_i.hd_buf;
      end

      enc_run <= enc_out_stall ? enc_run + 1 : 0;
    end
  end

  // iterations reported
  iters_1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  stat_valid_i && !stat_i.reject && stat_i.iters == 5'd1);
  iters_2_to_7 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  stat_valid_i && !stat_i.reject && stat_i.iters inside {[5'd2 : 5'd7]});
  iters_8 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  stat_valid_i && !stat_i.reject && stat_i.iters == 5'd8);
  iters_9_to_30 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  stat_valid_i && !stat_i.reject && stat_i.iters inside {[5'd9 : 5'd30]});
  iters_31 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  stat_valid_i && !stat_i.reject && stat_i.iters == 5'd31);

  // mode
  mode_split_by_descriptor :
  cover property (@(posedge clk_i) disable iff (!rst_ni) push_good && sq_desc_i.mode == MODE_SPLIT);
  mode_full_by_descriptor :
  cover property (@(posedge clk_i) disable iff (!rst_ni) push_good && sq_desc_i.mode == MODE_FULL);
  mode_split_by_slot :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  push_good && sq_desc_i.mode == MODE_DEFAULT && !push_code.full_default);
  mode_full_by_slot :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  push_good && sq_desc_i.mode == MODE_DEFAULT && push_code.full_default);

  // rejects and a full submission queue
  reject_invalid_slot :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  sq_push_i && !tab_valid_i[sq_desc_i.code] && sq_desc_i.mode != MODE_RSVD);
  reject_mode_3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  sq_push_i && tab_valid_i[sq_desc_i.code] && sq_desc_i.mode == MODE_RSVD);
  push_to_full_queue :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sq_refused_i);

  // code cases and slots of decoded jobs
  case_c2048 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) admitted && adm_shape == C2048);
  case_c1920 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) admitted && adm_shape == C1920);
  case_w4 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) admitted && adm_shape == W4);
  case_s8 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) admitted && adm_shape == S8);
  case_c5256 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) admitted && adm_shape == C5256);
  case_z80 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) admitted && adm_shape == Z80);

  // one property per bin, because Verilator merges the points of a generate loop
  decoded_on_slot_0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) admitted && adm_i.job.code == SLOT_W'(0));
  decoded_on_slot_1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) admitted && adm_i.job.code == SLOT_W'(1));
  decoded_on_slot_2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) admitted && adm_i.job.code == SLOT_W'(2));
  decoded_on_slot_3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) admitted && adm_i.job.code == SLOT_W'(3));
  decoded_on_slot_4 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) admitted && adm_i.job.code == SLOT_W'(4));
  decoded_on_slot_5 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) admitted && adm_i.job.code == SLOT_W'(5));
  decoded_on_slot_6 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) admitted && adm_i.job.code == SLOT_W'(6));
  decoded_on_slot_7 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) admitted && adm_i.job.code == SLOT_W'(7));

  // shortening and puncturing
  plain_frame :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  admitted && adm_code.n_short == '0 && adm_code.n_punct == '0);
  shortened_frame :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  admitted && adm_code.n_short != '0 && adm_code.n_punct == '0);
  punctured_frame :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  admitted && adm_code.n_short == '0 && adm_code.n_punct != '0);
  shortened_and_punctured_frame :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  admitted && adm_code.n_short != '0 && adm_code.n_punct != '0);

  // frame length
  frame_exact :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  admitted && !adm_i.short_frame && !adm_i.long_frame);
  frame_short :
  cover property (@(posedge clk_i) disable iff (!rst_ni) admitted && adm_i.short_frame);
  frame_long :
  cover property (@(posedge clk_i) disable iff (!rst_ni) admitted && adm_i.long_frame);
  frame_single_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  llr_beat && s_llr_i.tuser && s_llr_i.tlast);
  all_zero_llr_frame :
  cover property (@(posedge clk_i) disable iff (!rst_ni) zero_frame);

  // completion entries
  completion_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni) out_beat && out_last_i && cpl_head);
  completion_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  out_beat && out_last_i && order_any && !cpl_head);
  completion_queue_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cq_full_i && cpl_head);

  // output backpressure
  output_no_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) out_beat && out_last_i && !job_stalled);
  output_stalled :
  cover property (@(posedge clk_i) disable iff (!rst_ni) out_beat && out_last_i && job_stalled);
  output_stalled_whole_frame :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  out_stall && run_admitted && done_valid_i && done_i.hd_buf == run_buffer);
  output_stalled_buffers_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  out_stall && (&hd_busy_i) && !llr_buf_free_i && s_llr_i.tvalid && !s_llr_ready_i);

  // resets after the block has run once, seen at the first edge with rst_ni low
  reset_idle :
  cover property (@(posedge clk_i) left_reset && $fell(rst_ni) && $past(idle_i));
  reset_jobs_queued :
  cover property (@(posedge clk_i) left_reset && $fell(rst_ni) && $past(sq_count_i) != '0);
  reset_mid_frame :
  cover property (@(posedge clk_i) left_reset && $fell(rst_ni) && $past(llr_open));

  // encoder backpressure
  encoder_output_stalled :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enc_out_stall);
  encoder_stall_reaches_input :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  enc_run >= ENC_HOLD_CYCLES && enc_in_valid_i && !enc_in_ready_i);

endmodule

module dj_tb_cover_sched #(
    parameter int unsigned LIMIT_W = 5
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic [1:0]              busy_i,
    input logic [1:0]              result_i,
    input logic [1:0]              stop_i,
    input logic [1:0]              et_i,
    input logic [1:0][LIMIT_W-1:0] limit_i,
    input logic [1:0][LIMIT_W-1:0] iters_i,
    input logic                    synd_slot_i,
    input logic                    synd_ok_i
);

  logic               finish;
  logic               slot;
  logic               et;
  logic [LIMIT_W-1:0] iters;
  logic [LIMIT_W-1:0] limit;

  assign slot = synd_slot_i;
  assign finish = result_i[slot] && stop_i[slot];
  assign et = et_i[slot];
  assign iters = iters_i[slot];
  assign limit = limit_i[slot];

  // set when the partner finished at iteration 1 while this slot was decoding
  bit [1:0] partner_quick = '0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      partner_quick <= '0;
    end else if (finish) begin
      partner_quick[slot] <= 1'b0;
      if (iters == LIMIT_W'(1) && busy_i[!slot]) partner_quick[!slot] <= 1'b1;
    end
  end

  pass_with_et :
  cover property (@(posedge clk_i) disable iff (!rst_ni) finish && synd_ok_i && et);
  pass_without_et :
  cover property (@(posedge clk_i) disable iff (!rst_ni) finish && synd_ok_i && !et);
  fail_with_et :
  cover property (@(posedge clk_i) disable iff (!rst_ni) finish && !synd_ok_i && et);
  fail_without_et :
  cover property (@(posedge clk_i) disable iff (!rst_ni) finish && !synd_ok_i && !et);

  early_stop_at_1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  finish && et && synd_ok_i && iters == LIMIT_W'(1));
  early_stop_at_2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  finish && et && synd_ok_i && iters == LIMIT_W'(2));
  early_stop_at_3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  finish && et && synd_ok_i && iters == LIMIT_W'(3));
  early_stop_at_4 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  finish && et && synd_ok_i && iters == LIMIT_W'(4));
  early_stop_at_5 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  finish && et && synd_ok_i && iters == LIMIT_W'(5));
  early_stop_at_6 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  finish && et && synd_ok_i && iters == LIMIT_W'(6));
  early_stop_at_7 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  finish && et && synd_ok_i && iters == LIMIT_W'(7));
  early_stop_at_8 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  finish && et && synd_ok_i && iters == LIMIT_W'(8));

  partner_ends_first_iteration :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  finish && partner_quick[slot] && iters == limit && limit > LIMIT_W'(1));

endmodule

module dj_tb_cover_tab (
    input logic clk_i,
    input logic rst_ni,
    input logic write_i,
    input logic in_range_i,
    input logic busy_i,
    input logic write_done_i,
    input logic commit_i,
    input logic ready_i,
    input logic err_i,
    input logic active_bound_i
);

  logic commit_answer;
  logic commit_ok;

  assign commit_answer = commit_i && ready_i;
  assign commit_ok = !err_i;

  table_write_accepted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_done_i);
  table_write_busy_shadow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_i && in_range_i && busy_i);
  table_write_out_of_range :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_i && !in_range_i);
  commit_accepted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit_answer && commit_ok);
  commit_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit_answer && !commit_ok);
  commit_with_frame_in_flight :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  commit_answer && commit_ok && active_bound_i);
  second_commit_while_bound :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit_answer && commit_ok && busy_i);

endmodule

module dj_tb_cover_cnu #(
    parameter int unsigned ROWS_MAX = 6,
    parameter int unsigned LANES = 80,
    parameter int unsigned MAG_W = 4,
    parameter int unsigned ACC_W = 16
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                x_valid_i,
    input logic [ROWS_MAX-1:0] row_used_i,
    input logic [   ACC_W-1:0] acc_i     [ROWS_MAX][LANES]
);

  localparam logic [MAG_W-1:0] MAG_MAX = '1;

  // The accumulator word starts with min1 and min2. Lanes at or above z keep the neutral
  // MAG_MAX pair, so a tie below MAG_MAX is a real one. The bind passes exact passes only,
  // because min2 is stale after an approximate one.
  bit tie = 1'b0;

  always @(posedge clk_i) begin
    bit found;
    found = 1'b0;
    if (x_valid_i) begin
      for (int row = 0; row < int'(ROWS_MAX); row++) begin
        for (int lane = 0; lane < int'(LANES); lane++) begin
          logic [MAG_W-1:0] min1;
          logic [MAG_W-1:0] min2;
          min1 = acc_i[row][lane][ACC_W-1-:MAG_W];
          min2 = acc_i[row][lane][ACC_W-1-MAG_W-:MAG_W];
          if (row_used_i[row] && min1 == min2 && min1 < MAG_MAX) found = 1'b1;
        end
      end
    end
    tie <= found;
  end

  tied_minima_in_row_part :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tie);

endmodule

bind dj_ldpc dj_tb_cover #(
    .CFG(CFG)
) u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .idle_i         (idle),
    .sq_count_i     (sq_count),
    .sq_push_i      (sq_push),
    .sq_desc_i      (sq_desc),
    .sq_refused_i   (u_regs.err_own[ERR_SQ_FULL]),
    .cq_full_i      (cq_full),
    .tab_valid_i    (tab_valid),
    .tab_active_i   (tab_active),
    .code_i         (code),
    .s_llr_i        (s_llr_i),
    .s_llr_ready_i  (s_llr_ready_o),
    .llr_buf_free_i (u_llrin.buf_avail),
    .adm_valid_i    (adm_valid),
    .adm_i          (adm),
    .adm_ready_i    (adm_ready),
    .hd_busy_i      (u_sched.hd_busy_q),
    .done_valid_i   (done_valid),
    .done_i         (done),
    .stat_valid_i   (stat_valid),
    .stat_i         (stat),
    .out_valid_i    (m_out_o.tvalid),
    .out_last_i     (m_out_o.tlast),
    .out_ready_i    (m_out_ready_i),
    .enc_in_valid_i (s_enc_i.tvalid),
    .enc_in_ready_i (s_enc_ready_o),
    .enc_out_valid_i(m_enc_o.tvalid),
    .enc_out_ready_i(m_enc_ready_i)
);

bind dj_sched dj_tb_cover_sched #(
    .LIMIT_W(ITER_W)
) u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .busy_i     (~slot_free),
    .result_i   (result_hit),
    .stop_i     (stop),
    .et_i       ({slot_q[1].et, slot_q[0].et}),
    .limit_i    ({slot_q[1].limit, slot_q[0].limit}),
    .iters_i    ({iters_next[1], iters_next[0]}),
    .synd_slot_i(synd_slot_i),
    .synd_ok_i  (synd_ok_i)
);

bind dj_codetab dj_tb_cover_tab u_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .write_i       (req_write),
    .in_range_i    (req_in_range),
    .busy_i        (req_busy),
    .write_done_i  (write_any),
    .commit_i      (req_commit),
    .ready_i       (tab_req_ready_o),
    .err_i         (tab_rsp_err_o),
    .active_bound_i(ref_q[req_code][!req_bank] != '0)
);

bind dj_cnu dj_tb_cover_cnu #(
    .ROWS_MAX(MAX_MB),
    .LANES   (LANES),
    .MAG_W   (MAG_W),
    .ACC_W   ($bits(acc_t))
) u_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .x_valid_i (x_valid_i && x_approx_i == '0),
    .row_used_i(row_used_x),
    .acc_i     (acc_q)
);
