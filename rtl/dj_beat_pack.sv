module dj_beat_pack
  import dj_pkg::*;
#(
    parameter  int unsigned LANES   = DJ_CFG_SHIP.lanes,
    parameter  int unsigned BEAT_W  = OUT_DATA_W,
    localparam int unsigned COUNT_W = Z_W
) (
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // stage b item, its word one cycle after it moves on
    input  logic               b_valid_i,
    output logic               b_ready_o,
    input  logic [    Z_W-1:0] b_lo_i,
    input  logic [COUNT_W-1:0] b_count_i,
    input  logic               b_first_i,
    input  logic               b_last_i,
    input  logic [  LANES-1:0] w_word_i,

    // output beat
    input  logic              zero_beat_i,
    output logic              beat_valid_o,
    output logic [BEAT_W-1:0] beat_data_o,
    output logic              beat_last_o,
    input  logic              beat_ready_i,
    output logic              idle_o
);

  localparam int unsigned FILL_W = $clog2(BEAT_W);
  localparam int unsigned SUM_W = FILL_W + 1;
  localparam int unsigned ACC_W = BEAT_W - 1;
  localparam int unsigned MERGE_W = ACC_W + LANES;

  // stage w, selected word
  logic               w_valid_q;
  logic               w_fresh_q;
  logic [    Z_W-1:0] w_lo_q;
  logic [COUNT_W-1:0] w_count_q;
  logic               w_first_q;
  logic               w_last_q;
  logic [  LANES-1:0] w_word_q;
  logic [  LANES-1:0] w_word;
  logic [  LANES-1:0] w_mask;
  logic [  LANES-1:0] w_bits;
  logic               w_advance;
  logic               b_advance;
  logic               c_advance;
  logic               w_word_clk;

  assign b_advance = b_valid_i && w_advance;

  // The RAM word arrives in the first cycle of stage w and is held only until the next read
  // lands, so a stalled word is kept here.
  dj_clkgate #(
      .BITS(LANES)
  ) u_word_gate (
      .clk_i    (clk_i),
      .en_i     (w_fresh_q && !c_advance),
      .test_en_i(test_en_i),
      .clk_o    (w_word_clk)
  );

  always_ff @(posedge w_word_clk) begin
    w_word_q <= w_word_i;
  end

  assign w_word = w_fresh_q ? w_word_i : w_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_fresh_q <= 1'b0;
      w_lo_q    <= '0;
      w_count_q <= '0;
      w_first_q <= 1'b0;
      w_last_q  <= 1'b0;
    end else begin
      w_fresh_q <= b_advance;
      if (w_advance) begin
        w_valid_q <= b_valid_i;
      end
      if (b_advance) begin
        w_lo_q    <= b_lo_i;
        w_count_q <= b_count_i;
        w_first_q <= b_first_i;
        w_last_q  <= b_last_i;
      end
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      w_mask[lane] = (COUNT_W'(lane) < w_count_q);
    end
  end

  // lanes below lo are skipped, lanes past the count are stale or beyond Z
  assign w_bits = (w_word >> w_lo_q) & w_mask;
  assign w_advance = !w_valid_q || c_advance;
  assign b_ready_o = w_advance;

  // stage c, aligned bits
  logic               c_valid_q;
  logic [COUNT_W-1:0] c_count_q;
  logic               c_first_q;
  logic               c_last_q;
  logic [  LANES-1:0] c_bits_q;
  logic               c_bits_clk;

  dj_clkgate #(
      .BITS(LANES)
  ) u_bits_gate (
      .clk_i    (clk_i),
      .en_i     (w_valid_q && c_advance),
      .test_en_i(test_en_i),
      .clk_o    (c_bits_clk)
  );

  always_ff @(posedge c_bits_clk) begin
    c_bits_q <= w_bits;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
      c_count_q <= '0;
      c_first_q <= 1'b0;
      c_last_q  <= 1'b0;
    end else if (c_advance) begin
      c_valid_q <= w_valid_q;
      if (w_valid_q) begin
        c_count_q <= w_count_q;
        c_first_q <= w_first_q;
        c_last_q  <= w_last_q;
      end
    end
  end

  // gearbox
  logic [  ACC_W-1:0] acc_q;
  logic [ FILL_W-1:0] fill_q;
  logic               flush_q;
  logic [  ACC_W-1:0] ins_acc;
  logic [ FILL_W-1:0] ins_fill;
  logic [MERGE_W-1:0] merged;
  logic [  SUM_W-1:0] sum;
  logic               beat_full;
  logic               beat_tail;
  logic               gear_beat;
  logic               gear_take;
  logic               out_valid_q;
  logic               out_accept;
  logic               acc_clk;

  // the first word of a stream starts from an empty accumulator, whatever the last stream left
  assign ins_acc = c_first_q ? '0 : acc_q;
  assign ins_fill = c_first_q ? '0 : fill_q;
  assign merged = MERGE_W'(ins_acc) | (MERGE_W'(c_bits_q) << ins_fill);
  assign sum = SUM_W'(ins_fill) + SUM_W'(c_count_q);
  assign beat_full = sum[FILL_W];
  assign beat_tail = (sum[FILL_W-1:0] != '0);
  assign gear_beat = beat_full || c_last_q;
  assign out_accept = !out_valid_q || beat_ready_i;
  assign gear_take = c_valid_q && (!gear_beat || out_accept);
  assign c_advance = !c_valid_q || gear_take;

  dj_clkgate #(
      .BITS(ACC_W)
  ) u_acc_gate (
      .clk_i    (clk_i),
      .en_i     (gear_take),
      .test_en_i(test_en_i),
      .clk_o    (acc_clk)
  );

  always_ff @(posedge acc_clk) begin
    if (beat_full) begin
      acc_q <= ACC_W'(merged >> BEAT_W);
    end else begin
      acc_q <= merged[ACC_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q  <= '0;
      flush_q <= 1'b0;
    end else begin
      if (gear_take) begin
        fill_q  <= sum[FILL_W-1:0];
        flush_q <= c_last_q && beat_full && beat_tail;
      end else if (flush_q && out_accept) begin
        flush_q <= 1'b0;
      end
    end
  end

  // output beat
  logic              out_load;
  logic [BEAT_W-1:0] out_data;
  logic              out_last;
  logic [BEAT_W-1:0] out_data_q;
  logic              out_last_q;
  logic              out_clk;

  assign out_load = (gear_take && gear_beat) || (flush_q && out_accept) || zero_beat_i;

  always_comb begin
    if (flush_q) begin
      out_data = BEAT_W'(acc_q);
      out_last = 1'b1;
    end else if (zero_beat_i) begin
      out_data = '0;
      out_last = 1'b1;
    end else begin
      out_data = merged[BEAT_W-1:0];
      out_last = c_last_q && !(beat_full && beat_tail);
    end
  end

  dj_clkgate #(
      .BITS(BEAT_W)
  ) u_out_gate (
      .clk_i    (clk_i),
      .en_i     (out_load),
      .test_en_i(test_en_i),
      .clk_o    (out_clk)
  );

  always_ff @(posedge out_clk) begin
    out_data_q <= out_data;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= 1'b1;
      out_last_q  <= out_last;
    end else if (beat_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  assign beat_valid_o = out_valid_q;
  assign beat_data_o = out_data_q;
  assign beat_last_o = out_last_q;
  assign idle_o = !w_valid_q && !c_valid_q && !flush_q && !out_valid_q;

`ifndef SYNTHESIS
  initial begin
    assert (LANES <= BEAT_W);
  end

  flush_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_q |-> !c_valid_q && !w_valid_q && !b_valid_i);

  fresh_word_in_stage :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_fresh_q |-> w_valid_q);

  zero_beat_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) zero_beat_i |-> idle_o && !b_valid_i);
`endif

endmodule
