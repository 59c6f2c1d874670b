// the counters do not depend on the build, and the tag and status flags of an entry are not
// counted
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off UNUSEDSIGNAL */
module dj_stats
  import dj_pkg::*;
#(
    parameter dj_cfg_t CFG = DJ_CFG_SHIP
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      stat_valid_i,
    input  dj_cpl_t                   stat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_on UNUSEDPARAM */
    input  logic                      clear_i,
    input  logic                      rd_en_i,
    input  logic    [AXIL_ADDR_W-1:0] rd_addr_i,
    output logic    [AXIL_DATA_W-1:0] rd_data_o
);

  localparam int unsigned COUNT_W = AXIL_DATA_W;
  localparam int unsigned HIST_BINS = MAX_ITER + 1;
  localparam int unsigned WORD_BYTES = 4;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  typedef struct packed {
    logic              reject;
    logic              pass;
    logic [ITER_W-1:0] iters;
    logic [FLIP_W-1:0] flips;
  } counted_t;

  logic     [COUNT_W-1:0] frames_q;
  logic     [COUNT_W-1:0] fails_q;
  logic     [COUNT_W-1:0] rejects_q;
  logic     [COUNT_W-1:0] corrected_q;
  logic     [COUNT_W-1:0] hist_q        [HIST_BINS];
  logic     [  COUNT_W:0] corrected_sum;
  logic                   stat_valid_q;
  counted_t               stat_q;
  logic     [COUNT_W-1:0] rd_value;
  logic     [COUNT_W-1:0] rd_data_q;

  function automatic logic [COUNT_W-1:0] bump(input logic [COUNT_W-1:0] count);
    return (count == COUNT_MAX) ? count : count + 1'b1;
  endfunction

  // The entry is registered before it is counted, to keep the output handshake off the carry
  // chains. A clear in the cycle of the handshake still drops that entry.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_valid_q <= 1'b0;
    end else begin
      stat_valid_q <= stat_valid_i && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stat_valid_i) begin
      stat_q <= '{
          reject: stat_i.reject,
          pass: stat_i.pass,
          iters: stat_i.iters,
          flips: stat_i.flips
      };
    end
  end

  assign corrected_sum = {1'b0, corrected_q} + (COUNT_W + 1)'(stat_q.flips);

  // counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frames_q    <= '0;
      fails_q     <= '0;
      rejects_q   <= '0;
      corrected_q <= '0;
      for (int unsigned bin = 0; bin < HIST_BINS; bin++) begin
        hist_q[bin] <= '0;
      end
    end else if (clear_i) begin
      frames_q    <= '0;
      fails_q     <= '0;
      rejects_q   <= '0;
      corrected_q <= '0;
      for (int unsigned bin = 0; bin < HIST_BINS; bin++) begin
        hist_q[bin] <= '0;
      end
    end else if (stat_valid_q) begin
      if (stat_q.reject) begin
        rejects_q <= bump(rejects_q);
      end else begin
        frames_q <= bump(frames_q);
        if (!stat_q.pass) begin
          fails_q <= bump(fails_q);
        end
        corrected_q <= corrected_sum[COUNT_W] ? COUNT_MAX : corrected_sum[COUNT_W-1:0];
        hist_q[stat_q.iters] <= bump(hist_q[stat_q.iters]);
      end
    end
  end

  // read port, registered in the cycle the read is accepted
  always_comb begin
    rd_value = '0;
    unique case (rd_addr_i)
      REG_STAT_FRAMES: rd_value = frames_q;
      REG_STAT_FAILS: rd_value = fails_q;
      REG_STAT_REJECTS: rd_value = rejects_q;
      REG_STAT_CORRECTED: rd_value = corrected_q;
      default: begin
        for (int unsigned bin = 0; bin < HIST_BINS; bin++) begin
          if (rd_addr_i == REG_STAT_HIST + AXIL_ADDR_W'(bin * WORD_BYTES)) begin
            rd_value = hist_q[bin];
          end
        end
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_data_q <= rd_value;
    end
  end

  assign rd_data_o = rd_data_q;

`ifndef SYNTHESIS
  initial assert (HIST_BINS == (1 << ITER_W));

  // verilog_format: off
  frames_monotonic :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !$past(clear_i) |-> frames_q >= $past(frames_q));
  // verilog_format: on

  fails_within_frames :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fails_q <= frames_q);

  clear_wins :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_i |=> frames_q == '0 && rejects_q == '0 && corrected_q == '0);

  reject_reports_no_iterations :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stat_valid_i && stat_i.reject |-> stat_i.iters == '0);
`endif

endmodule
