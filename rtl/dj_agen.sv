module dj_agen
  import dj_pkg::*;
#(
    parameter dj_cfg_t CFG = DJ_CFG_SHIP,
    localparam int unsigned LANES = CFG.lanes,
    localparam int unsigned MAX_MB = CFG.max_mb,
    localparam int unsigned MSG_W = CFG.msg_w,
    localparam int unsigned MAG_W = dj_mag_w(CFG),
    localparam int unsigned IDX_W = dj_idx_w(CFG)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    input logic             valid_i,
    input logic [COL_W-1:0] col_i,
    input logic [  K_W-1:0] k_i,
    input logic             full_i,
    input logic [  Z_W-1:0] z_i,
    input logic [ MB_W-1:0] mb_i,

    input logic [MAX_MB-1:0][LANES-1:0][MAG_W-1:0] min1_i,
    input logic [MAX_MB-1:0][LANES-1:0][MAG_W-1:0] min2_i,
    input logic [MAX_MB-1:0][LANES-1:0][IDX_W-1:0] idx_i,
    input logic [MAX_MB-1:0][LANES-1:0]            owner_i,
    input logic [MAX_MB-1:0][LANES-1:0]            total_sign_i,

    output logic [MAX_MB-1:0][LANES-1:0][MSG_W-1:0] alpha_o
);

  localparam int unsigned PROD_W = MAG_W + K_W;
  localparam int unsigned ALPHA_BITS = LANES * MSG_W;

  logic [MAX_MB-1:0][LANES-1:0][PROD_W-1:0] product;
  logic [MAX_MB-1:0][LANES-1:0][ MSG_W-1:0] alpha_d;
  logic [MAX_MB-1:0][LANES-1:0][ MSG_W-1:0] alpha_q;
  logic [MAX_MB-1:0]                        row_used;
  logic [ LANES-1:0]                        lane_used;
  logic [MAX_MB-1:0]                        alpha_en;
  logic [MAX_MB-1:0]                        alpha_clk;

  for (genvar row = 0; row < MAX_MB; row++) begin : g_row_used
    assign row_used[row] = (MB_W'(row) < mb_i);
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_used
    assign lane_used[lane] = (Z_W'(lane) < z_i);
  end

  // magnitude select, scale by k/8, row sign
  for (genvar row = 0; row < MAX_MB; row++) begin : g_edge_row
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      logic             take_min2;
      logic [MAG_W-1:0] magnitude;
      logic [MSG_W-1:0] scaled;

      assign take_min2 = (idx_i[row][lane] == col_i[IDX_W-1:0]) && (!full_i || owner_i[row][lane]);
      assign magnitude = take_min2 ? min2_i[row][lane] : min1_i[row][lane];
      assign product[row][lane] = PROD_W'(magnitude) * PROD_W'(k_i) + PROD_W'(4);
      assign scaled = {1'b0, product[row][lane][3+:MAG_W]};
      assign alpha_d[row][lane] = !lane_used[lane] ? '0 : total_sign_i[row][lane] ? -scaled : scaled;
    end
  end

  // alpha register, one group per block row
  for (genvar row = 0; row < MAX_MB; row++) begin : g_alpha
    assign alpha_en[row] = valid_i && row_used[row];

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
      alpha_row_q <= alpha_d[row];
    end

    assign alpha_q[row] = alpha_row_q;
  end

  assign alpha_o = alpha_q;

`ifndef SYNTHESIS
  logic alpha_ok;

  // the scaled magnitude fits and the most negative code never appears
  always_comb begin
    alpha_ok = 1'b1;
    for (int unsigned row = 0; row < MAX_MB; row++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (row_used[row] && product[row][lane][PROD_W-1:3+MAG_W] != '0) begin
          alpha_ok = 1'b0;
        end
        if (row_used[row] && alpha_d[row][lane] == {1'b1, {(MSG_W - 1) {1'b0}}}) begin
          alpha_ok = 1'b0;
        end
      end
    end
  end

  alpha_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> alpha_ok);

  scale_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_i |-> k_i >= K_W'(1) && k_i <= K_W'(8));

  index_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> 32'(col_i) < dj_col_slots(
      CFG
  ));
`endif

endmodule
