module dj_codetab_ram
  import dj_pkg::*;
#(
    parameter dj_cfg_t CFG = DJ_CFG_SHIP,
    localparam int unsigned PARTS = CFG.parts,
    localparam int unsigned MAX_MB = CFG.max_mb,
    localparam int unsigned SHIFT_W = dj_shift_w(CFG),
    localparam int unsigned GEN_W = CFG.max_nb * CFG.max_mb,
    localparam int unsigned DENSE_W = CFG.max_mb * CFG.lanes
) (
    input logic clk_i,
    input logic rst_ni,
    input logic wr_valid_i,
    input logic [SLOT_W-1:0] wr_code_i,
    input logic wr_bank_i,
    input dj_tab_region_e wr_region_i,
    input logic [TAB_INDEX_W-1:0] wr_index_i,
    input logic [31:0] wr_data_i,
    input logic enc_busy_i,
    input logic shift_rd_en_i,
    input logic [SLOT_W-1:0] shift_rd_code_i,
    input logic shift_rd_bank_i,
    input logic [COL_W-1:0] shift_rd_col_i,
    output logic [PARTS-1:0][MAX_MB-1:0][SHIFT_W-1:0] shift_rd_data_o,
    input logic gen_rd_en_i,
    input logic [SLOT_W-1:0] gen_rd_code_i,
    input logic gen_rd_bank_i,
    input logic [Z_W-1:0] gen_rd_row_i,
    output logic [GEN_W-1:0] gen_rd_data_o,
    input logic dense_rd_en_i,
    input logic [SLOT_W-1:0] dense_rd_code_i,
    input logic dense_rd_bank_i,
    input logic [2:0] dense_rd_row_i,
    output logic [DENSE_W-1:0] dense_rd_data_o
);

  localparam int unsigned CODES = CFG.codes;
  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned COL_SLOTS = dj_col_slots(CFG);
  localparam int unsigned PART_BITS = $clog2(PARTS);
  localparam int unsigned WORD_W = 32;

  // shift RAM: one row per slot, bank and column slot
  localparam int unsigned SHIFT_FIELDS = PARTS * MAX_MB;
  localparam int unsigned SHIFT_ROW_W = SHIFT_FIELDS * SHIFT_W;
  localparam int unsigned SHIFT_DEPTH = CODES * 2 * COL_SLOTS;
  localparam int unsigned SHIFT_ADDR_W = $clog2(SHIFT_DEPTH);

  // generator RAM: one row per slot, bank and lane
  localparam int unsigned GEN_WORDS = (GEN_W + WORD_W - 1) / WORD_W;
  localparam int unsigned GEN_DEPTH = CODES * 2 * LANES;
  localparam int unsigned GEN_ADDR_W = $clog2(GEN_DEPTH);

  // dense-row RAM: one row per slot, bank and dense row
  localparam int unsigned DENSE_ROWS = CFG.dense_rows;
  localparam int unsigned DENSE_LANE_WORDS = (LANES + WORD_W - 1) / WORD_W;
  localparam int unsigned DENSE_DEPTH = CODES * 2 * DENSE_ROWS;
  localparam int unsigned DENSE_ADDR_W = $clog2(DENSE_DEPTH);

  // index fields of the write port
  logic [        4:0] shift_row;
  logic [   NB_W-1:0] shift_col;
  logic [SHIFT_W-1:0] shift_value;
  logic [        7:0] gen_lane;
  logic [        3:0] gen_word;
  logic [        6:0] dense_row;
  logic [        2:0] dense_col;
  logic [        1:0] dense_word;
  logic               shift_take;
  logic               gen_take;
  logic               dense_take;

  assign shift_row = wr_index_i[11:7];
  assign shift_col = wr_index_i[6:0];
  assign shift_value = wr_data_i[SHIFT_W-1:0];
  assign gen_lane = wr_index_i[11:4];
  assign gen_word = wr_index_i[3:0];
  assign dense_row = wr_index_i[11:5];
  assign dense_col = wr_index_i[4:2];
  assign dense_word = wr_index_i[1:0];

  assign shift_take = wr_valid_i && (wr_region_i == TAB_SHIFT);
  assign gen_take = wr_valid_i && (wr_region_i == TAB_GEN);
  assign dense_take = wr_valid_i && (wr_region_i == TAB_DENSE);

  // A write arrives from the port registers of dj_codetab and is written in the next cycle from
  // the write registers here. dj_codetab offers a generator or dense-row write in a cycle with
  // the encoder off those RAMs and answers it only if the encoder is still off them in the cycle
  // the offer arrives. The strobe takes the same decision from the same input, so the write
  // lands exactly when its answer goes out.
  logic shift_write_q;
  logic gen_write_q;
  logic dense_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_write_q <= 1'b0;
      gen_write_q   <= 1'b0;
      dense_write_q <= 1'b0;
    end else begin
      shift_write_q <= shift_take;
      gen_write_q   <= gen_take && !enc_busy_i;
      dense_write_q <= dense_take && !enc_busy_i;
    end
  end

  // shift RAM
  logic [SHIFT_ADDR_W-1:0] shift_raddr;
  logic [SHIFT_ADDR_W-1:0] shift_waddr;
  logic [ SHIFT_ROW_W-1:0] shift_wdata;
  logic [ SHIFT_ROW_W-1:0] shift_wmask;
  logic [ SHIFT_ROW_W-1:0] shift_rdata;
  logic [   PART_BITS-1:0] shift_part;
  logic [        NB_W-1:0] shift_slot;
  logic [SHIFT_FIELDS-1:0] shift_field;
  logic [SHIFT_ADDR_W-1:0] shift_waddr_q;
  logic [     SHIFT_W-1:0] shift_value_q;
  logic [SHIFT_FIELDS-1:0] shift_field_q;

  assign shift_raddr = SHIFT_ADDR_W'({shift_rd_code_i, shift_rd_bank_i}) * SHIFT_ADDR_W'(COL_SLOTS)
      + SHIFT_ADDR_W'(shift_rd_col_i);

  // block column j lives in partition j mod P at column slot j div P, with P a power of two
  assign shift_part = shift_col[PART_BITS-1:0];
  assign shift_slot = shift_col >> PART_BITS;
  assign shift_waddr = SHIFT_ADDR_W'({wr_code_i, wr_bank_i}) * SHIFT_ADDR_W'(COL_SLOTS)
      + SHIFT_ADDR_W'(shift_slot);

  always_comb begin
    for (int unsigned part = 0; part < PARTS; part++) begin
      for (int unsigned row = 0; row < MAX_MB; row++) begin
        shift_field[part*MAX_MB+row] = (shift_part == PART_BITS'(part)) && (shift_row == 5'(row));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (shift_take) begin
      shift_waddr_q <= shift_waddr;
      shift_value_q <= shift_value;
      shift_field_q <= shift_field;
    end
  end

  always_comb begin
    for (int unsigned field = 0; field < SHIFT_FIELDS; field++) begin
      shift_wdata[field*SHIFT_W+:SHIFT_W] = shift_value_q;
      shift_wmask[field*SHIFT_W+:SHIFT_W] = {SHIFT_W{shift_field_q[field]}};
    end
  end

  dj_ram_1r1w #(
      .DEPTH(SHIFT_DEPTH),
      .WIDTH(SHIFT_ROW_W)
  ) u_shift_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (shift_rd_en_i),
      .raddr_i(shift_raddr),
      .rdata_o(shift_rdata),
      .we_i   (shift_write_q),
      .waddr_i(shift_waddr_q),
      .wdata_i(shift_wdata),
      .wmask_i(shift_wmask)
  );

  assign shift_rd_data_o = shift_rdata;

  // generator RAM
  logic [GEN_ADDR_W-1:0] gen_addr;
  logic [     GEN_W-1:0] gen_wdata;
  logic [     GEN_W-1:0] gen_wmask;
  logic [     GEN_W-1:0] gen_rdata;
  logic [GEN_ADDR_W-1:0] gen_waddr_q;
  logic [    WORD_W-1:0] gen_data_q;
  logic [ GEN_WORDS-1:0] gen_word_q;

  // the write registers load on every offer, which keeps enc_busy_i out of their enables
  always_ff @(posedge clk_i) begin
    if (gen_take) begin
      gen_waddr_q <= GEN_ADDR_W'({wr_code_i, wr_bank_i}) * GEN_ADDR_W'(LANES)
          + GEN_ADDR_W'(gen_lane);
      gen_data_q  <= wr_data_i;
      for (int unsigned word = 0; word < GEN_WORDS; word++) begin
        gen_word_q[word] <= (gen_word == 4'(word));
      end
    end
  end

  always_comb begin
    if (gen_rd_en_i) begin
      gen_addr = GEN_ADDR_W'({gen_rd_code_i, gen_rd_bank_i}) * GEN_ADDR_W'(LANES)
          + GEN_ADDR_W'(gen_rd_row_i);
    end else begin
      gen_addr = gen_waddr_q;
    end
    for (int unsigned bit_index = 0; bit_index < GEN_W; bit_index++) begin
      gen_wdata[bit_index] = gen_data_q[bit_index%WORD_W];
      gen_wmask[bit_index] = gen_word_q[bit_index/WORD_W];
    end
  end

  dj_ram_1rw #(
      .DEPTH(GEN_DEPTH),
      .WIDTH(GEN_W)
  ) u_gen_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (gen_rd_en_i || gen_write_q),
      .we_i   (gen_write_q),
      .addr_i (gen_addr),
      .wdata_i(gen_wdata),
      .wmask_i(gen_wmask),
      .rdata_o(gen_rdata)
  );

  // The generator row is registered once more at the port, because the wrapper's macro-row
  // select and the route across the macro field leave too little of the cycle for the encoder.
  logic [1:0] gen_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_read_q <= '0;
    end else begin
      gen_read_q <= {gen_read_q[0], gen_rd_en_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (gen_read_q[1]) begin
      gen_rd_data_o <= gen_rdata;
    end
  end

  // dense-row RAM, bit m * lanes + lane of a row
  logic [DENSE_ADDR_W-1:0] dense_addr;
  logic [     DENSE_W-1:0] dense_wdata;
  logic [     DENSE_W-1:0] dense_wmask;
  logic [     DENSE_W-1:0] dense_rdata;
  logic [DENSE_ADDR_W-1:0] dense_waddr_q;
  logic [      WORD_W-1:0] dense_data_q;
  logic [      MAX_MB-1:0][DENSE_LANE_WORDS-1:0] dense_word_q;

  always_ff @(posedge clk_i) begin
    if (dense_take) begin
      dense_waddr_q <= DENSE_ADDR_W'({wr_code_i, wr_bank_i}) * DENSE_ADDR_W'(DENSE_ROWS)
          + DENSE_ADDR_W'(dense_row);
      dense_data_q  <= wr_data_i;
      for (int unsigned col = 0; col < MAX_MB; col++) begin
        for (int unsigned word = 0; word < DENSE_LANE_WORDS; word++) begin
          dense_word_q[col][word] <= (dense_col == 3'(col)) && (dense_word == 2'(word));
        end
      end
    end
  end

  always_comb begin
    if (dense_rd_en_i) begin
      dense_addr = DENSE_ADDR_W'({dense_rd_code_i, dense_rd_bank_i}) * DENSE_ADDR_W'(DENSE_ROWS)
          + DENSE_ADDR_W'(dense_rd_row_i);
    end else begin
      dense_addr = dense_waddr_q;
    end
    for (int unsigned bit_index = 0; bit_index < DENSE_W; bit_index++) begin
      dense_wdata[bit_index] = dense_data_q[(bit_index%LANES)%WORD_W];
      dense_wmask[bit_index] = dense_word_q[bit_index/LANES][(bit_index%LANES)/WORD_W];
    end
  end

  dj_ram_1rw #(
      .DEPTH(DENSE_DEPTH),
      .WIDTH(DENSE_W)
  ) u_dense_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (dense_rd_en_i || dense_write_q),
      .we_i   (dense_write_q),
      .addr_i (dense_addr),
      .wdata_i(dense_wdata),
      .wmask_i(dense_wmask),
      .rdata_o(dense_rdata)
  );

  // dense rows are registered at the port for the same route
  logic [1:0] dense_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dense_read_q <= '0;
    end else begin
      dense_read_q <= {dense_read_q[0], dense_rd_en_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (dense_read_q[1]) begin
      dense_rd_data_o <= dense_rdata;
    end
  end

`ifndef SYNTHESIS
  initial assert ((1 << PART_BITS) == PARTS);
  initial assert (SHIFT_W <= Z_W);

  // verilog_format: off
  write_strobes_registered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      shift_write_q == $past(shift_take) && gen_write_q == $past(gen_take && !enc_busy_i)
      && dense_write_q == $past(dense_take && !enc_busy_i));
  // verilog_format: on

  // verilog_format: off
  one_write_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $onehot0({shift_write_q, gen_write_q, dense_write_q}));
  // verilog_format: on

  offers_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_i |=> !wr_valid_i);

  gen_write_clear_of_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gen_write_q |-> !gen_rd_en_i);

  dense_write_clear_of_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dense_write_q |-> !dense_rd_en_i);
`endif

endmodule
