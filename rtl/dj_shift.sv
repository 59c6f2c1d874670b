module dj_shift
  import dj_pkg::*;
#(
    parameter dj_cfg_t CFG = DJ_CFG_SHIP,
    parameter int unsigned LANE_W = 1
) (
    input  logic                             clk_i,
    input  logic                             test_en_i,
    input  logic                             en_i,
    input  logic [      Z_W-1:0]             z_i,
    input  logic [      Z_W-1:0]             shift_i,
    input  logic [CFG.lanes-1:0][LANE_W-1:0] data_i,
    output logic [CFG.lanes-1:0][LANE_W-1:0] data_o
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned STAGES = dj_clog2(LANES + 1);
  localparam int unsigned BITS = LANES * LANE_W;

  typedef logic [LANES-1:0][LANE_W-1:0] word_t;

  logic  [LANES-1:0] lane_used;
  logic  [  Z_W-1:0] wrap;
  word_t             masked;
  word_t             down      [STAGES+1];
  word_t             up        [STAGES+1];
  word_t             rotated;
  logic              clk_gated;
  word_t             data_q;

  // lanes below z
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign lane_used[lane] = (Z_W'(lane) < z_i);
    assign masked[lane]    = lane_used[lane] ? data_i[lane] : '0;
    assign rotated[lane]   = lane_used[lane] ? (down[STAGES][lane] | up[STAGES][lane]) : '0;
  end

  // Input lanes at or above z are cleared first, so neither shifter can carry them into the
  // circulant. The rotate is then the OR of a down shift by s and an up shift by z - s.
  assign wrap    = z_i - shift_i;
  assign down[0] = masked;
  assign up[0]   = masked;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    localparam int unsigned STEP_BITS = (1 << stage) * LANE_W;

    // with a power-of-two lane count the top stage moves every lane out, so it only clears
    if (STEP_BITS < BITS) begin : g_move
      assign down[stage+1] = shift_i[stage] ? (down[stage] >> STEP_BITS) : down[stage];
      assign up[stage+1]   = wrap[stage] ? (up[stage] << STEP_BITS) : up[stage];
    end else begin : g_clear
      assign down[stage+1] = shift_i[stage] ? '0 : down[stage];
      assign up[stage+1]   = wrap[stage] ? '0 : up[stage];
    end
  end

  // output register
  dj_clkgate #(
      .BITS(BITS)
  ) u_clkgate (
      .clk_i    (clk_i),
      .en_i     (en_i),
      .test_en_i(test_en_i),
      .clk_o    (clk_gated)
  );

  always_ff @(posedge clk_gated) begin
    data_q <= rotated;
  end

  assign data_o = data_q;

`ifndef SYNTHESIS
  initial assert (STAGES <= Z_W);

  size_in_range :
  assert property (@(posedge clk_i) en_i |-> z_i >= Z_W'(2) && 32'(z_i) <= LANES);

  shift_below_size :
  assert property (@(posedge clk_i) en_i |-> shift_i < z_i);
`endif

endmodule
