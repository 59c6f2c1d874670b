module tb_dj_shift;
  import dj_pkg::*;

  localparam int unsigned CASES = 4;
  localparam int unsigned WATCHDOG_CYCLES = 100_000;

  logic                    clk;
  logic        [CASES-1:0] done;
  int unsigned             errors [CASES];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  dj_shift_check #(
      .CFG   (DJ_CFG_SHIP),
      .LANE_W(5),
      .NAME  ("lanes80_w5")
  ) u_lanes80_w5 (
      .clk_i   (clk),
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  dj_shift_check #(
      .CFG   (DJ_CFG_SHIP),
      .LANE_W(6),
      .NAME  ("lanes80_w6")
  ) u_lanes80_w6 (
      .clk_i   (clk),
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  dj_shift_check #(
      .CFG   (DJ_CFG_Z64),
      .LANE_W(5),
      .NAME  ("lanes64_w5")
  ) u_lanes64_w5 (
      .clk_i   (clk),
      .done_o  (done[2]),
      .errors_o(errors[2])
  );

  dj_shift_check #(
      .CFG   (DJ_CFG_Z64),
      .LANE_W(6),
      .NAME  ("lanes64_w6")
  ) u_lanes64_w6 (
      .clk_i   (clk),
      .done_o  (done[3]),
      .errors_o(errors[3])
  );

  dj_unit_verdict #(
      .NAME           ("shift"),
      .ITEMS          ("cases"),
      .COUNT          (CASES),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES)
  ) u_verdict (
      .clk_i   (clk),
      .done_i  (done),
      .errors_i(errors)
  );

endmodule
