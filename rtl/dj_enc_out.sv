module dj_enc_out
  import dj_pkg::*;
  import dj_enc_pkg::*;
#(
    parameter dj_cfg_t CFG = DJ_CFG_SHIP,
    parameter type enc_out_axis_t = dj_enc_out_axis_t,
    localparam int unsigned LANES = CFG.lanes,
    localparam int unsigned MAX_MB = CFG.max_mb
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  col_valid_i,
    input  dj_enc_col_t                           col_i,
    input  logic          [ LANES-1:0]            col_data_i,
    input  logic                                  par_valid_i,
    // the list F and its bits were used by the fix
    /* verilator lint_off UNUSEDSIGNAL */
    input  dj_enc_word_t                          par_word_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                  par_ready_o,
    input  logic          [MAX_MB-1:0][LANES-1:0] parity_i,
    output logic                                  par_free_o,
    output enc_out_axis_t                         m_enc_o,
    input  logic                                  m_enc_ready_i,
    output logic                                  release_o,
    output logic          [SLOT_W-1:0]            release_code_o,
    output logic                                  release_bank_o
);

  localparam int unsigned MAX_KB = CFG.max_nb - 1;
  localparam int unsigned INFO_DEPTH = ENC_BUFS * MAX_KB;
  localparam int unsigned INFO_ADDR_W = $clog2(INFO_DEPTH);
  localparam int unsigned COUNT_W = Z_W;
  localparam int unsigned BEAT_W = ENC_DATA_W;
  localparam int unsigned FILL_W = $clog2(BEAT_W);
  localparam int unsigned SUM_W = FILL_W + 1;
  localparam int unsigned ACC_W = BEAT_W - 1;
  localparam int unsigned MERGE_W = ACC_W + LANES;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_INFO,
    ST_PARITY,
    ST_DRAIN
  } state_e;

  // information columns of the codewords in flight
  logic                   rd_en;
  logic [INFO_ADDR_W-1:0] rd_addr;
  logic [      LANES-1:0] rd_data;
  logic [INFO_ADDR_W-1:0] wr_addr;

  assign wr_addr = INFO_ADDR_W'(col_i.buffer) * INFO_ADDR_W'(MAX_KB) + INFO_ADDR_W'(col_i.col);

  dj_ram_1r1w #(
      .DEPTH     (INFO_DEPTH),
      .WIDTH     (LANES),
      .WRITE_MASK(1'b0)
  ) u_info_ram (
      .clk_i  (clk_i),
      .re_i   (rd_en),
      .raddr_i(rd_addr),
      .rdata_o(rd_data),
      .we_i   (col_valid_i),
      .waddr_i(wr_addr),
      .wdata_i(col_data_i),
      .wmask_i('1)
  );

  // codeword start and end
  state_e state_q;
  logic   start;
  logic   last_xfer;

  assign start = (state_q == ST_IDLE) && par_valid_i;
  assign par_ready_o = start;

  // code shape of the current codeword
  logic [        Z_W-1:0] z_q;
  logic [        Z_W-1:0] keep_q;
  logic [       NB_W-1:0] kb_last_q;
  logic [       MB_W-1:0] mb_last_q;
  logic [INFO_ADDR_W-1:0] base_q;
  logic [     SLOT_W-1:0] code_q;
  logic                   bank_q;
  logic                   len_err_q;
  logic                   shape_clk;

  dj_clkgate #(
      .BITS(2 * Z_W + NB_W + MB_W + INFO_ADDR_W + SLOT_W + 2)
  ) u_shape_gate (
      .clk_i    (clk_i),
      .en_i     (start),
      .test_en_i(1'b0),
      .clk_o    (shape_clk)
  );

  always_ff @(posedge shape_clk) begin
    z_q       <= par_word_i.z;
    keep_q    <= par_word_i.keep;
    kb_last_q <= par_word_i.kb - 1'b1;
    mb_last_q <= par_word_i.mb - 1'b1;
    base_q    <= INFO_ADDR_W'(par_word_i.buffer) * INFO_ADDR_W'(MAX_KB);
    code_q    <= par_word_i.code;
    bank_q    <= par_word_i.bank;
    len_err_q <= par_word_i.len_err;
  end

  // column walk: information columns, then parity columns
  logic [    NB_W-1:0] col_q;
  logic [NSHORT_W-1:0] short_left_q;
  logic                first_q;
  logic [     Z_W-1:0] skip;
  logic [     Z_W-1:0] item_lo;
  logic [ COUNT_W-1:0] item_count;
  logic                item_last;
  logic                item_parity;
  logic                item_valid;
  logic                step;
  logic                fire;
  logic                b_valid_q;
  logic                w_advance;

  // the output skips shortened and punctured lanes, so the kept lanes are sh(j) to Z - q - 1
  assign skip = (short_left_q > NSHORT_W'(keep_q)) ? keep_q : short_left_q[Z_W-1:0];
  assign item_parity = (state_q == ST_PARITY);

  always_comb begin
    item_lo    = skip;
    item_count = keep_q - skip;
    item_last  = 1'b0;
    if (item_parity) begin
      item_lo    = '0;
      item_count = z_q;
      item_last  = (col_q[MB_W-1:0] == mb_last_q);
    end
  end

  assign item_valid = (state_q == ST_INFO) || item_parity;

  // a column with nothing to send is stepped over without a read or a pipeline slot
  assign step = item_valid && ((item_count == '0) || !b_valid_q || w_advance);
  assign fire = step && (item_count != '0);
  assign rd_en = fire && !item_parity;
  assign rd_addr = base_q + INFO_ADDR_W'(col_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ST_IDLE;
      col_q        <= '0;
      short_left_q <= '0;
      first_q      <= 1'b0;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (start) begin
            state_q      <= ST_INFO;
            col_q        <= '0;
            short_left_q <= par_word_i.n_short;
            first_q      <= 1'b1;
          end
        end
        ST_INFO: begin
          if (step) begin
            col_q        <= col_q + 1'b1;
            short_left_q <= short_left_q - NSHORT_W'(skip);
            first_q      <= first_q && !fire;
            if (col_q == kb_last_q) begin
              state_q <= ST_PARITY;
              col_q   <= '0;
            end
          end
        end
        ST_PARITY: begin
          if (step) begin
            col_q   <= col_q + 1'b1;
            first_q <= first_q && !fire;
            if (item_last) begin
              state_q <= ST_DRAIN;
            end
          end
        end
        ST_DRAIN: begin
          if (last_xfer) begin
            state_q <= ST_IDLE;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // stage b, information word read or parity column chosen
  logic               b_parity_q;
  logic [   MB_W-1:0] b_row_q;
  logic [    Z_W-1:0] b_lo_q;
  logic [COUNT_W-1:0] b_count_q;
  logic               b_first_q;
  logic               b_last_q;
  logic               b_advance;
  logic               w_valid_q;
  logic               c_advance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q  <= 1'b0;
      b_parity_q <= 1'b0;
      b_row_q    <= '0;
      b_lo_q     <= '0;
      b_count_q  <= '0;
      b_first_q  <= 1'b0;
      b_last_q   <= 1'b0;
    end else if (!b_valid_q || w_advance) begin
      b_valid_q <= fire;
      if (fire) begin
        b_parity_q <= item_parity;
        b_row_q    <= col_q[MB_W-1:0];
        b_lo_q     <= item_lo;
        b_count_q  <= item_count;
        b_first_q  <= first_q;
        b_last_q   <= item_last;
      end
    end
  end

  assign b_advance  = b_valid_q && w_advance;

  // the fix register is handed back once the last parity column is registered
  assign par_free_o = b_advance && b_last_q;

  // stage w, selected word
  logic [    Z_W-1:0] w_lo_q;
  logic [COUNT_W-1:0] w_count_q;
  logic               w_first_q;
  logic               w_last_q;
  logic [  LANES-1:0] w_word_q;
  logic [  LANES-1:0] w_mask;
  logic [  LANES-1:0] w_bits;
  logic [  LANES-1:0] parity_word;
  logic               w_word_clk;

  always_comb begin
    parity_word = '0;
    for (int unsigned row = 0; row < MAX_MB; row++) begin
      if (b_row_q == MB_W'(row)) begin
        parity_word = parity_i[row];
      end
    end
  end

  // the macro read time leaves no room for the lane shift, so the word is registered first
  dj_clkgate #(
      .BITS(LANES)
  ) u_word_gate (
      .clk_i    (clk_i),
      .en_i     (b_advance),
      .test_en_i(1'b0),
      .clk_o    (w_word_clk)
  );

  always_ff @(posedge w_word_clk) begin
    w_word_q <= b_parity_q ? parity_word : rd_data;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_lo_q    <= '0;
      w_count_q <= '0;
      w_first_q <= 1'b0;
      w_last_q  <= 1'b0;
    end else if (w_advance) begin
      w_valid_q <= b_valid_q;
      if (b_valid_q) begin
        w_lo_q    <= b_lo_q;
        w_count_q <= b_count_q;
        w_first_q <= b_first_q;
        w_last_q  <= b_last_q;
      end
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      w_mask[lane] = (COUNT_W'(lane) < w_count_q);
    end
  end

  assign w_bits = (w_word_q >> w_lo_q) & w_mask;
  assign w_advance = !w_valid_q || c_advance;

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
      .test_en_i(1'b0),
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

  // a codeword starts from an empty accumulator, whatever the previous one left
  assign ins_acc = c_first_q ? '0 : acc_q;
  assign ins_fill = c_first_q ? '0 : fill_q;
  assign merged = MERGE_W'(ins_acc) | (MERGE_W'(c_bits_q) << ins_fill);
  assign sum = SUM_W'(ins_fill) + SUM_W'(c_count_q);
  assign beat_full = sum[FILL_W];
  assign beat_tail = (sum[FILL_W-1:0] != '0);
  assign gear_beat = beat_full || c_last_q;
  assign out_accept = !out_valid_q || m_enc_ready_i;
  assign gear_take = c_valid_q && (!gear_beat || out_accept);
  assign c_advance = !c_valid_q || gear_take;

  dj_clkgate #(
      .BITS(ACC_W)
  ) u_acc_gate (
      .clk_i    (clk_i),
      .en_i     (gear_take),
      .test_en_i(1'b0),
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

  assign out_load = (gear_take && gear_beat) || (flush_q && out_accept);

  always_comb begin
    if (flush_q) begin
      out_data = BEAT_W'(acc_q);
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
      .test_en_i(1'b0),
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
    end else if (m_enc_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_comb begin
    m_enc_o        = '0;
    m_enc_o.tvalid = out_valid_q;
    m_enc_o.tdata  = out_data_q;
    m_enc_o.tuser  = len_err_q;
    m_enc_o.tlast  = out_last_q;
  end

  // release at the last beat
  assign last_xfer = out_valid_q && m_enc_ready_i && out_last_q;
  assign release_o = last_xfer;
  assign release_code_o = code_q;
  assign release_bank_o = bank_q;

`ifndef SYNTHESIS
  initial begin
    assert (LANES <= BEAT_W);
    assert (MAX_MB <= (1 << MB_W));
  end

  // verilog_format: off
  out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_enc_o.tvalid && !m_enc_ready_i |=> $stable(m_enc_o));
  // verilog_format: on

  start_with_output_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> !out_valid_q && !flush_q);

  flush_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_q |-> !c_valid_q && !w_valid_q && !b_valid_q);

  idle_pipeline_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == ST_IDLE |-> !b_valid_q && !w_valid_q && !c_valid_q && !out_valid_q);

  release_only_at_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_o |-> state_q == ST_DRAIN);

  parity_held_until_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_valid_q && b_parity_q |-> state_q != ST_IDLE);
`endif

endmodule
