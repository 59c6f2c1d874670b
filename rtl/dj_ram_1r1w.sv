module dj_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic [ WIDTH-1:0] wmask_i
);

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem[waddr_i] <= (mem[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_o <= mem[raddr_i];
    end
  end

`ifndef SYNTHESIS
  // power-up contents are random, so nothing may rely on them
  initial begin
    for (int unsigned word = 0; word < DEPTH; word++) begin
      for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
        mem[word][bit_index] = 1'($urandom);
      end
    end
  end

  read_in_range :
  assert property (@(posedge clk_i) re_i |-> 32'(raddr_i) < DEPTH);

  write_in_range :
  assert property (@(posedge clk_i) we_i |-> 32'(waddr_i) < DEPTH);

  no_read_write_collision :
  assert property (@(posedge clk_i) re_i && we_i |-> raddr_i != waddr_i);
`endif

endmodule
