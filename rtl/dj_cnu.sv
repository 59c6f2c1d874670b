module dj_cnu
  import dj_pkg::*;
#(
    parameter dj_cfg_t CFG = DJ_CFG_SHIP,
    localparam int unsigned LANES = CFG.lanes,
    localparam int unsigned MAX_MB = CFG.max_mb,
    localparam int unsigned ROWS = dj_rows(CFG),
    localparam int unsigned MAG_W = dj_mag_w(CFG),
    localparam int unsigned IDX_W = dj_idx_w(CFG)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // edge-sign read (stage I), data in stage F
    input  logic                         sign_rd_en_i,
    input  logic                         sign_rd_slot_i,
    input  logic [ COL_W-1:0]            sign_rd_col_i,
    output logic [MAX_MB-1:0][LANES-1:0] edge_sign_o,

    // row state of one slot (stage R)
    input  logic                                    state_slot_i,
    output logic [MAX_MB-1:0][LANES-1:0][MAG_W-1:0] min1_o,
    output logic [MAX_MB-1:0][LANES-1:0][MAG_W-1:0] min2_o,
    output logic [MAX_MB-1:0][LANES-1:0][IDX_W-1:0] idx_o,
    output logic [MAX_MB-1:0][LANES-1:0]            owner_o,
    output logic [MAX_MB-1:0][LANES-1:0]            total_sign_o,

    // accumulator update (stage C), beta in row order
    input logic                                    upd_valid_i,
    input logic                                    upd_first_i,
    input logic                                    upd_approx_i,
    input logic                                    upd_slot_i,
    input logic [ COL_W-1:0]                       upd_col_i,
    input logic [   Z_W-1:0]                       upd_z_i,
    input logic [  MB_W-1:0]                       upd_mb_i,
    input logic [MAX_MB-1:0][LANES-1:0][MAG_W-1:0] beta_mag_i,
    input logic [MAX_MB-1:0][LANES-1:0]            beta_sign_i,
    input logic [MAX_MB-1:0][LANES-1:0]            hd_i,

    // pass end (stage X)
    input  logic                         x_valid_i,
    input  logic                         x_slot_i,
    input  logic [  MB_W-1:0]            x_mb_i,
    input  logic                         x_full_i,
    input  logic [MAX_MB-1:0]            x_approx_i,
    input  logic [MAX_MB-1:0][MAG_W-1:0] x_offset_i,
    output logic [  ROWS-1:0]            x_sign_o,
    output logic [  ROWS-1:0]            x_parity_o,
    output logic [  ROWS-1:0][MAG_W-1:0] x_min1_o,
    output logic [  ROWS-1:0][MAG_W-1:0] x_min2_o,
    input  logic [  ROWS-1:0]            sign_total_i,

    // row minima over all partitions (full mode, two cycles after stage X)
    input logic                       merge_valid_i,
    input logic                       merge_slot_i,
    input logic [MB_W-1:0]            merge_mb_i,
    input logic [ROWS-1:0][MAG_W-1:0] merge_min1_i,
    input logic [ROWS-1:0][MAG_W-1:0] merge_min2_i,
    input logic [ROWS-1:0]            merge_owner_i
);

  localparam int unsigned COL_SLOTS = dj_col_slots(CFG);
  localparam int unsigned SIGN_DEPTH = 2 * COL_SLOTS;
  localparam int unsigned SIGN_ADDR_W = dj_clog2(SIGN_DEPTH);
  localparam logic [MAG_W-1:0] MAG_MAX = MAG_W'(dj_msg_max(CFG));

  typedef struct packed {
    logic [MAG_W-1:0] min1;
    logic [MAG_W-1:0] min2;
    logic [IDX_W-1:0] idx;
    logic             sign;
    logic             parity;
  } acc_t;

  typedef struct packed {
    logic [MAG_W-1:0] min1;
    logic [MAG_W-1:0] min2;
    logic             owner;
  } minima_t;

  typedef struct packed {
    logic [IDX_W-1:0] idx;
    logic             sign;
  } index_sign_t;

  localparam acc_t ACC_NEUTRAL = '{
      min1: MAG_MAX,
      min2: MAG_MAX,
      idx: '0,
      sign: 1'b0,
      parity: 1'b0
  };
  localparam int unsigned MIN2_BITS = LANES * MAG_W;
  localparam int unsigned ACC_BITS = LANES * $bits(acc_t) - MIN2_BITS;
  localparam int unsigned MINIMA_BITS = LANES * $bits(minima_t);
  localparam int unsigned INDEX_SIGN_BITS = LANES * $bits(index_sign_t);

  logic [     MAX_MB-1:0][LANES-1:0] lane_used;
  logic [     MAX_MB-1:0]            row_used_upd;
  logic [     MAX_MB-1:0]            row_used_x;
  logic [     MAX_MB-1:0]            row_used_merge;
  logic                              x_local;

  // edge signs
  logic [SIGN_ADDR_W-1:0]            sign_rd_addr;
  logic [SIGN_ADDR_W-1:0]            sign_wr_addr;
  logic [       ROWS-1:0]            sign_rd_data;

  // accumulators and row state
  acc_t                              acc_q          [MAX_MB][LANES];
  acc_t                              acc_d          [MAX_MB][LANES];
  logic [     MAX_MB-1:0]            acc_en;
  logic [     MAX_MB-1:0]            acc_clk;
  logic [     MAX_MB-1:0]            min2_en;
  logic [     MAX_MB-1:0]            min2_clk;

  for (genvar row = 0; row < MAX_MB; row++) begin : g_row_used
    assign row_used_upd[row] = (MB_W'(row) < upd_mb_i);
    assign row_used_x[row] = (MB_W'(row) < x_mb_i);
    assign row_used_merge[row] = (MB_W'(row) < merge_mb_i);
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assign lane_used[row][lane] = (Z_W'(lane) < upd_z_i);
    end
  end

  // Edge signs are written as whole words so that a macro without bit mask fits. Block rows at or
  // above mb then hold stale signs, which are harmless because their alpha is never used.
  assign sign_rd_addr = sign_rd_slot_i ? SIGN_ADDR_W'(COL_SLOTS) + SIGN_ADDR_W'(sign_rd_col_i)
                                       : SIGN_ADDR_W'(sign_rd_col_i);
  assign sign_wr_addr = upd_slot_i ? SIGN_ADDR_W'(COL_SLOTS) + SIGN_ADDR_W'(upd_col_i)
                                   : SIGN_ADDR_W'(upd_col_i);

  dj_ram_1r1w #(
      .DEPTH     (SIGN_DEPTH),
      .WIDTH     (ROWS),
      .WRITE_MASK(1'b0)
  ) u_sign_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (sign_rd_en_i),
      .raddr_i(sign_rd_addr),
      .rdata_o(sign_rd_data),
      .we_i   (upd_valid_i),
      .waddr_i(sign_wr_addr),
      .wdata_i(beta_sign_i),
      .wmask_i('1)
  );

  assign edge_sign_o = sign_rd_data;

  // accumulator update
  for (genvar row = 0; row < MAX_MB; row++) begin : g_update
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      acc_t             base;
      acc_t             next;
      logic             below_min1;
      logic             min2_takes_min1;
      logic [MAG_W-1:0] min2_beta;

      assign base = upd_first_i ? ACC_NEUTRAL : acc_q[row][lane];
      assign below_min1 = beta_mag_i[row][lane] < base.min1;

      // An approximate pass forces beta and the select of the min2 update low, so that the
      // min2 compare and multiplexer stay still while their flops are not clocked.
      assign min2_beta = upd_approx_i ? '0 : beta_mag_i[row][lane];
      assign min2_takes_min1 = below_min1 && !upd_approx_i;

      always_comb begin
        next = base;
        if (lane_used[row][lane]) begin
          if (below_min1) begin
            next.min1 = beta_mag_i[row][lane];
            next.idx  = upd_col_i[IDX_W-1:0];
          end
          if (min2_takes_min1) begin
            next.min2 = base.min1;
          end else if (min2_beta < base.min2) begin
            next.min2 = min2_beta;
          end
          next.sign   = base.sign ^ beta_sign_i[row][lane];
          next.parity = base.parity ^ hd_i[row][lane];
        end
      end

      assign acc_d[row][lane] = next;
    end
  end

  for (genvar row = 0; row < MAX_MB; row++) begin : g_acc
    assign acc_en[row]  = upd_valid_i && row_used_upd[row];
    assign min2_en[row] = acc_en[row] && !upd_approx_i;

    dj_clkgate #(
        .BITS(ACC_BITS)
    ) u_acc_gate (
        .clk_i    (clk_i),
        .en_i     (acc_en[row]),
        .test_en_i(test_en_i),
        .clk_o    (acc_clk[row])
    );

    dj_clkgate #(
        .BITS(MIN2_BITS)
    ) u_min2_gate (
        .clk_i    (clk_i),
        .en_i     (min2_en[row]),
        .test_en_i(test_en_i),
        .clk_o    (min2_clk[row])
    );

    logic [MAG_W-1:0] min1_row_q  [LANES];
    logic [MAG_W-1:0] min2_row_q  [LANES];
    logic [IDX_W-1:0] idx_row_q   [LANES];
    logic             sign_row_q  [LANES];
    logic             parity_row_q[LANES];

    always_ff @(posedge acc_clk[row]) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        min1_row_q[lane]   <= acc_d[row][lane].min1;
        idx_row_q[lane]    <= acc_d[row][lane].idx;
        sign_row_q[lane]   <= acc_d[row][lane].sign;
        parity_row_q[lane] <= acc_d[row][lane].parity;
      end
    end

    always_ff @(posedge min2_clk[row]) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        min2_row_q[lane] <= acc_d[row][lane].min2;
      end
    end

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assign acc_q[row][lane] = '{
              min1: min1_row_q[lane],
              min2: min2_row_q[lane],
              idx: idx_row_q[lane],
              sign: sign_row_q[lane],
              parity: parity_row_q[lane]
          };
    end
  end

  // The min2 field is stale after an approximate pass, which takes min(min1 + d, M) instead.
  // The offset arrives clamped to M, so the sum needs clamping only when it carries out.
  // min1 is held off the adder outside approximate passes, so that the adder does not switch
  // with every accumulator update of an exact pass.
  logic [MAX_MB-1:0][LANES-1:0][MAG_W-1:0] pass_min2;
  logic [MAX_MB-1:0][LANES-1:0][MAG_W-1:0] offset_min1;

  for (genvar row = 0; row < MAX_MB; row++) begin : g_pass_min2
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      logic [  MAG_W:0] sum;
      logic [MAG_W-1:0] offered;

      assign offset_min1[row][lane] = acc_q[row][lane].min1 & {MAG_W{x_approx_i[row]}};
      assign sum = {1'b0, offset_min1[row][lane]} + {1'b0, x_offset_i[row]};
      assign offered = sum[MAG_W-1:0] | {MAG_W{sum[MAG_W]}};
      assign pass_min2[row][lane] = x_approx_i[row] ? offered : acc_q[row][lane].min2;
    end
  end

  // pass end exchange, minima only in full mode
  for (genvar row = 0; row < MAX_MB; row++) begin : g_exchange
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assign x_sign_o[row*LANES+lane]   = x_valid_i && row_used_x[row] && acc_q[row][lane].sign;
      assign x_parity_o[row*LANES+lane] = x_valid_i && row_used_x[row] && acc_q[row][lane].parity;
      assign x_min1_o[row*LANES+lane]   = (x_valid_i && x_full_i) ? acc_q[row][lane].min1 : '0;
      assign x_min2_o[row*LANES+lane]   = (x_valid_i && x_full_i) ? pass_min2[row][lane] : '0;
    end
  end

  // row state of both slots
  minima_t                       minima_q       [     2][MAX_MB] [LANES];
  minima_t                       local_minima   [MAX_MB][ LANES];
  minima_t                       merged_minima  [MAX_MB][ LANES];
  logic        [1:0][MAX_MB-1:0] minima_en;
  logic        [1:0][MAX_MB-1:0] minima_clk;
  index_sign_t                   index_sign_q   [     2][MAX_MB] [LANES];
  index_sign_t                   index_sign_d   [MAX_MB][ LANES];
  logic        [1:0][MAX_MB-1:0] index_sign_en;
  logic        [1:0][MAX_MB-1:0] index_sign_clk;

  // row state load
  for (genvar row = 0; row < MAX_MB; row++) begin : g_load
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assign index_sign_d[row][lane] = '{
              idx: acc_q[row][lane].idx,
              sign: sign_total_i[row*LANES+lane]
          };
      assign local_minima[row][lane] = '{
              min1: acc_q[row][lane].min1,
              min2: pass_min2[row][lane],
              owner: 1'b0
          };
      assign merged_minima[row][lane] = '{
              min1: merge_min1_i[row*LANES+lane],
              min2: merge_min2_i[row*LANES+lane],
              owner: merge_owner_i[row*LANES+lane]
          };
    end
  end

  // A full-mode pass loads its index and sign at stage X and its minima two cycles later, when the
  // merge is done. The other slot may load local minima in that same cycle.
  assign x_local = x_valid_i && !x_full_i;

  for (genvar slot = 0; slot < 2; slot++) begin : g_state
    for (genvar row = 0; row < MAX_MB; row++) begin : g_row
      logic merge_load;

      assign merge_load = merge_valid_i && (merge_slot_i == 1'(slot)) && row_used_merge[row];
      assign index_sign_en[slot][row] = x_valid_i && (x_slot_i == 1'(slot)) && row_used_x[row];
      assign minima_en[slot][row] = merge_load
                                    || (x_local && (x_slot_i == 1'(slot)) && row_used_x[row]);

      dj_clkgate #(
          .BITS(INDEX_SIGN_BITS)
      ) u_index_sign_gate (
          .clk_i    (clk_i),
          .en_i     (index_sign_en[slot][row]),
          .test_en_i(test_en_i),
          .clk_o    (index_sign_clk[slot][row])
      );

      index_sign_t index_sign_row_q[LANES];

      always_ff @(posedge index_sign_clk[slot][row]) begin
        index_sign_row_q <= index_sign_d[row];
      end

      assign index_sign_q[slot][row] = index_sign_row_q;

      dj_clkgate #(
          .BITS(MINIMA_BITS)
      ) u_minima_gate (
          .clk_i    (clk_i),
          .en_i     (minima_en[slot][row]),
          .test_en_i(test_en_i),
          .clk_o    (minima_clk[slot][row])
      );

      minima_t minima_row_q[LANES];

      always_ff @(posedge minima_clk[slot][row]) begin
        minima_row_q <= merge_load ? merged_minima[row] : local_minima[row];
      end

      assign minima_q[slot][row] = minima_row_q;
    end
  end

  // row state read
  for (genvar row = 0; row < MAX_MB; row++) begin : g_read
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      minima_t     minima;
      index_sign_t index_sign;

      assign minima = state_slot_i ? minima_q[1][row][lane] : minima_q[0][row][lane];
      assign index_sign = state_slot_i ? index_sign_q[1][row][lane] : index_sign_q[0][row][lane];
      assign min1_o[row][lane] = minima.min1;
      assign min2_o[row][lane] = minima.min2;
      assign idx_o[row][lane] = index_sign.idx;
      assign owner_o[row][lane] = minima.owner;
      assign total_sign_o[row][lane] = index_sign.sign;
    end
  end

`ifndef SYNTHESIS
  logic acc_ordered;
  logic beta_ok;

  // sign and magnitude of beta never form a negative zero
  always_comb begin
    beta_ok = 1'b1;
    for (int unsigned row = 0; row < MAX_MB; row++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (row_used_upd[row] && lane_used[row][lane]) begin
          if (beta_sign_i[row][lane] && beta_mag_i[row][lane] == '0) begin
            beta_ok = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    acc_ordered = 1'b1;
    for (int unsigned row = 0; row < MAX_MB; row++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (row_used_x[row] && !x_approx_i[row]
            && acc_q[row][lane].min1 > acc_q[row][lane].min2) begin
          acc_ordered = 1'b0;
        end
      end
    end
  end

  sign_ram_no_collision :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sign_rd_en_i && upd_valid_i |-> sign_rd_addr != sign_wr_addr);

  sign_read_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sign_rd_en_i |-> 32'(sign_rd_col_i) < COL_SLOTS);

  update_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   upd_valid_i |-> 32'(upd_col_i) < COL_SLOTS && upd_mb_i >= MB_W'(1)
                   && 32'(upd_mb_i) <= MAX_MB && upd_z_i >= Z_W'(2) && 32'(upd_z_i) <= LANES);

  first_update_at_slot_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   upd_valid_i && upd_first_i |-> upd_col_i == '0);

  beta_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) upd_valid_i |-> beta_ok);

  accumulators_ordered_at_exchange :
  assert property (@(posedge clk_i) disable iff (!rst_ni) x_valid_i |-> acc_ordered);

  for (genvar row = 0; row < MAX_MB; row++) begin : g_offset_check
    offset_adder_idle_in_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !x_approx_i[row] |-> offset_min1[row] == '0);
  end

  min2_idle_in_approx :
  assert property (@(posedge clk_i) disable iff (!rst_ni) upd_approx_i |-> min2_en == '0);

  // the min2 flops themselves, whichever clock reaches them
  logic [MAX_MB*LANES*MAG_W-1:0] min2_state;

  always_comb begin
    for (int unsigned row = 0; row < MAX_MB; row++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        min2_state[(row*LANES+lane)*MAG_W+:MAG_W] = acc_q[row][lane].min2;
      end
    end
  end

  min2_held_in_approx :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   upd_valid_i && upd_approx_i |=> $stable(min2_state));

  // a slot never loads local and merged minima in one cycle
  merge_not_with_own_exchange :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   merge_valid_i && x_valid_i |-> merge_slot_i != x_slot_i);
`endif

endmodule
