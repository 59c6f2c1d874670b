module dj_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [STAGES-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= STAGES'({sync_q, 1'b1});
    end
  end

  assign rst_no = sync_q[STAGES-1];

`ifndef SYNTHESIS
  // A single stage is only for a reset that already leaves a synchronizer in this clock domain,
  // whose release cannot be metastable. It delays release by one cycle.
  logic [STAGES:0] chain;

  assign chain = {sync_q, rst_ni};

  initial assert (STAGES >= 1);

  release_after_stages :
  assert property (@(posedge clk_i) $rose(rst_no) |-> $past(chain[STAGES-1]));
`endif

endmodule
