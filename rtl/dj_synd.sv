module dj_synd
  import dj_pkg::*;
#(
    parameter dj_cfg_t CFG = DJ_CFG_SHIP
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      test_en_i,
    input  logic [   CFG.parts-1:0]                   flip_valid_i,
    input  logic [   CFG.parts-1:0]                   flip_slot_i,
    input  logic [   CFG.parts-1:0]                   flip_last_i,
    input  logic [   CFG.parts-1:0][   CFG.lanes-1:0] flip_i,
    input  logic [   CFG.parts-1:0]                   x_valid_i,
    input  logic [   CFG.parts-1:0]                   x_slot_i,
    input  logic [   CFG.parts-1:0][dj_rows(CFG)-1:0] sign_i,
    input  logic [   CFG.parts-1:0][dj_rows(CFG)-1:0] parity_i,
    output logic [dj_rows(CFG)-1:0]                   sign_o,
    output logic                                      result_valid_o,
    output logic                                      result_slot_o,
    output logic                                      result_ok_o,
    output logic [      FLIP_W-1:0]                   result_flips_o
);

  localparam int unsigned PARTS = CFG.parts;
  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned ROWS = dj_rows(CFG);
  localparam int unsigned SLOTS = 2;
  localparam int unsigned GROUP = 16;
  localparam int unsigned GROUPS = (LANES + GROUP - 1) / GROUP;
  localparam int unsigned GROUP_W = dj_clog2(GROUP + 1);
  localparam int unsigned COLUMN_W = dj_clog2(PARTS * LANES + 1);
  localparam int unsigned GROUP_BITS = PARTS * GROUPS * GROUP_W;

  typedef logic [PARTS-1:0][GROUPS-1:0][GROUP_W-1:0] group_count_t;

  logic         [    ROWS-1:0]             row_parity;
  logic                                    syndrome_zero;
  logic                                    x_valid;
  logic                                    x_slot;

  logic                                    flip_valid;
  logic                                    flip_slot;
  logic                                    flip_last;
  group_count_t                            group_count;
  group_count_t                            group_count_q;
  logic                                    group_valid_q;
  logic                                    group_slot_q;
  logic                                    group_last_q;
  logic                                    group_clk;

  logic         [COLUMN_W-1:0]             column_count;
  logic         [COLUMN_W-1:0]             column_count_q;
  logic                                    column_valid_q;
  logic                                    column_slot_q;
  logic                                    column_last_q;
  logic                                    column_clk;

  logic         [   SLOTS-1:0]             flip_acc_en;
  logic         [   SLOTS-1:0]             flip_acc_clk;
  logic         [   SLOTS-1:0]             pass_open_q;
  logic         [   SLOTS-1:0][FLIP_W-1:0] flip_acc;

  // sign exchange
  always_comb begin
    sign_o = '0;
    for (int unsigned part = 0; part < PARTS; part++) begin
      sign_o ^= sign_i[part];
    end
  end

  // syndrome
  always_comb begin
    row_parity = '0;
    for (int unsigned part = 0; part < PARTS; part++) begin
      row_parity ^= parity_i[part];
    end
  end

  assign syndrome_zero = ~|row_parity;
  assign x_valid       = x_valid_i[0];
  assign x_slot        = x_slot_i[0];

  // flip column qualifiers
  assign flip_valid    = |flip_valid_i;
  assign flip_slot     = |(flip_valid_i & flip_slot_i);
  assign flip_last     = |(flip_valid_i & flip_last_i);

  // group popcounts
  always_comb begin
    group_count = '0;
    for (int unsigned part = 0; part < PARTS; part++) begin
      for (int unsigned group = 0; group < GROUPS; group++) begin
        for (int unsigned bit_index = 0; bit_index < GROUP; bit_index++) begin
          if (group * GROUP + bit_index < LANES) begin
            group_count[part][group] += GROUP_W'(flip_valid_i[part]
                                                 && flip_i[part][group*GROUP+bit_index]);
          end
        end
      end
    end
  end

  dj_clkgate #(
      .BITS(GROUP_BITS)
  ) u_group_clkgate (
      .clk_i    (clk_i),
      .en_i     (flip_valid),
      .test_en_i(test_en_i),
      .clk_o    (group_clk)
  );

  always_ff @(posedge group_clk) begin
    group_count_q <= group_count;
  end

  // column total
  always_comb begin
    column_count = '0;
    for (int unsigned part = 0; part < PARTS; part++) begin
      for (int unsigned group = 0; group < GROUPS; group++) begin
        column_count += COLUMN_W'(group_count_q[part][group]);
      end
    end
  end

  dj_clkgate #(
      .BITS(COLUMN_W)
  ) u_column_clkgate (
      .clk_i    (clk_i),
      .en_i     (group_valid_q),
      .test_en_i(test_en_i),
      .clk_o    (column_clk)
  );

  always_ff @(posedge column_clk) begin
    column_count_q <= column_count;
  end

  // per-slot pass accumulators
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_acc
    logic [FLIP_W-1:0] flip_acc_q;

    assign flip_acc_en[slot] = column_valid_q && (column_slot_q == 1'(slot));
    assign flip_acc[slot] = flip_acc_q;

    dj_clkgate #(
        .BITS(FLIP_W)
    ) u_acc_clkgate (
        .clk_i    (clk_i),
        .en_i     (flip_acc_en[slot]),
        .test_en_i(test_en_i),
        .clk_o    (flip_acc_clk[slot])
    );

    // the first column of a pass loads instead of adding, so no clear cycle is needed
    always_ff @(posedge flip_acc_clk[slot]) begin
      flip_acc_q <= (pass_open_q[slot] ? flip_acc_q : '0) + FLIP_W'(column_count_q);
    end
  end

  // pipeline qualifiers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q  <= 1'b0;
      group_slot_q   <= 1'b0;
      group_last_q   <= 1'b0;
      column_valid_q <= 1'b0;
      column_slot_q  <= 1'b0;
      column_last_q  <= 1'b0;
      pass_open_q    <= '0;
    end else begin
      group_valid_q  <= flip_valid;
      group_slot_q   <= flip_slot;
      group_last_q   <= flip_last;
      column_valid_q <= group_valid_q;
      column_slot_q  <= group_slot_q;
      column_last_q  <= group_last_q;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (flip_acc_en[slot]) begin
          pass_open_q[slot] <= !column_last_q;
        end
      end
    end
  end

  // result
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_o <= 1'b0;
      result_slot_o  <= 1'b0;
      result_ok_o    <= 1'b0;
      result_flips_o <= '0;
    end else begin
      result_valid_o <= x_valid;
      if (x_valid) begin
        result_slot_o  <= x_slot;
        result_ok_o    <= syndrome_zero;
        result_flips_o <= flip_acc[x_slot];
      end
    end
  end

`ifndef SYNTHESIS
  logic [SLOTS-1:0] awaiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awaiting_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (flip_valid && flip_last && flip_slot == 1'(slot)) begin
          awaiting_q[slot] <= 1'b1;
        end else if (result_valid_o && result_slot_o == 1'(slot)) begin
          awaiting_q[slot] <= 1'b0;
        end
      end
    end
  end

  initial assert (COLUMN_W + 6 <= FLIP_W);

  x_valid_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni) x_valid_i == '0 || x_valid_i == '1);

  x_slot_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      x_valid |-> x_slot_i == '0 || x_slot_i == '1);

  flip_partitions_prefix :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (flip_valid_i & (flip_valid_i + 1'b1)) == '0);

  flip_slot_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (flip_valid_i & flip_slot_i) == '0 || (flip_valid_i & flip_slot_i) == flip_valid_i);

  flip_last_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (flip_valid_i & flip_last_i) == '0 || (flip_valid_i & flip_last_i) == flip_valid_i);

  flip_not_while_awaiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flip_valid |-> !awaiting_q[flip_slot]);

  x_only_when_awaiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) x_valid |-> awaiting_q[x_slot]);

  result_once_per_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_o |-> awaiting_q[result_slot_o]);

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_result_check
    result_after_last_flip :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        flip_valid && flip_last && flip_slot == 1'(slot) |-> ##4 result_valid_o
        && result_slot_o == 1'(slot));
  end

  flip_count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_o |-> result_flips_o <= FLIP_W'(CFG.max_nb * LANES));
`endif

endmodule
