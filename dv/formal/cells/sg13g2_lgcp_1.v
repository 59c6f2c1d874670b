// Functional model of the library clock gate, so that the proofs see gated registers as
// registers with an enable rather than as registers on a free clock.
module sg13g2_lgcp_1 (
    output GCLK,
    input  CLK,
    input  GATE
);
  reg enable;
  always @* if (!CLK) enable = GATE;
  assign GCLK = CLK & enable;
endmodule
