module dj_enc_core
  import dj_pkg::*;
  import dj_enc_pkg::*;
#(
    parameter dj_cfg_t CFG = DJ_CFG_SHIP,
    localparam int unsigned LANES = CFG.lanes,
    localparam int unsigned MAX_MB = CFG.max_mb,
    localparam int unsigned GEN_W = CFG.max_nb * CFG.max_mb
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       test_en_i,
    input  logic                                       stage_we_i,
    input  logic         [        NB_W-1:0]            stage_col_i,
    input  logic         [       LANES-1:0]            stage_data_i,
    input  logic                                       word_valid_i,
    input  dj_enc_word_t                               word_i,
    output logic                                       word_ready_o,
    input  logic                                       hold_i,
    output logic                                       busy_o,
    output logic                                       gen_rd_en_o,
    output logic         [      SLOT_W-1:0]            gen_rd_code_o,
    output logic                                       gen_rd_bank_o,
    output logic         [         Z_W-1:0]            gen_rd_row_o,
    // block column Nb - 1 is always parity, so its generator bits are never read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [       GEN_W-1:0]            gen_rd_data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                       dense_rd_en_o,
    output logic         [      SLOT_W-1:0]            dense_rd_code_o,
    output logic                                       dense_rd_bank_o,
    output logic         [             2:0]            dense_rd_row_o,
    input  logic         [MAX_MB*LANES-1:0]            dense_rd_data_i,
    output logic                                       par_valid_o,
    output dj_enc_word_t                               par_word_o,
    input  logic                                       par_ready_i,
    output logic         [      MAX_MB-1:0][LANES-1:0] parity_o,
    input  logic                                       par_free_i
);

  localparam int unsigned MAX_KB = CFG.max_nb - 1;
  localparam int unsigned ENGINE_GEN_W = MAX_KB * MAX_MB;
  localparam int unsigned ROW_SEL_W = $clog2(NFIX_MAX);

  // information columns waiting for the engines
  logic [LANES-1:0] stage_q[MAX_KB];

  for (genvar col = 0; col < MAX_KB; col++) begin : g_stage
    logic stage_clk;

    dj_clkgate #(
        .BITS(LANES)
    ) u_stage_gate (
        .clk_i    (clk_i),
        .en_i     (stage_we_i && (stage_col_i == NB_W'(col))),
        .test_en_i(test_en_i),
        .clk_o    (stage_clk)
    );

    logic [LANES-1:0] word_q;

    always_ff @(posedge stage_clk) begin
      word_q <= stage_data_i;
    end

    assign stage_q[col] = word_q;
  end

  // issue stage: one generator row per cycle
  logic                   run_q;
  logic         [Z_W-1:0] row_q;
  logic                   last_row_q;
  logic                   may_start_q;
  dj_enc_word_t           i_word_q;
  logic                   start;
  logic                   fix_busy_q;
  logic                   g_valid_q;
  logic                   t_valid_q;
  logic                   e_valid_q;
  logic                   e_last_q;
  logic                   acc_full_q;
  logic                   acc_move;
  logic                   i_word_clk;

  // state of the next cycle
  logic                   run_next;
  logic                   last_row_next;
  logic                   acc_full_next;
  logic                   fix_busy_next;
  logic                   pending_next;
  logic                   may_start_next;

  // A waiting host write to an encoder RAM holds the next codeword back, which gives it its gap.
  // The codeword before must find the fix register free by the time the new first row lands.
  // Every term but the codeword's valid and the hold is worked out a cycle ahead, because hold_i
  // arrives late and the word gate checks its enable against its own early clock.
  assign start = word_valid_i && may_start_q && !hold_i;
  assign word_ready_o = start;

  assign run_next = start || (run_q && !last_row_q);
  assign last_row_next = start ? (word_i.z == Z_W'(1))
      : run_next && (row_q == i_word_q.z - Z_W'(2));
  assign acc_full_next = (e_valid_q && e_last_q) || (acc_full_q && !acc_move);
  assign fix_busy_next = !par_free_i && (acc_move || fix_busy_q);
  assign pending_next = run_next || run_q || g_valid_q || t_valid_q || acc_full_next;
  assign may_start_next = (!run_next || last_row_next) && (!pending_next || !fix_busy_next);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q       <= 1'b0;
      row_q       <= '0;
      last_row_q  <= 1'b0;
      may_start_q <= 1'b1;
    end else begin
      run_q       <= run_next;
      last_row_q  <= last_row_next;
      may_start_q <= may_start_next;
      if (start) begin
        row_q <= '0;
      end else if (run_next) begin
        row_q <= row_q + 1'b1;
      end
    end
  end

  // The gate leaves the late hold out and the hold keeps the record instead, so that the record
  // changes only at a start.
  dj_clkgate #(
      .BITS($bits(dj_enc_word_t))
  ) u_i_word_gate (
      .clk_i    (clk_i),
      .en_i     (word_valid_i && may_start_q),
      .test_en_i(test_en_i),
      .clk_o    (i_word_clk)
  );

  always_ff @(posedge i_word_clk) begin
    if (!hold_i) begin
      i_word_q <= word_i;
    end
  end

  assign gen_rd_en_o   = run_q;
  assign gen_rd_code_o = i_word_q.code;
  assign gen_rd_bank_o = i_word_q.bank;
  assign gen_rd_row_o  = row_q;

  // generator stage: the row is in the RAM
  logic g_first_q;
  logic g_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g_valid_q <= 1'b0;
      g_first_q <= 1'b0;
      g_last_q  <= 1'b0;
    end else begin
      g_valid_q <= run_q;
      g_first_q <= run_q && (row_q == '0);
      g_last_q  <= last_row_q;
    end
  end

  // table stage: the row crosses dj_codetab into its port register
  logic         t_first_q;
  logic         t_last_q;
  dj_enc_word_t t_word_q;
  logic         t_word_clk;
  logic         load;

  // information columns of the codeword in stage T, one flag per engine
  logic [MAX_KB-1:0] t_live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t_valid_q <= 1'b0;
      t_first_q <= 1'b0;
      t_last_q  <= 1'b0;
    end else begin
      t_valid_q <= g_valid_q;
      t_first_q <= g_first_q;
      t_last_q  <= g_last_q;
    end
  end

  // The record is taken from stage I while its first row is in stage G. The next codeword may
  // replace the stage I record at that same edge when Z = 2.
  dj_clkgate #(
      .BITS($bits(dj_enc_word_t) + MAX_KB)
  ) u_t_word_gate (
      .clk_i    (clk_i),
      .en_i     (g_valid_q && g_first_q),
      .test_en_i(test_en_i),
      .clk_o    (t_word_clk)
  );

  always_ff @(posedge t_word_clk) begin
    t_word_q <= i_word_q;
    for (int unsigned col = 0; col < MAX_KB; col++) begin
      t_live_q[col] <= (NB_W'(col) < i_word_q.kb);
    end
  end

  assign load = t_valid_q && t_first_q;

  // engine stage: generator row and rotated columns meet the accumulators
  logic [ENGINE_GEN_W-1:0] gen_mask;
  logic [ENGINE_GEN_W-1:0] e_gen;
  logic                    e_first_q;
  logic [         Z_W-1:0] e_z_q;
  logic [        NB_W-1:0] e_kb_q;
  logic [        MB_W-1:0] e_mb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_valid_q <= 1'b0;
      e_first_q <= 1'b0;
      e_last_q  <= 1'b0;
      e_z_q     <= '0;
      e_kb_q    <= '0;
      e_mb_q    <= '0;
    end else begin
      e_valid_q <= t_valid_q;
      e_first_q <= t_first_q;
      e_last_q  <= t_last_q;
      if (t_valid_q) begin
        e_z_q  <= t_word_q.z;
        e_kb_q <= t_word_q.kb;
        e_mb_q <= t_word_q.mb;
      end
    end
  end

  always_comb begin
    for (int unsigned col = 0; col < MAX_KB; col++) begin
      for (int unsigned row = 0; row < MAX_MB; row++) begin
        gen_mask[col*MAX_MB+row] = (NB_W'(col) < e_kb_q) && (MB_W'(row) < e_mb_q);
      end
    end
  end

  // The row read in stage I leaves dj_codetab's port register in stage E, which is the only
  // register in front of the sums.
  assign e_gen = gen_rd_data_i[ENGINE_GEN_W-1:0] & gen_mask;

  // rotation by one lane within Z
  logic [LANES-1:0] lane_live;
  logic [LANES-1:0] lane_top;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_live[lane] = (Z_W'(lane) < e_z_q);
      lane_top[lane]  = (Z_W'(lane + 1) == e_z_q);
    end
  end

  logic [LANES-1:0] engine_q[MAX_KB];

  for (genvar col = 0; col < MAX_KB; col++) begin : g_engine
    logic             load_col;
    logic             turn_col;
    logic [LANES-1:0] turned;
    logic             engine_clk;

    // Stage E turns only under a row whose successor is in stage T, which has the same record.
    assign load_col = load && t_live_q[col];
    assign turn_col = e_valid_q && !e_last_q && t_live_q[col];
    assign turned   = {engine_q[col][LANES-2:0], |(engine_q[col] & lane_top)} & lane_live;

    dj_clkgate #(
        .BITS(LANES)
    ) u_engine_gate (
        .clk_i    (clk_i),
        .en_i     (load_col || turn_col),
        .test_en_i(test_en_i),
        .clk_o    (engine_clk)
    );

    logic [LANES-1:0] column_q;

    always_ff @(posedge engine_clk) begin
      column_q <= load_col ? stage_q[col] : turned;
    end

    assign engine_q[col] = column_q;
  end

  // every engine whose generator bit is set adds its column into the parity block column
  logic [MAX_MB-1:0][MAX_KB-1:0] gen_by_row;
  logic [ LANES-1:0][MAX_KB-1:0] engine_by_lane;
  logic [MAX_MB-1:0][ LANES-1:0] sum;

  for (genvar col = 0; col < MAX_KB; col++) begin : g_by_col
    for (genvar row = 0; row < MAX_MB; row++) begin : g_row
      assign gen_by_row[row][col] = e_gen[col*MAX_MB+row];
    end
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assign engine_by_lane[lane][col] = engine_q[col][lane];
    end
  end

  // the reduction keeps each sum a balanced tree
  always_comb begin
    for (int unsigned row = 0; row < MAX_MB; row++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        sum[row][lane] = ^(gen_by_row[row] & engine_by_lane[lane]);
      end
    end
  end

  // parity accumulators
  logic         [MAX_MB-1:0][LANES-1:0] acc_q;
  dj_enc_word_t                         acc_word_q;
  logic                                 acc_word_clk;

  for (genvar row = 0; row < MAX_MB; row++) begin : g_acc
    logic acc_clk;

    dj_clkgate #(
        .BITS(LANES)
    ) u_acc_gate (
        .clk_i    (clk_i),
        .en_i     (e_valid_q && (MB_W'(row) < e_mb_q)),
        .test_en_i(test_en_i),
        .clk_o    (acc_clk)
    );

    logic [LANES-1:0] column_q;

    always_ff @(posedge acc_clk) begin
      column_q <= (e_first_q ? '0 : column_q) ^ sum[row];
    end

    assign acc_q[row] = column_q;
  end

  dj_clkgate #(
      .BITS($bits(dj_enc_word_t))
  ) u_acc_word_gate (
      .clk_i    (clk_i),
      .en_i     (e_valid_q && e_first_q),
      .test_en_i(test_en_i),
      .clk_o    (acc_word_clk)
  );

  always_ff @(posedge acc_word_clk) begin
    acc_word_q <= t_word_q;
  end

  assign acc_move = acc_full_q && !fix_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_full_q <= 1'b0;
    end else begin
      acc_full_q <= acc_full_next;
    end
  end

  // listed positions whose value in c0 differs from the user's bit
  logic [NFIX_MAX-1:0] differ;

  always_comb begin
    for (int unsigned f = 0; f < NFIX_MAX; f++) begin
      differ[f] = (NFIX_W'(f) < acc_word_q.n_fix) &&
          (pick(acc_q, acc_word_q.fpos[f]) != acc_word_q.fbits[f]);
    end
  end

  function automatic logic pick(input logic [MAX_MB-1:0][LANES-1:0] parity, input dj_fpos_t pos);
    logic [LANES-1:0] column;
    column = '0;
    for (int unsigned row = 0; row < MAX_MB; row++) begin
      if (pos.col == MB_W'(row)) begin
        column = parity[row];
      end
    end
    column = column >> pos.lane;
    return column[0];
  endfunction

  // fix register and dense-row reads
  logic         [   MAX_MB-1:0][LANES-1:0] fix_q;
  dj_enc_word_t                            fix_word_q;
  logic         [ NFIX_MAX-1:0]            pending_q;
  logic                                    dense_read_q;
  logic                                    dense_table_q;
  logic                                    dense_valid_q;
  logic                                    taken_q;
  logic         [ NFIX_MAX-1:0]            fix_pending_next;
  logic         [ROW_SEL_W-1:0]            read_row_next;
  logic                                    read_q;
  logic         [ROW_SEL_W-1:0]            read_row_q;
  logic                                    fix_clk;
  logic                                    fix_word_clk;

  // The read request drives macro addresses in dj_codetab_ram, so it leaves flops. The row
  // is picked from the next pending set one cycle ahead.
  function automatic logic [ROW_SEL_W-1:0] first_pending(input logic [NFIX_MAX-1:0] pending);
    logic [ROW_SEL_W-1:0] row;
    row = '0;
    for (int f = NFIX_MAX - 1; f >= 0; f--) begin
      if (pending[f]) begin
        row = ROW_SEL_W'(f);
      end
    end
    return row;
  endfunction

  always_comb begin
    fix_pending_next = pending_q;
    if (acc_move) begin
      fix_pending_next = differ;
    end else if (read_q) begin
      fix_pending_next[read_row_q] = 1'b0;
    end
    read_row_next = first_pending(fix_pending_next);
  end

  assign dense_rd_en_o   = read_q;
  assign dense_rd_code_o = fix_word_q.code;
  assign dense_rd_bank_o = fix_word_q.bank;
  assign dense_rd_row_o  = 3'(read_row_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q     <= '0;
      read_q        <= 1'b0;
      read_row_q    <= '0;
      dense_read_q  <= 1'b0;
      dense_table_q <= 1'b0;
      dense_valid_q <= 1'b0;
      fix_busy_q    <= 1'b0;
      taken_q       <= 1'b0;
    end else begin
      dense_read_q  <= dense_rd_en_o;
      dense_table_q <= dense_read_q;
      dense_valid_q <= dense_table_q;
      fix_busy_q    <= fix_busy_next;
      pending_q     <= fix_pending_next;
      read_q        <= (fix_pending_next != '0);
      read_row_q    <= read_row_next;
      if (par_ready_i) begin
        taken_q <= 1'b1;
      end
      if (par_free_i) begin
        taken_q <= 1'b0;
      end
    end
  end

  dj_clkgate #(
      .BITS(MAX_MB * LANES)
  ) u_fix_gate (
      .clk_i    (clk_i),
      .en_i     (acc_move || dense_valid_q),
      .test_en_i(test_en_i),
      .clk_o    (fix_clk)
  );

  always_ff @(posedge fix_clk) begin
    if (acc_move) begin
      fix_q <= acc_q;
    end else begin
      fix_q <= fix_q ^ dense_rd_data_i;
    end
  end

  dj_clkgate #(
      .BITS($bits(dj_enc_word_t))
  ) u_fix_word_gate (
      .clk_i    (clk_i),
      .en_i     (acc_move),
      .test_en_i(test_en_i),
      .clk_o    (fix_word_clk)
  );

  always_ff @(posedge fix_word_clk) begin
    fix_word_q <= acc_word_q;
  end

  assign par_valid_o = fix_busy_q && !taken_q && (pending_q == '0) && !dense_read_q
      && !dense_table_q && !dense_valid_q;
  assign par_word_o = fix_word_q;
  assign parity_o = fix_q;
  // A move into the fix register counts as busy, because its first dense-row read comes in the
  // next cycle, where a host write accepted in the cycle of the move would land.
  assign busy_o = run_q || (pending_q != '0) || acc_move;

`ifndef SYNTHESIS
  initial begin
    assert (NFIX_MAX == 8);
    assert (MAX_KB * MAX_MB <= GEN_W);
  end

  // verilog_format: off
  word_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_valid_i && !word_ready_o |=> word_valid_i && $stable(word_i));
  // verilog_format: on

  // A column written in the load cycle lands at the same edge, so the engines still take the
  // column before it.
  stage_not_written_before_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |=> !stage_we_i ##1 !stage_we_i);

  accumulators_free_at_first_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      e_valid_q && e_first_q |-> !acc_full_q || acc_move);

  last_row_fills_free_accumulators :
  assert property (@(posedge clk_i) disable iff (!rst_ni) e_valid_q && e_last_q |-> !acc_full_q);

  logic [MAX_KB-1:0] t_live_check;

  always_comb begin
    for (int unsigned col = 0; col < MAX_KB; col++) begin
      t_live_check[col] = (NB_W'(col) < t_word_q.kb);
    end
  end

  t_live_matches_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) t_valid_q |-> t_live_q == t_live_check);

  turn_under_stage_t_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      e_valid_q && !e_last_q |-> t_valid_q && (t_word_q.kb == e_kb_q));

  record_only_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !start |=> $stable(i_word_q));

  last_row_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      last_row_q == (run_q && (row_q == i_word_q.z - 1'b1)));

  // verilog_format: off
  may_start_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) may_start_q == ((!run_q || last_row_q)
      && (!(run_q || g_valid_q || t_valid_q || e_valid_q || acc_full_q) || !fix_busy_q)));
  // verilog_format: on

  engine_rows_in_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_q |-> row_q < i_word_q.z);

  par_ready_only_when_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) par_ready_i |-> par_valid_o);

  par_free_only_when_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) par_free_i |-> fix_busy_q && taken_q);

  no_start_during_host_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i |-> !start);

  read_request_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_q == (pending_q != '0) && (!read_q || read_row_q == first_pending(pending_q)));

  reads_covered_by_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gen_rd_en_o || dense_rd_en_o |-> busy_o);

  no_read_after_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !busy_o && !start |=> !gen_rd_en_o && !dense_rd_en_o);
`endif

endmodule
