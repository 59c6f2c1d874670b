module dj_part
  import dj_pkg::*;
#(
    parameter dj_cfg_t CFG = DJ_CFG_SHIP,
    parameter int unsigned PART = 0,
    localparam int unsigned LANES = CFG.lanes,
    localparam int unsigned ROWS = dj_rows(CFG),
    localparam int unsigned SHIFT_W = dj_shift_w(CFG),
    localparam int unsigned LLR_WORD_W = CFG.lanes * CFG.msg_w,
    localparam int unsigned MAG_W = dj_mag_w(CFG)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // issue (stage I) and its reads (stage F)
    // the LLR buffer, code slot and bank only address RAMs outside the partition
    /* verilator lint_off UNUSEDSIGNAL */
    input dj_issue_t                               issue_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                    en_i,
    input logic      [       Z_W-1:0]              short_lanes_i,
    input logic      [CFG.max_mb-1:0][SHIFT_W-1:0] shift_i,
    input logic      [LLR_WORD_W-1:0]              llr_i,

    // hard decisions to the output buffers
    output logic                hd_we_o,
    output logic [HD_BUF_W-1:0] hd_buf_o,
    output logic [   COL_W-1:0] hd_col_o,
    output logic [   LANES-1:0] hd_data_o,

    // flips to the syndrome unit
    output logic             flip_valid_o,
    output logic             flip_slot_o,
    output logic             flip_last_o,
    output logic [LANES-1:0] flip_o,

    // pass end exchange
    output logic                       x_valid_o,
    output logic                       x_slot_o,
    output logic                       x_full_o,
    output logic [ROWS-1:0]            sign_o,
    output logic [ROWS-1:0]            parity_o,
    output logic [ROWS-1:0][MAG_W-1:0] min1_o,
    output logic [ROWS-1:0][MAG_W-1:0] min2_o,
    input  logic [ROWS-1:0]            sign_i,

    // row minima over all partitions, full mode
    input logic [ROWS-1:0][MAG_W-1:0] merge_min1_i,
    input logic [ROWS-1:0][MAG_W-1:0] merge_min2_i,
    input logic [ROWS-1:0]            merge_owner_i
);

  localparam int unsigned MAX_MB = CFG.max_mb;
  localparam int unsigned MSG_W = CFG.msg_w;
  localparam int unsigned IDX_W = dj_idx_w(CFG);
  localparam int unsigned LAMBDA_BITS = LANES * MSG_W;
  localparam int unsigned MSG_MAX = dj_msg_max(CFG);

  // pipeline stages after issue
  localparam int unsigned STAGE_R = 0;
  localparam int unsigned STAGE_F = 1;
  localparam int unsigned STAGE_V1 = 2;
  localparam int unsigned STAGE_V2 = 3;
  localparam int unsigned STAGE_B = 4;
  localparam int unsigned STAGE_C = 5;
  localparam int unsigned STAGE_X = 6;
  localparam int unsigned STAGES = 7;
  localparam int unsigned MERGE_STAGES = 2;

  typedef struct packed {
    logic                valid;
    logic                en;
    logic                slot;
    logic [COL_W-1:0]    col;
    logic                first_iter;
    logic                first_col;
    logic                last_col;
    logic [HD_BUF_W-1:0] hd_buf;
    logic [Z_W-1:0]      z;
    logic [MB_W-1:0]     mb;
    logic [K_W-1:0]      k;
    logic                full;
    logic                approx;
    logic [MAG_W-1:0]    offset;
    logic [Z_W-1:0]      short_lanes;
  } ctx_t;

  typedef struct packed {
    logic            valid;
    logic            slot;
    logic [MB_W-1:0] mb;
  } merge_ctx_t;

  ctx_t                                      issue_ctx;
  ctx_t                                      ctx_q          [         STAGES];
  logic [STAGES-1:0]                         stage_live;

  // shifts travel from stage F to the reverse rotate in stage B
  logic [MAX_MB-1:0][    Z_W-1:0]            fwd_shift;
  logic [MAX_MB-1:0][SHIFT_W-1:0]            shift_q        [STAGE_V1:STAGE_B];

  logic [ LANES-1:0][  MSG_W-1:0]            lambda_f_q;
  logic                                      lambda_f_en;
  logic                                      lambda_f_clk;

  // row state and edge signs of the reading slot
  logic [MAX_MB-1:0][  LANES-1:0]            edge_sign;
  logic [MAX_MB-1:0][  LANES-1:0][MAG_W-1:0] state_min1;
  logic [MAX_MB-1:0][  LANES-1:0][MAG_W-1:0] state_min2;
  logic [MAX_MB-1:0][  LANES-1:0][IDX_W-1:0] state_idx;
  logic [MAX_MB-1:0][  LANES-1:0]            state_owner;
  logic [MAX_MB-1:0][  LANES-1:0]            state_sign;

  logic [MAX_MB-1:0][  LANES-1:0][MSG_W-1:0] alpha_row;
  logic [MAX_MB-1:0][  LANES-1:0][MSG_W-1:0] alpha_signed;
  logic [MAX_MB-1:0][  LANES-1:0][MSG_W-1:0] alpha_lane;
  logic [MAX_MB-1:0]                         fwd_en;

  logic [MAX_MB-1:0][  LANES-1:0][MAG_W-1:0] beta_mag_lane;
  logic [MAX_MB-1:0][  LANES-1:0]            beta_sign_lane;
  logic [ LANES-1:0]                         hd_lane;
  logic [ LANES-1:0]                         flip_lane;

  logic [MAX_MB-1:0][  LANES-1:0][  MSG_W:0] rev_in;
  logic [MAX_MB-1:0][  LANES-1:0][  MSG_W:0] rev_out;
  logic [MAX_MB-1:0]                         rev_en;
  logic [MAX_MB-1:0][  LANES-1:0][MAG_W-1:0] beta_mag_row;
  logic [MAX_MB-1:0][  LANES-1:0]            beta_sign_row;
  logic [MAX_MB-1:0][  LANES-1:0]            hd_row;

  // control pipeline
  always_comb begin
    issue_ctx.valid       = issue_i.valid;
    issue_ctx.en          = en_i;
    issue_ctx.slot        = issue_i.slot;
    issue_ctx.col         = issue_i.col;
    issue_ctx.first_iter  = issue_i.first_iter;
    issue_ctx.first_col   = issue_i.first_col;
    issue_ctx.last_col    = issue_i.last_col;
    issue_ctx.hd_buf      = issue_i.hd_buf;
    issue_ctx.z           = issue_i.z;
    issue_ctx.mb          = issue_i.mb;
    issue_ctx.k           = issue_i.k;
    issue_ctx.full        = issue_i.full;
    issue_ctx.approx      = issue_i.approx;
    issue_ctx.offset      = (32'(issue_i.d) >= MSG_MAX) ? MAG_W'(MSG_MAX) : MAG_W'(issue_i.d);
    issue_ctx.short_lanes = short_lanes_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 0; stage < STAGES; stage++) begin
        ctx_q[stage] <= '0;
      end
    end else begin
      ctx_q[STAGE_R].valid <= issue_ctx.valid;
      if (issue_ctx.valid) begin
        ctx_q[STAGE_R] <= issue_ctx;
      end
      for (int unsigned stage = STAGE_F; stage < STAGE_X; stage++) begin
        ctx_q[stage].valid <= ctx_q[stage-1].valid;
        if (ctx_q[stage-1].valid) begin
          ctx_q[stage] <= ctx_q[stage-1];
        end
      end
      // only the last column of a pass reaches the exchange
      ctx_q[STAGE_X].valid <= ctx_q[STAGE_C].valid && ctx_q[STAGE_C].last_col;
      if (ctx_q[STAGE_C].valid && ctx_q[STAGE_C].last_col) begin
        ctx_q[STAGE_X] <= ctx_q[STAGE_C];
      end
    end
  end

  // The stage X flag and offset are loaded once per block row, and each copy drives the offset
  // adders of its own row only. The keep attribute goes on the process of each copy, because
  // synthesis merges equal flops whose cells lack it, whatever the attributes of the variable.
  logic [MAX_MB-1:0]            x_approx_q;
  logic [MAX_MB-1:0][MAG_W-1:0] x_offset_q;
  logic                         x_load;

  assign x_load = ctx_q[STAGE_C].valid && ctx_q[STAGE_C].last_col;

  for (genvar row = 0; row < MAX_MB; row++) begin : g_x_copy
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        x_approx_q[row] <= 1'b0;
        x_offset_q[row] <= '0;
      end else if (x_load) begin
        x_approx_q[row] <= ctx_q[STAGE_C].approx;
        x_offset_q[row] <= ctx_q[STAGE_C].offset;
      end
    end
  end

  // stages M1 and M2 of a full-mode pass end
  merge_ctx_t merge_q[MERGE_STAGES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 0; stage < MERGE_STAGES; stage++) begin
        merge_q[stage] <= '0;
      end
    end else begin
      merge_q[0].valid <= ctx_q[STAGE_X].valid && ctx_q[STAGE_X].full;
      if (ctx_q[STAGE_X].valid && ctx_q[STAGE_X].full) begin
        merge_q[0].slot <= ctx_q[STAGE_X].slot;
        merge_q[0].mb   <= ctx_q[STAGE_X].mb;
      end
      for (int unsigned stage = 1; stage < MERGE_STAGES; stage++) begin
        merge_q[stage].valid <= merge_q[stage-1].valid;
        if (merge_q[stage-1].valid) begin
          merge_q[stage] <= merge_q[stage-1];
        end
      end
    end
  end

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage_live
    assign stage_live[stage] = ctx_q[stage].valid && ctx_q[stage].en;
  end

  // shift amounts, forward rotate by (z - s) mod z
  for (genvar row = 0; row < MAX_MB; row++) begin : g_fwd_shift
    assign fwd_shift[row] = (shift_i[row] == '0) ? '0 : ctx_q[STAGE_F].z - Z_W'(shift_i[row]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = STAGE_V1; stage <= STAGE_B; stage++) begin
        shift_q[stage] <= '0;
      end
    end else begin
      if (stage_live[STAGE_F]) begin
        shift_q[STAGE_V1] <= shift_i;
      end
      for (int unsigned stage = STAGE_V2; stage <= STAGE_B; stage++) begin
        if (stage_live[stage-1]) begin
          shift_q[stage] <= shift_q[stage-1];
        end
      end
    end
  end

  // channel values wait for the APP sum
  assign lambda_f_en = stage_live[STAGE_F];

  dj_clkgate #(
      .BITS(LAMBDA_BITS)
  ) u_lambda_f_gate (
      .clk_i    (clk_i),
      .en_i     (lambda_f_en),
      .test_en_i(test_en_i),
      .clk_o    (lambda_f_clk)
  );

  always_ff @(posedge lambda_f_clk) begin
    lambda_f_q <= llr_i;
  end

  // check-node state, edge signs and accumulators
  dj_cnu #(
      .CFG(CFG)
  ) u_cnu (
      .clk_i         (clk_i),
      .test_en_i     (test_en_i),
      .rst_ni        (rst_ni),
      .sign_rd_en_i  (issue_i.valid && en_i && !issue_i.first_iter),
      .sign_rd_slot_i(issue_i.slot),
      .sign_rd_col_i (issue_i.col),
      .edge_sign_o   (edge_sign),
      .state_slot_i  (ctx_q[STAGE_R].slot),
      .min1_o        (state_min1),
      .min2_o        (state_min2),
      .idx_o         (state_idx),
      .owner_o       (state_owner),
      .total_sign_o  (state_sign),
      .upd_valid_i   (stage_live[STAGE_C]),
      .upd_first_i   (ctx_q[STAGE_C].first_col),
      .upd_approx_i  (ctx_q[STAGE_C].approx),
      .upd_slot_i    (ctx_q[STAGE_C].slot),
      .upd_col_i     (ctx_q[STAGE_C].col),
      .upd_z_i       (ctx_q[STAGE_C].z),
      .upd_mb_i      (ctx_q[STAGE_C].mb),
      .beta_mag_i    (beta_mag_row),
      .beta_sign_i   (beta_sign_row),
      .hd_i          (hd_row),
      .x_valid_i     (ctx_q[STAGE_X].valid),
      .x_slot_i      (ctx_q[STAGE_X].slot),
      .x_mb_i        (ctx_q[STAGE_X].mb),
      .x_full_i      (ctx_q[STAGE_X].full),
      .x_approx_i    (x_approx_q),
      .x_offset_i    (x_offset_q),
      .x_sign_o      (sign_o),
      .x_parity_o    (parity_o),
      .x_min1_o      (min1_o),
      .x_min2_o      (min2_o),
      .sign_total_i  (sign_i),
      .merge_valid_i (merge_q[MERGE_STAGES-1].valid),
      .merge_slot_i  (merge_q[MERGE_STAGES-1].slot),
      .merge_mb_i    (merge_q[MERGE_STAGES-1].mb),
      .merge_min1_i  (merge_min1_i),
      .merge_min2_i  (merge_min2_i),
      .merge_owner_i (merge_owner_i)
  );

  // alpha in row order
  dj_agen #(
      .CFG(CFG)
  ) u_agen (
      .clk_i       (clk_i),
      .test_en_i   (test_en_i),
      .rst_ni      (rst_ni),
      .valid_i     (stage_live[STAGE_R] && !ctx_q[STAGE_R].first_iter),
      .col_i       (ctx_q[STAGE_R].col),
      .k_i         (ctx_q[STAGE_R].k),
      .full_i      (ctx_q[STAGE_R].full),
      .z_i         (ctx_q[STAGE_R].z),
      .mb_i        (ctx_q[STAGE_R].mb),
      .min1_i      (state_min1),
      .min2_i      (state_min2),
      .idx_i       (state_idx),
      .owner_i     (state_owner),
      .total_sign_i(state_sign),
      .alpha_o     (alpha_row)
  );

  // The edge signs arrive in stage F, a cycle after alpha is formed, so alpha is negated there.
  for (genvar row = 0; row < MAX_MB; row++) begin : g_edge_sign
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assign alpha_signed[row][lane] = edge_sign[row][lane] ? -alpha_row[row][lane]
                                                            : alpha_row[row][lane];
    end
  end

  // forward rotate, row r of block row i meets lane (r + s) mod z
  for (genvar row = 0; row < MAX_MB; row++) begin : g_fwd
    assign fwd_en[row] = stage_live[STAGE_F] && !ctx_q[STAGE_F].first_iter
                         && (MB_W'(row) < ctx_q[STAGE_F].mb);

    dj_shift #(
        .CFG   (CFG),
        .LANE_W(MSG_W)
    ) u_fwd_shift (
        .clk_i  (clk_i),
        .test_en_i(test_en_i),
        .en_i   (fwd_en[row]),
        .z_i    (ctx_q[STAGE_F].z),
        .shift_i(fwd_shift[row]),
        .data_i (alpha_signed[row]),
        .data_o (alpha_lane[row])
    );
  end

  // variable nodes
  dj_vnu #(
      .CFG(CFG)
  ) u_vnu (
      .clk_i            (clk_i),
      .test_en_i        (test_en_i),
      .rst_ni           (rst_ni),
      .sum_valid_i      (stage_live[STAGE_V1]),
      .sum_first_iter_i (ctx_q[STAGE_V1].first_iter),
      .sum_mb_i         (ctx_q[STAGE_V1].mb),
      .alpha_i          (alpha_lane),
      .lambda_i         (lambda_f_q),
      .dec_valid_i      (stage_live[STAGE_V2]),
      .dec_mb_i         (ctx_q[STAGE_V2].mb),
      .dec_z_i          (ctx_q[STAGE_V2].z),
      .dec_short_lanes_i(ctx_q[STAGE_V2].short_lanes),
      .beta_mag_o       (beta_mag_lane),
      .beta_sign_o      (beta_sign_lane),
      .hd_o             (hd_lane),
      .flip_o           (flip_lane)
  );

  // reverse rotate of beta and the hard decision
  for (genvar row = 0; row < MAX_MB; row++) begin : g_rev
    assign rev_en[row] = stage_live[STAGE_B] && (MB_W'(row) < ctx_q[STAGE_B].mb);

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assign rev_in[row][lane] = {
        hd_lane[lane], beta_sign_lane[row][lane], beta_mag_lane[row][lane]
      };
      assign hd_row[row][lane] = rev_out[row][lane][MSG_W];
      assign beta_sign_row[row][lane] = rev_out[row][lane][MSG_W-1];
      assign beta_mag_row[row][lane] = rev_out[row][lane][MAG_W-1:0];
    end

    dj_shift #(
        .CFG   (CFG),
        .LANE_W(MSG_W + 1)
    ) u_rev_shift (
        .clk_i  (clk_i),
        .test_en_i(test_en_i),
        .en_i   (rev_en[row]),
        .z_i    (ctx_q[STAGE_B].z),
        .shift_i(Z_W'(shift_q[STAGE_B][row])),
        .data_i (rev_in[row]),
        .data_o (rev_out[row])
    );
  end

  // flips in stage V2, hard decisions written in stage B
  assign flip_valid_o = stage_live[STAGE_V2];
  assign flip_slot_o  = ctx_q[STAGE_V2].slot;
  assign flip_last_o  = ctx_q[STAGE_V2].last_col;
  assign flip_o       = flip_lane;

  assign hd_we_o      = stage_live[STAGE_B];
  assign hd_buf_o     = ctx_q[STAGE_B].hd_buf;
  assign hd_col_o     = ctx_q[STAGE_B].col;
  assign hd_data_o    = hd_lane;

  assign x_valid_o    = ctx_q[STAGE_X].valid;
  assign x_slot_o     = ctx_q[STAGE_X].slot;
  assign x_full_o     = ctx_q[STAGE_X].full;

`ifndef SYNTHESIS
  logic [1:0] load_pending;

  always_comb begin
    load_pending = '0;
    for (int unsigned stage = 0; stage < STAGES; stage++) begin
      if (ctx_q[stage].valid && ctx_q[stage].last_col) begin
        load_pending[ctx_q[stage].slot] = 1'b1;
      end
    end
    // merged minima load at the end of the last merge stage, in time for an issue in that cycle
    for (int unsigned stage = 0; stage < MERGE_STAGES - 1; stage++) begin
      if (merge_q[stage].valid) begin
        load_pending[merge_q[stage].slot] = 1'b1;
      end
    end
  end

  no_issue_before_state_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_i.valid |-> !load_pending[issue_i.slot]);

  pass_starts_at_slot_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_i.valid && issue_i.first_col |-> issue_i.col == '0 && en_i
                   && !issue_i.last_col);

  pass_columns_consecutive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_i.valid && !issue_i.first_col |-> ctx_q[STAGE_R].valid
                   && !ctx_q[STAGE_R].last_col && ctx_q[STAGE_R].slot == issue_i.slot
                   && issue_i.col == ctx_q[STAGE_R].col + COL_W'(1));

  pass_not_interrupted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ctx_q[STAGE_R].valid && !ctx_q[STAGE_R].last_col |-> issue_i.valid
                   && !issue_i.first_col);

  partition_zero_always_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i.valid && PART == 0 |-> en_i);

  for (genvar row = 0; row < MAX_MB; row++) begin : g_x_copy_check
    x_copy_matches_context :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     x_approx_q[row] == ctx_q[STAGE_X].approx
                     && x_offset_q[row] == ctx_q[STAGE_X].offset);
  end

  exchange_after_last_column :
  assert property (@(posedge clk_i) disable iff (!rst_ni) x_valid_o |-> $past(
      issue_i.valid && issue_i.last_col, STAGES
  ) && x_slot_o == $past(
      issue_i.slot, STAGES
  ));

  quiet_when_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(|stage_live) |-> !(|fwd_en) && !(|rev_en) && !lambda_f_en
                   && !hd_we_o && !flip_valid_o);
`endif

endmodule
