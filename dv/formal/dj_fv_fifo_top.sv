module dj_fv_fifo_top #(
    parameter int unsigned DEPTH = 3
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       push_valid_i,
    input logic [3:0] push_data_i,
    input logic       pop_ready_i
);

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  reset_first :
  assume property (@(posedge clk_i) !init_q || !rst_ni);

  dj_fifo #(
      .data_t(logic [3:0]),
      .DEPTH (DEPTH)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid_i),
      .push_ready_o(),
      .push_data_i (push_data_i),
      .pop_valid_o (),
      .pop_ready_i (pop_ready_i),
      .pop_data_o  (),
      .count_o     ()
  );

endmodule
