module dj_tb_gate_monitor #(
    parameter int unsigned BITS = 1
) (
    input logic clk_i,
    input logic en_i,
    input logic test_en_i
);
  import dj_tb_pkg::dj_act_add;

  always @(posedge clk_i) begin
    if (en_i || test_en_i) dj_act_add(int'(BITS));
  end
endmodule

module dj_tb_ram2_monitor #(
    parameter int unsigned WIDTH = 1
) (
    input logic clk_i,
    input logic re_i,
    input logic we_i
);
  import dj_tb_pkg::dj_act_add;

  always @(posedge clk_i) begin
    if (re_i) dj_act_add(int'(WIDTH));
    if (we_i) dj_act_add(int'(WIDTH));
  end
endmodule

module dj_tb_ram1_monitor #(
    parameter int unsigned WIDTH = 1
) (
    input logic clk_i,
    input logic en_i
);
  import dj_tb_pkg::dj_act_add;

  always @(posedge clk_i) begin
    if (en_i) dj_act_add(int'(WIDTH));
  end
endmodule

bind dj_clkgate dj_tb_gate_monitor #(
    .BITS(BITS)
) u_activity (
    .clk_i    (clk_i),
    .en_i     (en_i),
    .test_en_i(test_en_i)
);

bind dj_ram_1r1w dj_tb_ram2_monitor #(
    .WIDTH(WIDTH)
) u_activity (
    .clk_i(clk_i),
    .re_i (re_i),
    .we_i (we_i)
);

bind dj_ram_1rw dj_tb_ram1_monitor #(
    .WIDTH(WIDTH)
) u_activity (
    .clk_i(clk_i),
    .en_i (en_i)
);
