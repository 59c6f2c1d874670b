module dj_mexch
  import dj_pkg::*;
#(
    parameter dj_cfg_t CFG = DJ_CFG_SHIP,
    localparam int unsigned PARTS = CFG.parts,
    localparam int unsigned ROWS = dj_rows(CFG),
    localparam int unsigned MAG_W = dj_mag_w(CFG)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // partition minima at the pass end (stage X)
    input logic [PARTS-1:0]                      x_valid_i,
    input logic [PARTS-1:0]                      x_full_i,
    input logic [PARTS-1:0][ROWS-1:0][MAG_W-1:0] min1_i,
    input logic [PARTS-1:0][ROWS-1:0][MAG_W-1:0] min2_i,

    // row minima over all partitions, two cycles later
    output logic [ ROWS-1:0][MAG_W-1:0] min1_o,
    output logic [ ROWS-1:0][MAG_W-1:0] min2_o,
    output logic [PARTS-1:0][ ROWS-1:0] owner_o
);

  localparam int unsigned PART_W = dj_clog2(PARTS);
  localparam int unsigned PAIRS = PARTS / 2;

  typedef struct packed {
    logic [MAG_W-1:0] min1;
    logic [MAG_W-1:0] min2;
    logic             upper;
  } pick_t;

  typedef struct packed {
    logic [MAG_W-1:0]  min1;
    logic [MAG_W-1:0]  min2;
    logic [PART_W-1:0] owner;
  } merged_t;

  localparam int unsigned PAIR_BITS = ROWS * $bits(pick_t);
  localparam int unsigned MERGED_BITS = ROWS * $bits(merged_t);

  // On equal min1 the lower input wins. Equal min1 makes the merged min2 equal to min1, so the
  // choice never changes alpha.
  function automatic pick_t pick(
      input logic [MAG_W-1:0] lower_min1, input logic [MAG_W-1:0] lower_min2,
      input logic [MAG_W-1:0] upper_min1, input logic [MAG_W-1:0] upper_min2);
    pick_t result;
    if (lower_min1 <= upper_min1) begin
      result.min1  = lower_min1;
      result.min2  = (lower_min2 < upper_min1) ? lower_min2 : upper_min1;
      result.upper = 1'b0;
    end else begin
      result.min1  = upper_min1;
      result.min2  = (upper_min2 < lower_min1) ? upper_min2 : lower_min1;
      result.upper = 1'b1;
    end
    return result;
  endfunction

  logic                          start;
  logic                          pair_valid_q;
  logic                          merged_valid_q;
  logic                          pair_clk;
  logic                          merged_clk;
  pick_t   [PAIRS-1:0][ROWS-1:0] pair_d;
  pick_t   [PAIRS-1:0][ROWS-1:0] pair_q;
  merged_t [ ROWS-1:0]           merged_d;
  merged_t [ ROWS-1:0]           merged_q;

  assign start = x_valid_i[0] && x_full_i[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid_q   <= 1'b0;
      merged_valid_q <= 1'b0;
    end else begin
      pair_valid_q   <= start;
      merged_valid_q <= pair_valid_q;
    end
  end

  // first compare level, partitions 2i and 2i+1
  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      assign pair_d[pair][row] = pick(
          min1_i[2*pair][row], min2_i[2*pair][row], min1_i[2*pair+1][row], min2_i[2*pair+1][row]
      );
    end
  end

  dj_clkgate #(
      .BITS(PAIRS * PAIR_BITS)
  ) u_pair_gate (
      .clk_i    (clk_i),
      .en_i     (start),
      .test_en_i(test_en_i),
      .clk_o    (pair_clk)
  );

  always_ff @(posedge pair_clk) begin
    pair_q <= pair_d;
  end

  // second compare level, a plain register with two partitions
  for (genvar row = 0; row < ROWS; row++) begin : g_merge
    if (PAIRS == 1) begin : g_single
      assign merged_d[row] = '{
              min1: pair_q[0][row].min1,
              min2: pair_q[0][row].min2,
              owner: PART_W'(pair_q[0][row].upper)
          };
    end else begin : g_double
      pick_t final_pick;

      assign final_pick = pick(
          pair_q[0][row].min1, pair_q[0][row].min2, pair_q[1][row].min1, pair_q[1][row].min2
      );
      assign merged_d[row] = '{
              min1: final_pick.min1,
              min2: final_pick.min2,
              owner: {
                final_pick.upper, final_pick.upper ? pair_q[1][row].upper : pair_q[0][row].upper
              }
          };
    end
  end

  dj_clkgate #(
      .BITS(MERGED_BITS)
  ) u_merged_gate (
      .clk_i    (clk_i),
      .en_i     (pair_valid_q),
      .test_en_i(test_en_i),
      .clk_o    (merged_clk)
  );

  always_ff @(posedge merged_clk) begin
    merged_q <= merged_d;
  end

  // outputs, owner decoded per partition
  for (genvar row = 0; row < ROWS; row++) begin : g_out
    assign min1_o[row] = merged_q[row].min1;
    assign min2_o[row] = merged_q[row].min2;
    for (genvar part = 0; part < PARTS; part++) begin : g_owner
      assign owner_o[part][row] = (merged_q[row].owner == PART_W'(part));
    end
  end

`ifndef SYNTHESIS
  logic [PARTS-1:0][ROWS-1:0][MAG_W-1:0] min1_pair_q;
  logic [PARTS-1:0][ROWS-1:0][MAG_W-1:0] min2_pair_q;
  logic [PARTS-1:0][ROWS-1:0][MAG_W-1:0] min1_seen_q;
  logic [PARTS-1:0][ROWS-1:0][MAG_W-1:0] min2_seen_q;
  logic                                  owner_ok;
  logic                                  minimum_ok;
  logic                                  second_ok;

  // inputs as sampled, for the checks two cycles later
  always_ff @(posedge clk_i) begin
    if (start) begin
      min1_pair_q <= min1_i;
      min2_pair_q <= min2_i;
    end
    if (pair_valid_q) begin
      min1_seen_q <= min1_pair_q;
      min2_seen_q <= min2_pair_q;
    end
  end

  // The owner is the lowest partition holding the row minimum. Min2 is recomputed as the smallest
  // of the owner's min2 and every other partition's min1.
  always_comb begin
    owner_ok   = 1'b1;
    minimum_ok = 1'b1;
    second_ok  = 1'b1;
    for (int unsigned row = 0; row < ROWS; row++) begin
      logic [PART_W-1:0] owner;
      logic [ MAG_W-1:0] second;
      owner  = merged_q[row].owner;
      second = min2_seen_q[owner][row];
      if (min1_seen_q[owner][row] != merged_q[row].min1) begin
        owner_ok = 1'b0;
      end
      for (int unsigned part = 0; part < PARTS; part++) begin
        if (min1_seen_q[part][row] < merged_q[row].min1) begin
          minimum_ok = 1'b0;
        end
        if (PART_W'(part) < owner && min1_seen_q[part][row] == merged_q[row].min1) begin
          owner_ok = 1'b0;
        end
        if (PART_W'(part) != owner && min1_seen_q[part][row] < second) begin
          second = min1_seen_q[part][row];
        end
      end
      if (second != merged_q[row].min2) begin
        second_ok = 1'b0;
      end
    end
  end

  initial assert (PARTS == 2 || PARTS == 4);

  exchange_full_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   x_valid_i != '0 |-> x_full_i == '0 || x_full_i == '1);

  owner_holds_minimum :
  assert property (@(posedge clk_i) disable iff (!rst_ni) merged_valid_q |-> owner_ok);

  global_minimum :
  assert property (@(posedge clk_i) disable iff (!rst_ni) merged_valid_q |-> minimum_ok);

  global_second_minimum :
  assert property (@(posedge clk_i) disable iff (!rst_ni) merged_valid_q |-> second_ok);
`endif

endmodule
