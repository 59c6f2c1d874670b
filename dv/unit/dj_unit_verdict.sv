module dj_unit_verdict #(
    parameter string       NAME            = "unit",
    parameter string       ITEMS           = "cases",
    parameter int unsigned COUNT           = 1,
    parameter int unsigned WATCHDOG_CYCLES = 100_000
) (
    input logic                    clk_i,
    input logic        [COUNT-1:0] done_i,
    input int unsigned             errors_i[COUNT]
);

  int unsigned cycles;
  int unsigned total;

  // watchdog
  initial begin
    cycles = 0;
    while (cycles < WATCHDOG_CYCLES) begin
      @(posedge clk_i);
      cycles++;
    end
    $display("TEST %s FAIL (watchdog after %0d cycles, done %b)", NAME, cycles, done_i);
    $fatal(1);
  end

  initial begin
    wait (&done_i);
    total = 0;
    for (int unsigned index = 0; index < COUNT; index++) begin
      total += errors_i[index];
    end
    if (total == 0) begin
      $display("TEST %s PASS (%0d %s, %0d cycles)", NAME, COUNT, ITEMS, cycles);
      $finish;
    end else begin
      $display("TEST %s FAIL (%0d errors)", NAME, total);
      $fatal(1);
    end
  end

endmodule
