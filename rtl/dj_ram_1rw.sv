module dj_ram_1rw #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic [ WIDTH-1:0] wmask_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // macro shape
  localparam int unsigned MACRO_W = 64;
  localparam int unsigned MACRO_DEPTH = (DEPTH <= 64) ? 64 : (DEPTH <= 256) ? 256 :
                                        (DEPTH <= 512) ? 512 : 1024;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  // Simulation takes the flop model unless a test build defines DJ_RAM_MACRO_SIM and links the
  // kit's SRAM models, so that the macro branch can be run.
`ifdef SYNTHESIS
  localparam bit MACRO_BUILD = 1'b1;
`elsif DJ_RAM_MACRO_SIM
  localparam bit MACRO_BUILD = 1'b1;
`else
  localparam bit MACRO_BUILD = 1'b0;
`endif
  localparam bit USE_MACRO = MACRO_BUILD && (DEPTH * WIDTH > 4096);

  // a read is registered once more after the array, so that a macro output meets only a flop
  logic read;
  logic read_pending_q;

  assign read = en_i && !we_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= read;
    end
  end

  if (!USE_MACRO) begin : g_flops
    typedef logic [WIDTH-1:0] contents_t[DEPTH];

    logic [WIDTH-1:0] read_q;

`ifndef SYNTHESIS
    // power-up contents are random, so nothing may rely on them
    function automatic contents_t random_contents();
      contents_t contents;
      for (int unsigned word = 0; word < DEPTH; word++) begin
        for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
          contents[word][bit_index] = 1'($urandom);
        end
      end
      return contents;
    endfunction

    // The initializer stands in for power-up state. An initial block would be a second
    // process writing the array, which slang rejects next to always_ff.
    /* verilator lint_off PROCASSINIT */
    contents_t mem = random_contents();
    /* verilator lint_on PROCASSINIT */
`else
    contents_t mem;
`endif

    always_ff @(posedge clk_i) begin
      if (en_i && we_i) begin
        mem[addr_i] <= (mem[addr_i] & ~wmask_i) | (wdata_i & wmask_i);
      end
    end

    always_ff @(posedge clk_i) begin
      if (read) begin
        read_q <= mem[addr_i];
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_pending_q) begin
        rdata_o <= read_q;
      end
    end
  end else begin : g_macros
    logic [COLS*MACRO_W-1:0] wdata;
    logic [COLS*MACRO_W-1:0] wmask;
    logic [MACRO_ADDR_W-1:0] addr;
    logic [        ROWS-1:0] row_hit;
    logic [COLS*MACRO_W-1:0] rdata      [ROWS];
    logic [       ROW_W-1:0] read_row_q;
    logic [       WIDTH-1:0] rdata_q    [ROWS];
    logic [       ROW_W-1:0] out_row_q;

    assign wdata = (COLS * MACRO_W)'(wdata_i);
    assign wmask = (COLS * MACRO_W)'(wmask_i);

    // word address inside a macro and the macro row it selects
    if (ROWS > 1) begin : g_rows
      assign addr = addr_i[MACRO_ADDR_W-1:0];

      for (genvar row = 0; row < ROWS; row++) begin : g_select
        assign row_hit[row] = (addr_i[ADDR_W-1:MACRO_ADDR_W] == (ADDR_W - MACRO_ADDR_W)'(row));
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          read_row_q <= '0;
        end else if (read) begin
          read_row_q <= ROW_W'(addr_i[ADDR_W-1:MACRO_ADDR_W]);
        end
      end
    end else begin : g_one_row
      assign addr       = MACRO_ADDR_W'(addr_i);
      assign row_hit    = 1'b1;
      assign read_row_q = '0;
    end

    // macro output flops, one set per macro row, and the row select behind them
    for (genvar row = 0; row < ROWS; row++) begin : g_capture
      always_ff @(posedge clk_i) begin
        if (read_pending_q && (read_row_q == ROW_W'(row))) begin
          rdata_q[row] <= rdata[row][WIDTH-1:0];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_row_q <= '0;
      end else if (read_pending_q) begin
        out_row_q <= read_row_q;
      end
    end

    assign rdata_o = rdata_q[out_row_q];

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        localparam int unsigned LSB = col * MACRO_W;

        logic access_en;

        assign access_en = en_i && row_hit[row];

        if (MACRO_DEPTH == 64) begin : g_64x64
          RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
              .A_CLK      (clk_i),
              .A_MEN      (access_en),
              .A_WEN      (we_i),
              .A_REN      (!we_i),
              .A_ADDR     (addr),
              .A_DIN      (wdata[LSB+:MACRO_W]),
              .A_DLY      (1'b1),
              .A_DOUT     (rdata[row][LSB+:MACRO_W]),
              .A_BM       (wmask[LSB+:MACRO_W]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else if (MACRO_DEPTH == 256) begin : g_256x64
          RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
              .A_CLK      (clk_i),
              .A_MEN      (access_en),
              .A_WEN      (we_i),
              .A_REN      (!we_i),
              .A_ADDR     (addr),
              .A_DIN      (wdata[LSB+:MACRO_W]),
              .A_DLY      (1'b1),
              .A_DOUT     (rdata[row][LSB+:MACRO_W]),
              .A_BM       (wmask[LSB+:MACRO_W]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else if (MACRO_DEPTH == 512) begin : g_512x64
          RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
              .A_CLK      (clk_i),
              .A_MEN      (access_en),
              .A_WEN      (we_i),
              .A_REN      (!we_i),
              .A_ADDR     (addr),
              .A_DIN      (wdata[LSB+:MACRO_W]),
              .A_DLY      (1'b1),
              .A_DOUT     (rdata[row][LSB+:MACRO_W]),
              .A_BM       (wmask[LSB+:MACRO_W]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else begin : g_1024x64
          RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
              .A_CLK      (clk_i),
              .A_MEN      (access_en),
              .A_WEN      (we_i),
              .A_REN      (!we_i),
              .A_ADDR     (addr),
              .A_DIN      (wdata[LSB+:MACRO_W]),
              .A_DLY      (1'b1),
              .A_DOUT     (rdata[row][LSB+:MACRO_W]),
              .A_BM       (wmask[LSB+:MACRO_W]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end
      end
    end
  end

`ifndef SYNTHESIS
  access_in_range :
  assert property (@(posedge clk_i) en_i |-> 32'(addr_i) < DEPTH);
`endif

endmodule
