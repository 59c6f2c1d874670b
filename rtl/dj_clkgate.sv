module dj_clkgate #(
    parameter int unsigned BITS = 1
) (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

`ifdef SYNTHESIS
  // integrated gate of the IHP SG13G2 library, so timing sees a clock-gating check
  sg13g2_lgcp_1 u_gate (
      .CLK (clk_i),
      .GATE(en_i | test_en_i),
      .GCLK(clk_o)
  );
`else
  logic en_latched;

  // latch is transparent while the clock is low, so the enable settles before the rising edge
  always_latch begin
    if (!clk_i) begin
      en_latched = en_i | test_en_i;
    end
  end

  assign clk_o = clk_i & en_latched;
`endif

`ifndef SYNTHESIS
  initial assert (BITS >= 1);
`endif

endmodule
