module dj_fv_tabwait
  import dj_pkg::*;
  import dj_enc_pkg::*;
#(
    parameter int unsigned MIN_KB = 2
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            aw_valid,
    input logic                            aw_ready,
    input logic         [AXIL_ADDR_W-1:0] aw_addr,
    input logic                            w_valid,
    input logic                            w_ready,
    input logic                            b_valid,
    input logic                            aw_held,
    input logic                            w_held,
    input logic         [AXIL_ADDR_W-1:0] held_addr,
    input logic         [            1:0] intake_state,
    input logic                            word_valid,
    input dj_enc_word_t                    word,
    input logic                            run,
    input logic         [        Z_W-1:0] row,
    input logic         [        Z_W-1:0] run_z,
    input logic                            g_valid,
    input logic                            g_last,
    input logic                            t_valid,
    input logic                            t_last,
    input logic                            e_valid,
    input logic                            e_last,
    input logic                            acc_full,
    input logic                            fix_busy,
    input logic                            taken,
    input logic         [   NFIX_MAX-1:0] pending,
    input logic         [            2:0] dense_pipe,
    input logic                            par_valid,
    input logic                            par_ready,
    input logic                            par_free
);

  localparam int unsigned WAIT_W = 8;

  // With codes of one information column a codeword can start in the cycle the one two ahead of
  // it moves into the fix register. The one in between then waits in the accumulators, and its
  // move and dense rows can follow the rows of the last codeword.
  localparam int unsigned DENSE_WAIT = NFIX_MAX + 10;
  localparam int unsigned LONG_CODE_ROWS_WAIT = 6;
  localparam int unsigned ROWS_WAIT = (MIN_KB >= 2) ? LONG_CODE_ROWS_WAIT : NFIX_MAX + 8;
  localparam int unsigned SHARED_FIX = (MIN_KB >= 2) ? 0 : 1;

  // ST_OPEN is the third state of dj_enc_in
  localparam logic [1:0] INTAKE_OPEN = 2'd2;

  // write transfers seen at the ports, one write at a time
  logic                   aw_take;
  logic                   w_take;
  logic                   aw_got_q;
  logic                   w_got_q;
  logic                   data_addr_q;
  logic                   aw_got;
  logic                   w_got;
  logic                   both_in;
  logic                   data_addr;
  logic                   waiting_q;
  logic                   waiting_data_q;
  logic [     WAIT_W-1:0] elapsed_q;

  assign aw_take = aw_valid && aw_ready;
  assign w_take = w_valid && w_ready;
  assign aw_got = aw_got_q || aw_take;
  assign w_got = w_got_q || w_take;
  assign both_in = aw_got && w_got && (aw_take || w_take);
  assign data_addr = aw_take ? (aw_addr == REG_TAB_DATA) : data_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_got_q       <= 1'b0;
      w_got_q        <= 1'b0;
      data_addr_q    <= 1'b0;
      waiting_q      <= 1'b0;
      waiting_data_q <= 1'b0;
      elapsed_q      <= '0;
    end else begin
      if (both_in) begin
        aw_got_q       <= 1'b0;
        w_got_q        <= 1'b0;
        waiting_q      <= 1'b1;
        waiting_data_q <= data_addr;
        elapsed_q      <= WAIT_W'(1);
      end else begin
        aw_got_q <= aw_got;
        w_got_q  <= w_got;
        if (waiting_q && b_valid) begin
          waiting_q <= 1'b0;
        end else if (waiting_q && elapsed_q != '1) begin
          elapsed_q <= elapsed_q + 1'b1;
        end
      end
      if (aw_take) begin
        data_addr_q <= (aw_addr == REG_TAB_DATA);
      end
    end
  end

  // Z is that of stage I, the last codeword started, which stays there while the write waits
  logic [WAIT_W-1:0] bound;

  assign bound = (WAIT_W'(run_z) + WAIT_W'(ROWS_WAIT) > WAIT_W'(DENSE_WAIT))
      ? WAIT_W'(run_z) + WAIT_W'(ROWS_WAIT) : WAIT_W'(DENSE_WAIT);

  // port tracking against dj_regs, and no start behind a waiting write
  logic track_ok;
  logic hold_ok;

  // A codeword can still start two cycles after the write's transfers, because the request
  // passes the code table's request register and the hold leaves a flop.
  assign hold_ok = !(waiting_q && waiting_data_q && !b_valid && run)
      || 32'(elapsed_q) <= 32'(row) + 3;

  always_comb begin
    if (waiting_q) begin
      track_ok = !aw_got_q && !w_got_q
          && (b_valid || (aw_held && w_held && (held_addr == REG_TAB_DATA) == waiting_data_q));
    end else begin
      track_ok = aw_got_q == aw_held && w_got_q == w_held && !(aw_got_q && w_got_q)
          && (!aw_got_q || data_addr_q == (held_addr == REG_TAB_DATA));
    end
  end

  // encoder invariants
  logic intake_ok;
  logic row_ok;
  logic fix_ok;
  logic pipe_ok;

  assign intake_ok = !(word_valid && intake_state == INTAKE_OPEN)
      && (!(word_valid || intake_state == INTAKE_OPEN) || word.z >= Z_W'(2));
  assign row_ok = !run || (row < run_z && run_z >= Z_W'(2));
  assign fix_ok = (pending == '0 || fix_busy)
      && (!taken || (fix_busy && pending == '0 && dense_pipe == '0));

  // codewords ahead of a younger one in the pipeline, each marked by its last row or a full
  // accumulator with rows behind it
  logic [1:0] boundaries;

  assign boundaries = 2'(acc_full && (run || g_valid || t_valid || e_valid))
      + 2'(e_valid && e_last && (run || g_valid || t_valid))
      + 2'(t_valid && t_last && (run || g_valid)) + 2'(g_valid && g_last && run);
  assign pipe_ok = !fix_busy || boundaries <= 2'(SHARED_FIX);

`ifdef FORMAL
  // dj_enc_out takes the parity only when offered and frees the fix register only after taking it
  par_take_offered :
  assume property (@(posedge clk_i) !rst_ni || !par_ready || par_valid);
  par_free_after_take :
  assume property (@(posedge clk_i) !rst_ni || !par_free || (fix_busy && taken));

  tabwait_bound :
  assert property (@(posedge clk_i) !rst_ni || !waiting_q || !waiting_data_q || b_valid
      || elapsed_q < bound);

  tabwait_track :
  assert property (@(posedge clk_i) !rst_ni || track_ok);
  tabwait_hold :
  assert property (@(posedge clk_i) !rst_ni || hold_ok);
  tabwait_intake :
  assert property (@(posedge clk_i) !rst_ni || intake_ok);
  tabwait_rows :
  assert property (@(posedge clk_i) !rst_ni || row_ok);
  tabwait_fix :
  assert property (@(posedge clk_i) !rst_ni || fix_ok);
  tabwait_pipe :
  assert property (@(posedge clk_i) !rst_ni || pipe_ok);

  // the longest wait of each kind, behind dense rows and behind the rows of a long code, and
  // with single-column codes a wait past the bound of longer ones
  if (MIN_KB >= 2) begin : g_cover
    tabwait_dense_longest :
    cover property (@(posedge clk_i) rst_ni && waiting_q && waiting_data_q && b_valid
        && elapsed_q == WAIT_W'(DENSE_WAIT) && 32'(run_z) + ROWS_WAIT < DENSE_WAIT);
    tabwait_rows_longest :
    cover property (@(posedge clk_i) rst_ni && waiting_q && waiting_data_q && b_valid
        && elapsed_q == WAIT_W'(run_z) + WAIT_W'(ROWS_WAIT)
        && 32'(run_z) + ROWS_WAIT > DENSE_WAIT);
  end else begin : g_cover
    tabwait_past_long_code_bound :
    cover property (@(posedge clk_i) rst_ni && waiting_q && waiting_data_q && b_valid
        && elapsed_q > WAIT_W'(run_z) + WAIT_W'(LONG_CODE_ROWS_WAIT)
        && elapsed_q > WAIT_W'(DENSE_WAIT));
  end
`else
  par_take_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) par_ready |-> par_valid);
  par_free_after_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) par_free |-> fix_busy && taken);

  tabwait_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      waiting_q && waiting_data_q && !b_valid |-> elapsed_q < bound);

  tabwait_track :
  assert property (@(posedge clk_i) disable iff (!rst_ni) track_ok);
  tabwait_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_ok);
  tabwait_intake :
  assert property (@(posedge clk_i) disable iff (!rst_ni) intake_ok);
  tabwait_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_ok);
  tabwait_fix :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fix_ok);
  tabwait_pipe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pipe_ok);
`endif

endmodule
