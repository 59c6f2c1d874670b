module dj_sched
  import dj_pkg::*;
#(
    parameter dj_cfg_t CFG = DJ_CFG_SHIP
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               frame_valid_i,
    input  dj_frame_t                          frame_i,
    output logic                               frame_ready_o,
    input  dj_code_t                           code_i        [CFG.codes][2],
    output logic                               llr_free_o,
    output logic      [LLR_BUF_W-1:0]          llr_free_buf_o,
    output logic                               adm_valid_o,
    output dj_adm_t                            adm_o,
    input  logic                               adm_ready_i,
    input  logic                               hd_free_i,
    input  logic      [ HD_BUF_W-1:0]          hd_free_buf_i,
    output dj_issue_t                          issue_o,
    output logic      [CFG.parts-1:0]          part_en_o,
    output logic      [CFG.parts-1:0][Z_W-1:0] short_lanes_o,
    input  logic                               synd_valid_i,
    input  logic                               synd_slot_i,
    input  logic                               synd_ok_i,
    input  logic      [   FLIP_W-1:0]          synd_flips_i,
    output logic                               done_valid_o,
    output dj_done_t                           done_o,
    output logic                               idle_o
);

  localparam int unsigned PARTS = CFG.parts;
  localparam int unsigned PART_SHIFT = $clog2(PARTS);
  localparam int unsigned SLOTS = 2;
  localparam int unsigned HD_BUFS = CFG.hd_bufs;
  localparam int unsigned HD_INDEX_W = dj_clog2(HD_BUFS);
  localparam int unsigned POS_W = COL_W + PART_SHIFT + 1;
  localparam int unsigned STEP_W = Z_W + PART_SHIFT;
  localparam int unsigned REM_W = NSHORT_W + 2;

  typedef enum logic [1:0] {
    SLOT_IDLE,
    SLOT_READY,
    SLOT_ISSUE,
    SLOT_WAIT
  } slot_state_e;

  typedef struct packed {
    logic [SLOT_W-1:0]    code;
    logic                 bank;
    logic [ITER_W-1:0]    limit;
    logic                 full;
    logic                 approx;
    logic                 et;
    logic [LLR_BUF_W-1:0] llr_buf;
    logic [HD_BUF_W-1:0]  hd_buf;
    logic [Z_W-1:0]       z;
    logic [MB_W-1:0]      mb;
    logic [NB_W-1:0]      nb;
    logic [NB_W-1:0]      kb;
    logic [K_W-1:0]       k;
    logic [D_W-1:0]       d;
    logic [Z_W-1:0]       kept;
    logic [NSHORT_W-1:0]  n_short;
    logic [COL_W-1:0]     last_col;
    logic [ITER_W-1:0]    iters;
  } slot_t;

  // slots
  slot_state_e                          state_q         [SLOTS];
  slot_state_e                          state_d         [SLOTS];
  slot_t                                slot_q          [SLOTS];
  slot_t                                slot_d          [SLOTS];
  logic        [    SLOTS-1:0]          slot_free;
  logic                                 admit_slot;
  logic        [    SLOTS-1:0]          result_hit;
  logic        [    SLOTS-1:0]          stop;
  logic        [    SLOTS-1:0]          ready_now;
  logic        [   ITER_W-1:0]          iters_next      [SLOTS];

  // each use takes only some fields of the code parameters and of the slot context
  /* verilator lint_off UNUSEDSIGNAL */
  dj_code_t                             head_code;
  slot_t                                issue_ctx;
  /* verilator lint_on UNUSEDSIGNAL */

  // admission
  logic        [     NB_W-1:0]          head_passes;
  slot_t                                head_slot;
  logic                                 admit;

  // hard-decision buffers
  logic        [  HD_BUFS-1:0]          hd_busy_q;
  logic        [  HD_BUFS-1:0]          hd_busy_d;
  logic                                 hd_next_valid_q;
  logic                                 hd_next_valid_d;
  logic        [ HD_BUF_W-1:0]          hd_next_q;
  logic        [ HD_BUF_W-1:0]          hd_next_d;
  logic                                 hd_spare;
  logic        [ HD_BUF_W-1:0]          hd_spare_buf;

  // issue
  dj_issue_t                            issue_q;
  dj_issue_t                            issue_d;
  logic        [    PARTS-1:0]          part_en_q;
  logic        [    PARTS-1:0]          part_en_d;
  logic        [    PARTS-1:0][Z_W-1:0] short_lanes_q;
  logic        [    PARTS-1:0][Z_W-1:0] short_lanes_d;
  logic        [ NSHORT_W-1:0]          short_rem_q;
  logic        [ NSHORT_W-1:0]          short_rem_d;
  logic                                 pass_continues;
  logic                                 start;
  logic                                 start_slot;
  logic                                 last_slot_q;
  logic                                 issue_slot;
  logic        [    COL_W-1:0]          next_col;
  logic        [   STEP_W-1:0]          short_step;

  // results
  logic                                 finish;
  logic                                 done_valid_q;
  dj_done_t                             done_q;
  logic                                 llr_free_q;
  logic        [LLR_BUF_W-1:0]          llr_free_buf_q;

  // head of the intake
  assign head_code   = code_i[frame_i.job.code][frame_i.job.bank];
  assign head_passes = NB_W'((head_code.nb + NB_W'(PARTS - 1)) >> PART_SHIFT);

  always_comb begin
    head_slot          = '0;
    head_slot.code     = frame_i.job.code;
    head_slot.bank     = frame_i.job.bank;
    head_slot.limit    = frame_i.job.limit;
    head_slot.full     = frame_i.job.full;
    head_slot.approx   = frame_i.job.approx;
    head_slot.et       = frame_i.job.et;
    head_slot.llr_buf  = frame_i.llr_buf;
    head_slot.hd_buf   = hd_next_q;
    head_slot.z        = head_code.z;
    head_slot.mb       = head_code.mb;
    head_slot.nb       = head_code.nb;
    head_slot.kb       = head_code.nb - NB_W'(head_code.mb);
    head_slot.k        = frame_i.job.full ? head_code.k_full : head_code.k_split;
    head_slot.d        = frame_i.job.full ? head_code.d_full : head_code.d_split;
    head_slot.kept     = head_code.z - Z_W'(head_code.n_punct);
    head_slot.n_short  = head_code.n_short;
    head_slot.last_col = COL_W'(head_passes - 1'b1);
  end

  // admission
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_free
    assign slot_free[slot] = (state_q[slot] == SLOT_IDLE);
  end

  assign admit_slot = !slot_free[0];

  // A decodable head needs a slot and a reserved buffer. The reservation only changes when it is
  // taken, so the record stays stable while dj_out holds off.
  assign adm_valid_o = frame_valid_i && (frame_i.job.reject || ((|slot_free) && hd_next_valid_q));
  assign frame_ready_o = adm_valid_o && adm_ready_i;
  assign admit = frame_ready_o && !frame_i.job.reject;

  always_comb begin
    adm_o             = '0;
    adm_o.job         = frame_i.job;
    adm_o.hd_buf      = frame_i.job.reject ? '0 : hd_next_q;
    adm_o.short_frame = frame_i.short_frame;
    adm_o.long_frame  = frame_i.long_frame;
  end

  // hard-decision buffer pool
  always_comb begin
    hd_spare     = 1'b0;
    hd_spare_buf = '0;
    for (int buffer = HD_BUFS - 1; buffer >= 0; buffer--) begin
      if (!hd_busy_q[buffer]) begin
        hd_spare     = 1'b1;
        hd_spare_buf = HD_BUF_W'(buffer);
      end
    end
  end

  always_comb begin
    hd_busy_d       = hd_busy_q;
    hd_next_valid_d = hd_next_valid_q;
    hd_next_d       = hd_next_q;
    if (hd_free_i && (32'(hd_free_buf_i) < HD_BUFS)) begin
      hd_busy_d[HD_INDEX_W'(hd_free_buf_i)] = 1'b0;
    end
    if (admit) begin
      hd_next_valid_d = 1'b0;
    end
    if ((!hd_next_valid_q || admit) && hd_spare) begin
      hd_busy_d[HD_INDEX_W'(hd_spare_buf)] = 1'b1;
      hd_next_valid_d                      = 1'b1;
      hd_next_d                            = hd_spare_buf;
    end
  end

  // results and termination
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_result
    assign result_hit[slot] = synd_valid_i && (synd_slot_i == slot) && (state_q[slot] == SLOT_WAIT);
    assign iters_next[slot] = slot_q[slot].iters + 1'b1;
    assign stop[slot] = (slot_q[slot].et && synd_ok_i) || (iters_next[slot] >= slot_q[slot].limit);
    assign ready_now[slot] = (state_q[slot] == SLOT_READY) || (result_hit[slot] && !stop[slot]);
  end

  assign finish = |(result_hit & stop);

  // pass selection
  assign pass_continues = issue_q.valid && !issue_q.last_col;
  assign start = !pass_continues && (|ready_now);
  assign start_slot = (&ready_now) ? !last_slot_q : ready_now[1];
  assign issue_slot = pass_continues ? issue_q.slot : start_slot;
  assign issue_ctx = slot_q[issue_slot];
  assign next_col = pass_continues ? issue_q.col + 1'b1 : '0;
  assign short_step = STEP_W'(issue_ctx.kept) << PART_SHIFT;

  always_comb begin
    issue_d = '0;
    if (pass_continues || start) begin
      issue_d.valid = 1'b1;
      issue_d.slot = issue_slot;
      issue_d.col = next_col;
      issue_d.first_iter = pass_continues ? issue_q.first_iter
                                          : (state_q[issue_slot] == SLOT_READY)
                                            && (issue_ctx.iters == '0);
      issue_d.first_col = !pass_continues;
      issue_d.last_col = (next_col == issue_ctx.last_col);
      issue_d.llr_buf = issue_ctx.llr_buf;
      issue_d.hd_buf = issue_ctx.hd_buf;
      issue_d.code = issue_ctx.code;
      issue_d.bank = issue_ctx.bank;
      issue_d.z = issue_ctx.z;
      issue_d.mb = issue_ctx.mb;
      issue_d.k = issue_ctx.k;
      issue_d.full = issue_ctx.full;
      issue_d.approx = issue_ctx.approx;
      issue_d.d = issue_ctx.d;
    end
  end

  // shortened bits still to place at the first block column of the next column slot
  always_comb begin
    if (!pass_continues) begin
      short_rem_d = issue_ctx.n_short;
    end else if (REM_W'(short_rem_q) > REM_W'(short_step)) begin
      short_rem_d = short_rem_q - NSHORT_W'(short_step);
    end else begin
      short_rem_d = '0;
    end
  end

  // partition enables and shortened lanes
  always_comb begin
    part_en_d     = '0;
    short_lanes_d = '0;
    for (int unsigned part = 0; part < PARTS; part++) begin
      logic [POS_W-1:0] column;
      logic signed [REM_W-1:0] remaining;
      column = (POS_W'(next_col) << PART_SHIFT) + POS_W'(part);
      remaining = $signed(REM_W'(short_rem_d)) - $signed(REM_W'(issue_ctx.kept) * REM_W'(part));
      if (issue_d.valid && column < POS_W'(issue_ctx.nb)) begin
        part_en_d[part] = 1'b1;
      end
      if (issue_d.valid && column < POS_W'(issue_ctx.kb) && remaining > 0) begin
        if (remaining >= $signed(REM_W'(issue_ctx.kept))) begin
          short_lanes_d[part] = issue_ctx.kept;
        end else begin
          short_lanes_d[part] = Z_W'(remaining);
        end
      end
    end
  end

  // slot state
  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      state_d[slot] = state_q[slot];
      slot_d[slot]  = slot_q[slot];
      unique case (state_q[slot])
        SLOT_IDLE: begin
          if (admit && admit_slot == slot[0]) begin
            state_d[slot] = SLOT_READY;
            slot_d[slot]  = head_slot;
          end
        end
        SLOT_READY: begin
          if (start && start_slot == slot[0]) begin
            state_d[slot] = SLOT_ISSUE;
          end
        end
        SLOT_ISSUE: begin
          if (issue_q.valid && issue_q.last_col && issue_q.slot == slot[0]) begin
            state_d[slot] = SLOT_WAIT;
          end
        end
        SLOT_WAIT: begin
          if (result_hit[slot]) begin
            slot_d[slot].iters = iters_next[slot];
            if (stop[slot]) begin
              state_d[slot] = SLOT_IDLE;
            end else if (start && start_slot == slot[0]) begin
              state_d[slot] = SLOT_ISSUE;
            end else begin
              state_d[slot] = SLOT_READY;
            end
          end
        end
        default: state_d[slot] = SLOT_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        state_q[slot] <= SLOT_IDLE;
        slot_q[slot]  <= '0;
      end
      hd_busy_q       <= '0;
      hd_next_valid_q <= 1'b0;
      hd_next_q       <= '0;
      issue_q         <= '0;
      part_en_q       <= '0;
      short_lanes_q   <= '0;
      short_rem_q     <= '0;
      last_slot_q     <= 1'b1;
      done_valid_q    <= 1'b0;
      done_q          <= '0;
      llr_free_q      <= 1'b0;
      llr_free_buf_q  <= '0;
    end else begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        state_q[slot] <= state_d[slot];
        slot_q[slot]  <= slot_d[slot];
      end
      hd_busy_q       <= hd_busy_d;
      hd_next_valid_q <= hd_next_valid_d;
      hd_next_q       <= hd_next_d;
      issue_q         <= issue_d;
      part_en_q       <= part_en_d;
      short_lanes_q   <= short_lanes_d;
      if (issue_d.valid) begin
        short_rem_q <= short_rem_d;
      end
      if (start) begin
        last_slot_q <= start_slot;
      end
      done_valid_q <= finish;
      llr_free_q   <= finish;
      if (finish) begin
        done_q.hd_buf  <= slot_q[synd_slot_i].hd_buf;
        done_q.iters   <= iters_next[synd_slot_i];
        done_q.pass    <= synd_ok_i;
        done_q.flips   <= synd_flips_i;
        llr_free_buf_q <= slot_q[synd_slot_i].llr_buf;
      end
    end
  end

  assign issue_o        = issue_q;
  assign part_en_o      = part_en_q;
  assign short_lanes_o  = short_lanes_q;
  assign done_valid_o   = done_valid_q;
  assign done_o         = done_q;
  assign llr_free_o     = llr_free_q;
  assign llr_free_buf_o = llr_free_buf_q;
  assign idle_o         = (&slot_free) && !frame_valid_i && !done_valid_q && !llr_free_q;

`ifndef SYNTHESIS
  localparam int unsigned LLR_BUFS = 1 << LLR_BUF_W;
  localparam int unsigned JOB_SLACK = 16;
  localparam int unsigned PASS_SLACK = 10;

  logic        [   SLOTS-1:0] outstanding_q;
  logic        [   SLOTS-1:0] overtaken_q;
  logic        [LLR_BUFS-1:0] llr_owned_q;
  int unsigned                elapsed_q         [SLOTS];
  int unsigned                budget_q          [SLOTS];
  int unsigned                partner_q         [SLOTS];
  int unsigned                passes            [SLOTS];
  int unsigned                partner_now       [SLOTS];
  int unsigned                bound_now         [SLOTS];
  logic        [   SLOTS-1:0] slot_active;
  dj_issue_t                  issue_prev_q;
  dj_issue_t                  issue_fields;
  dj_issue_t                  issue_prev_fields;
  logic                       adm_stall_q;
  dj_adm_t                    adm_prev_q;
  logic                       frame_stall_q;
  dj_frame_t                  frame_prev_q;

  // fields that stay constant over a pass
  function automatic dj_issue_t pass_fields(input dj_issue_t issue);
    dj_issue_t fields;
    fields           = issue;
    fields.col       = '0;
    fields.first_col = 1'b0;
    fields.last_col  = 1'b0;
    return fields;
  endfunction

  assign issue_fields      = pass_fields(issue_o);
  assign issue_prev_fields = pass_fields(issue_prev_q);

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_track
    assign slot_active[slot] = (state_q[slot] != SLOT_IDLE);
    assign passes[slot] = 32'(slot_q[slot].last_col) + 1;
    assign partner_now[slot] = slot_active[1-slot] ? passes[1-slot] : 0;
    assign bound_now[slot] = budget_q[slot] + passes[slot] + PASS_SLACK
        + ((partner_q[slot] > partner_now[slot]) ? partner_q[slot] : partner_now[slot]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        outstanding_q[slot] <= 1'b0;
        overtaken_q[slot]   <= 1'b0;
        elapsed_q[slot]     <= 0;
        budget_q[slot]      <= 0;
        partner_q[slot]     <= 0;
      end else begin
        if (issue_o.valid && issue_o.last_col && issue_o.slot == slot[0]) begin
          outstanding_q[slot] <= 1'b1;
        end else if (synd_valid_i && synd_slot_i == slot[0]) begin
          outstanding_q[slot] <= 1'b0;
        end

        if (start && start_slot == slot[0] || !slot_active[slot]) begin
          overtaken_q[slot] <= 1'b0;
        end else if (start && ready_now[slot]) begin
          overtaken_q[slot] <= 1'b1;
        end

        // latency budget, one charge per iteration
        elapsed_q[slot] <= elapsed_q[slot] + 1;
        if (partner_now[slot] > partner_q[slot]) begin
          partner_q[slot] <= partner_now[slot];
        end
        if (admit && admit_slot == slot[0]) begin
          elapsed_q[slot] <= 0;
          budget_q[slot]  <= JOB_SLACK;
          partner_q[slot] <= partner_now[slot];
        end else if (result_hit[slot]) begin
          budget_q[slot]  <= bound_now[slot];
          partner_q[slot] <= partner_now[slot];
        end
      end
    end

    job_within_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        result_hit[slot] && stop[slot] |-> elapsed_q[slot] + 1 <= bound_now[slot]);

    no_double_overtake :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        start && start_slot != slot[0] |-> !overtaken_q[slot]);

    slot_buffer_reserved :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slot_active[slot] |-> hd_busy_q[HD_INDEX_W'(slot_q[slot].hd_buf)]
                              && !(hd_next_valid_q && hd_next_q == slot_q[slot].hd_buf));

    slot_llr_owned :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slot_active[slot] |-> llr_owned_q[slot_q[slot].llr_buf]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      llr_owned_q   <= '0;
      issue_prev_q  <= '0;
      adm_stall_q   <= 1'b0;
      adm_prev_q    <= '0;
      frame_stall_q <= 1'b0;
      frame_prev_q  <= '0;
    end else begin
      issue_prev_q  <= issue_o;
      adm_stall_q   <= adm_valid_o && !adm_ready_i;
      adm_prev_q    <= adm_o;
      frame_stall_q <= frame_valid_i && !frame_ready_o;
      frame_prev_q  <= frame_i;
      if (llr_free_o) begin
        llr_owned_q[llr_free_buf_o] <= 1'b0;
      end
      if (admit) begin
        llr_owned_q[frame_i.llr_buf] <= 1'b1;
      end
    end
  end

  initial assert (PARTS == (1 << PART_SHIFT));
  initial assert (HD_BUFS <= (1 << HD_BUF_W));

  // issue rule
  issue_not_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_o.valid && issue_o.first_col |-> !outstanding_q[issue_o.slot]);

  result_only_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      synd_valid_i |-> outstanding_q[synd_slot_i] && state_q[synd_slot_i] == SLOT_WAIT);

  one_slot_issuing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {state_q[1] == SLOT_ISSUE, state_q[0] == SLOT_ISSUE}
  ));

  issue_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_o.valid |-> state_q[issue_o.slot] == SLOT_ISSUE);

  idle_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !issue_o.valid |-> part_en_o == '0 && short_lanes_o == '0
                         && state_q[0] != SLOT_ISSUE && state_q[1] != SLOT_ISSUE);

  idle_no_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_o |-> !issue_o.valid);

  // contiguous pass
  pass_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_prev_q.valid && !issue_prev_q.last_col |-> issue_o.valid && !issue_o.first_col
          && issue_o.col == issue_prev_q.col + 1'b1 && issue_fields == issue_prev_fields);

  first_col_is_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_o.valid |-> issue_o.first_col == (issue_o.col == '0));

  first_partition_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_o.valid |-> part_en_o[0]);

  // admission order and handshakes
  admission_takes_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (adm_valid_o && adm_ready_i) == (frame_valid_i && frame_ready_o));

  admission_record_is_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) adm_valid_o |-> adm_o.job == frame_i.job);

  admission_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      admit |-> frame_i.job.limit != '0 && 32'(head_code.nb) >= 2 * PARTS);

  adm_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adm_stall_q |-> adm_valid_o && adm_o == adm_prev_q);

  frame_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      frame_stall_q |-> frame_valid_i && frame_i == frame_prev_q);

  // buffer and slot ownership
  slots_own_distinct_buffers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_active == '1 |-> slot_q[0].hd_buf != slot_q[1].hd_buf
                            && slot_q[0].llr_buf != slot_q[1].llr_buf);

  admit_into_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      admit |-> slot_free[admit_slot] && hd_next_valid_q && !llr_owned_q[frame_i.llr_buf]);

  hd_free_owned_by_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hd_free_i |-> hd_busy_q[HD_INDEX_W'(hd_free_buf_i)]
                    && !(hd_next_valid_q && hd_next_q == hd_free_buf_i)
                    && !(slot_active[0] && slot_q[0].hd_buf == hd_free_buf_i)
                    && !(slot_active[1] && slot_q[1].hd_buf == hd_free_buf_i));

  hd_free_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hd_free_i |-> 32'(hd_free_buf_i) < HD_BUFS);

  llr_free_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      llr_free_o |-> llr_owned_q[llr_free_buf_o]
                     && !(slot_active[0] && slot_q[0].llr_buf == llr_free_buf_o)
                     && !(slot_active[1] && slot_q[1].llr_buf == llr_free_buf_o));

  llr_free_with_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) llr_free_o == done_valid_o);
`endif

endmodule
