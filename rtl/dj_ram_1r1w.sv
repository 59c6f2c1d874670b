module dj_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter bit WRITE_MASK = 1'b1,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic [ WIDTH-1:0] wmask_i
);

  // macro shape: the 64-word macro has no bit mask, so it serves only full-word writers
  localparam int unsigned MACRO_W = 32;
  localparam int unsigned MACRO_DEPTH = (!WRITE_MASK && DEPTH <= 64) ? 64 :
                                        (DEPTH <= 256) ? 256 : (DEPTH <= 512) ? 512 : 1024;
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
  logic read_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= re_i;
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
      if (we_i) begin
        mem[waddr_i] <= (mem[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_q <= mem[raddr_i];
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
    logic [MACRO_ADDR_W-1:0] raddr;
    logic [MACRO_ADDR_W-1:0] waddr;
    logic [        ROWS-1:0] read_row;
    logic [        ROWS-1:0] write_row;
    logic [COLS*MACRO_W-1:0] rdata      [ROWS];
    logic [       ROW_W-1:0] read_row_q;
    logic [       WIDTH-1:0] rdata_q    [ROWS];
    logic [       ROW_W-1:0] out_row_q;

    assign wdata = (COLS * MACRO_W)'(wdata_i);
    assign wmask = (COLS * MACRO_W)'(wmask_i);

    // word address inside a macro and the macro row it selects
    if (ROWS > 1) begin : g_rows
      assign raddr = raddr_i[MACRO_ADDR_W-1:0];
      assign waddr = waddr_i[MACRO_ADDR_W-1:0];

      for (genvar row = 0; row < ROWS; row++) begin : g_select
        assign read_row[row]  = (raddr_i[ADDR_W-1:MACRO_ADDR_W] == (ADDR_W - MACRO_ADDR_W)'(row));
        assign write_row[row] = (waddr_i[ADDR_W-1:MACRO_ADDR_W] == (ADDR_W - MACRO_ADDR_W)'(row));
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          read_row_q <= '0;
        end else if (re_i) begin
          read_row_q <= ROW_W'(raddr_i[ADDR_W-1:MACRO_ADDR_W]);
        end
      end
    end else begin : g_one_row
      assign raddr      = MACRO_ADDR_W'(raddr_i);
      assign waddr      = MACRO_ADDR_W'(waddr_i);
      assign read_row   = 1'b1;
      assign write_row  = 1'b1;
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

    // Port A writes and port B reads, so the read data of port A is left open.
    /* verilator lint_off PINCONNECTEMPTY */
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        localparam int unsigned LSB = col * MACRO_W;

        logic write_en;
        logic read_en;

        assign write_en = we_i && write_row[row];
        assign read_en  = re_i && read_row[row];

        if (MACRO_DEPTH == 64) begin : g_64x32
          RM_IHPSG13_2P_64x32_c2 u_macro (
              .A_CLK (clk_i),
              .A_MEN (write_en),
              .A_WEN (1'b1),
              .A_REN (1'b0),
              .A_ADDR(waddr),
              .A_DIN (wdata[LSB+:MACRO_W]),
              .A_DLY (1'b1),
              .A_DOUT(),
              .B_CLK (clk_i),
              .B_MEN (read_en),
              .B_WEN (1'b0),
              .B_REN (1'b1),
              .B_ADDR(raddr),
              .B_DIN ('0),
              .B_DLY (1'b1),
              .B_DOUT(rdata[row][LSB+:MACRO_W])
          );
        end else if (MACRO_DEPTH == 256) begin : g_256x32
          RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
              .A_CLK      (clk_i),
              .A_MEN      (write_en),
              .A_WEN      (1'b1),
              .A_REN      (1'b0),
              .A_ADDR     (waddr),
              .A_DIN      (wdata[LSB+:MACRO_W]),
              .A_DLY      (1'b1),
              .A_DOUT     (),
              .A_BM       (wmask[LSB+:MACRO_W]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (clk_i),
              .B_MEN      (read_en),
              .B_WEN      (1'b0),
              .B_REN      (1'b1),
              .B_ADDR     (raddr),
              .B_DIN      ('0),
              .B_DLY      (1'b1),
              .B_DOUT     (rdata[row][LSB+:MACRO_W]),
              .B_BM       ('0),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end else if (MACRO_DEPTH == 512) begin : g_512x32
          RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (
              .A_CLK      (clk_i),
              .A_MEN      (write_en),
              .A_WEN      (1'b1),
              .A_REN      (1'b0),
              .A_ADDR     (waddr),
              .A_DIN      (wdata[LSB+:MACRO_W]),
              .A_DLY      (1'b1),
              .A_DOUT     (),
              .A_BM       (wmask[LSB+:MACRO_W]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (clk_i),
              .B_MEN      (read_en),
              .B_WEN      (1'b0),
              .B_REN      (1'b1),
              .B_ADDR     (raddr),
              .B_DIN      ('0),
              .B_DLY      (1'b1),
              .B_DOUT     (rdata[row][LSB+:MACRO_W]),
              .B_BM       ('0),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end else begin : g_1024x32
          RM_IHPSG13_2P_1024x32_c2_bm_bist u_macro (
              .A_CLK      (clk_i),
              .A_MEN      (write_en),
              .A_WEN      (1'b1),
              .A_REN      (1'b0),
              .A_ADDR     (waddr),
              .A_DIN      (wdata[LSB+:MACRO_W]),
              .A_DLY      (1'b1),
              .A_DOUT     (),
              .A_BM       (wmask[LSB+:MACRO_W]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (clk_i),
              .B_MEN      (read_en),
              .B_WEN      (1'b0),
              .B_REN      (1'b1),
              .B_ADDR     (raddr),
              .B_DIN      ('0),
              .B_DLY      (1'b1),
              .B_DOUT     (rdata[row][LSB+:MACRO_W]),
              .B_BM       ('0),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end
      end
    end
    /* verilator lint_on PINCONNECTEMPTY */
  end

`ifndef SYNTHESIS
  read_in_range :
  assert property (@(posedge clk_i) re_i |-> 32'(raddr_i) < DEPTH);

  write_in_range :
  assert property (@(posedge clk_i) we_i |-> 32'(waddr_i) < DEPTH);

  no_read_write_collision :
  assert property (@(posedge clk_i) re_i && we_i |-> raddr_i != waddr_i);

  full_word_write :
  assert property (@(posedge clk_i) we_i && !WRITE_MASK |-> wmask_i == '1);
`endif

endmodule
