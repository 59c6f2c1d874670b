module tb_dj_shift;
  import dj_pkg::*;

  localparam int unsigned CASES = 4;
  localparam int unsigned WATCHDOG_CYCLES = 100_000;

  logic                    clk;
  logic        [CASES-1:0] done;
  int unsigned             errors [CASES];
  int unsigned             cycles;
  int unsigned             total;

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

  // watchdog
  initial begin
    cycles = 0;
    while (cycles < WATCHDOG_CYCLES) begin
      @(posedge clk);
      cycles++;
    end
    $display("TEST shift FAIL (watchdog after %0d cycles, done %b)", cycles, done);
    $fatal(1);
  end

  initial begin
    wait (&done);
    total = 0;
    for (int unsigned index = 0; index < CASES; index++) begin
      total += errors[index];
    end
    if (total == 0) begin
      $display("TEST shift PASS (%0d cases, %0d cycles)", CASES, cycles);
      $finish;
    end else begin
      $display("TEST shift FAIL (%0d errors)", total);
      $fatal(1);
    end
  end

endmodule
