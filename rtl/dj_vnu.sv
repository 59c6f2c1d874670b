module dj_vnu
  import dj_pkg::*;
#(
    parameter dj_cfg_t CFG = DJ_CFG_SHIP,
    localparam int unsigned LANES = CFG.lanes,
    localparam int unsigned MAX_MB = CFG.max_mb,
    localparam int unsigned MSG_W = CFG.msg_w,
    localparam int unsigned MAG_W = dj_mag_w(CFG)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // APP sum (stage V1), alpha in lane order
    input logic                                    sum_valid_i,
    input logic                                    sum_first_iter_i,
    input logic [  MB_W-1:0]                       sum_mb_i,
    input logic [MAX_MB-1:0][LANES-1:0][MSG_W-1:0] alpha_i,
    input logic [ LANES-1:0][MSG_W-1:0]            lambda_i,

    // beta and decisions (stage V2)
    input logic            dec_valid_i,
    input logic [MB_W-1:0] dec_mb_i,
    input logic [ Z_W-1:0] dec_z_i,
    input logic [ Z_W-1:0] dec_short_lanes_i,

    output logic [MAX_MB-1:0][LANES-1:0][MAG_W-1:0] beta_mag_o,
    output logic [MAX_MB-1:0][LANES-1:0]            beta_sign_o,
    output logic [ LANES-1:0]                       hd_o,

    // flips leave in stage V2 so the syndrome unit can add them up before the pass end
    output logic [LANES-1:0] flip_o
);

  localparam int unsigned APP_W = dj_app_w(CFG);
  localparam int unsigned DIFF_W = APP_W + 1;
  localparam logic [MAG_W-1:0] MAG_MAX = MAG_W'(dj_msg_max(CFG));
  localparam int unsigned SUM_BITS = LANES * (APP_W + 1);
  localparam int unsigned ALPHA_BITS = LANES * MSG_W;
  localparam int unsigned BETA_BITS = LANES * MSG_W;
  localparam int unsigned DEC_BITS = LANES;

  logic [MAX_MB-1:0]                       sum_live;
  logic [MAX_MB-1:0]                       sum_row_used;
  logic [MAX_MB-1:0][LANES-1:0][MSG_W-1:0] alpha_live;
  logic [ LANES-1:0][APP_W-1:0]            app_d;
  logic [ LANES-1:0]                       channel_d;

  // stage V1 registers
  logic [ LANES-1:0][APP_W-1:0]            app_q;
  logic [ LANES-1:0]                       channel_q;
  logic [MAX_MB-1:0][LANES-1:0][MSG_W-1:0] alpha_q;
  logic                                    sum_en;
  logic                                    sum_clk;
  logic [MAX_MB-1:0]                       alpha_en;
  logic [MAX_MB-1:0]                       alpha_clk;

  logic [MAX_MB-1:0]                       dec_row_used;
  logic [ LANES-1:0]                       dec_lane_used;
  logic [ LANES-1:0]                       dec_short;
  logic [MAX_MB-1:0][LANES-1:0][MAG_W-1:0] beta_mag_d;
  logic [MAX_MB-1:0][LANES-1:0]            beta_sign_d;
  logic [ LANES-1:0]                       hd_d;
  logic [ LANES-1:0]                       flip_d;

  // stage V2 registers
  logic [MAX_MB-1:0][LANES-1:0][MAG_W-1:0] beta_mag_q;
  logic [MAX_MB-1:0][LANES-1:0]            beta_sign_q;
  logic [ LANES-1:0]                       hd_q;
  logic [MAX_MB-1:0]                       beta_en;
  logic [MAX_MB-1:0]                       beta_clk;
  logic                                    dec_en;
  logic                                    dec_clk;

  // APP sum
  for (genvar row = 0; row < MAX_MB; row++) begin : g_sum_live
    assign sum_row_used[row] = (MB_W'(row) < sum_mb_i);
    assign sum_live[row]     = sum_row_used[row] && !sum_first_iter_i;
    assign alpha_live[row]   = sum_live[row] ? alpha_i[row] : '0;
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_sum
    logic signed [APP_W-1:0] total;

    always_comb begin
      total = APP_W'(signed'(lambda_i[lane]));
      for (int unsigned row = 0; row < MAX_MB; row++) begin
        total = total + APP_W'(signed'(alpha_live[row][lane]));
      end
    end

    assign app_d[lane]     = total;
    assign channel_d[lane] = lambda_i[lane][MSG_W-1];
  end

  assign sum_en = sum_valid_i;

  dj_clkgate #(
      .BITS(SUM_BITS)
  ) u_sum_gate (
      .clk_i    (clk_i),
      .en_i     (sum_en),
      .test_en_i(test_en_i),
      .clk_o    (sum_clk)
  );

  always_ff @(posedge sum_clk) begin
    app_q     <= app_d;
    channel_q <= channel_d;
  end

  for (genvar row = 0; row < MAX_MB; row++) begin : g_alpha
    assign alpha_en[row] = sum_valid_i && sum_row_used[row];

    dj_clkgate #(
        .BITS(ALPHA_BITS)
    ) u_alpha_gate (
        .clk_i    (clk_i),
        .en_i     (alpha_en[row]),
        .test_en_i(test_en_i),
        .clk_o    (alpha_clk[row])
    );

    logic [LANES-1:0][MSG_W-1:0] alpha_row_q;

    always_ff @(posedge alpha_clk[row]) begin
      alpha_row_q <= alpha_live[row];
    end

    assign alpha_q[row] = alpha_row_q;
  end

  // beta, hard decision and flip
  for (genvar row = 0; row < MAX_MB; row++) begin : g_dec_row_used
    assign dec_row_used[row] = (MB_W'(row) < dec_mb_i);
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_dec_lane
    assign dec_lane_used[lane] = (Z_W'(lane) < dec_z_i);
    assign dec_short[lane]     = (Z_W'(lane) < dec_short_lanes_i);
  end

  for (genvar row = 0; row < MAX_MB; row++) begin : g_beta_row
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      logic [DIFF_W-1:0] diff;
      logic [DIFF_W-1:0] magnitude;

      assign diff = DIFF_W'(signed'(app_q[lane])) - DIFF_W'(signed'(alpha_q[row][lane]));
      assign magnitude = diff[DIFF_W-1] ? -diff : diff;
      assign beta_sign_d[row][lane] = !dec_short[lane] && diff[DIFF_W-1];
      assign beta_mag_d[row][lane] = (dec_short[lane] || magnitude > DIFF_W'(MAG_MAX)) ? MAG_MAX
                                     : magnitude[MAG_W-1:0];
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_decision
    assign hd_d[lane]   = dec_lane_used[lane] && !dec_short[lane] && app_q[lane][APP_W-1];
    assign flip_d[lane] = dec_lane_used[lane] && (hd_d[lane] != channel_q[lane]);
  end

  for (genvar row = 0; row < MAX_MB; row++) begin : g_beta
    assign beta_en[row] = dec_valid_i && dec_row_used[row];

    dj_clkgate #(
        .BITS(BETA_BITS)
    ) u_beta_gate (
        .clk_i    (clk_i),
        .en_i     (beta_en[row]),
        .test_en_i(test_en_i),
        .clk_o    (beta_clk[row])
    );

    logic [LANES-1:0][MAG_W-1:0] beta_mag_row_q;
    logic [LANES-1:0]            beta_sign_row_q;

    always_ff @(posedge beta_clk[row]) begin
      beta_mag_row_q  <= beta_mag_d[row];
      beta_sign_row_q <= beta_sign_d[row];
    end

    assign beta_mag_q[row]  = beta_mag_row_q;
    assign beta_sign_q[row] = beta_sign_row_q;
  end

  assign dec_en = dec_valid_i;

  dj_clkgate #(
      .BITS(DEC_BITS)
  ) u_dec_gate (
      .clk_i    (clk_i),
      .en_i     (dec_en),
      .test_en_i(test_en_i),
      .clk_o    (dec_clk)
  );

  always_ff @(posedge dec_clk) begin
    hd_q <= hd_d;
  end

  assign beta_mag_o  = beta_mag_q;
  assign beta_sign_o = beta_sign_q;
  assign hd_o        = hd_q;
  assign flip_o      = flip_d;

`ifndef SYNTHESIS
  localparam logic [MSG_W-1:0] MSG_MIN_CODE = {1'b1, {(MSG_W - 1) {1'b0}}};

  logic inputs_ok;

  always_comb begin
    inputs_ok = 1'b1;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (lambda_i[lane] == MSG_MIN_CODE) begin
        inputs_ok = 1'b0;
      end
      for (int unsigned row = 0; row < MAX_MB; row++) begin
        if (sum_live[row] && alpha_i[row][lane] == MSG_MIN_CODE) begin
          inputs_ok = 1'b0;
        end
      end
    end
  end

  lambda_and_alpha_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sum_valid_i |-> inputs_ok);

  short_lanes_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dec_valid_i |-> dec_short_lanes_i <= dec_z_i);
`endif

endmodule
