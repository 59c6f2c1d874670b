module dj_shift_check
  import dj_pkg::*;
#(
    parameter dj_cfg_t CFG = DJ_CFG_SHIP,
    parameter int unsigned LANE_W = 1,
    parameter string NAME = "shift"
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o
);

  localparam int unsigned LANES = CFG.lanes;

  typedef logic [LANES-1:0][LANE_W-1:0] word_t;

  logic                  en;
  logic        [Z_W-1:0] z;
  logic        [Z_W-1:0] shift;
  word_t                 data_in;
  word_t                 data_out;
  word_t                 expected;
  logic                  expected_valid;
  int unsigned           vectors;
  int unsigned           holds;

  dj_shift #(
      .CFG   (CFG),
      .LANE_W(LANE_W)
  ) u_dut (
      .clk_i  (clk_i),
      .test_en_i(1'b0),
      .en_i   (en),
      .z_i    (z),
      .shift_i(shift),
      .data_i (data_in),
      .data_o (data_out)
  );

  // reference rotate
  function automatic word_t reference(input word_t source, input int unsigned size,
                                      input int unsigned amount);
    word_t result;
    int unsigned index;
    result = '0;
    for (int unsigned lane = 0; lane < size; lane++) begin
      index = lane + amount;
      if (index >= size) begin
        index = index - size;
      end
      result[lane] = source[index];
    end
    return result;
  endfunction

  function automatic word_t random_word();
    word_t result;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      result[lane] = LANE_W'($urandom);
    end
    return result;
  endfunction

  // compare the register loaded at the last rising edge
  task automatic check_output(input string what);
    if (!expected_valid) begin
      return;
    end
    if (data_out !== expected) begin
      errors_o++;
      if (errors_o <= 10) begin
        $display("%s: mismatch on %s, z %0d shift %0d", NAME, what, z, shift);
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          if (data_out[lane] !== expected[lane]) begin
            $display("%s:   lane %0d got %h expected %h", NAME, lane, data_out[lane],
                     expected[lane]);
          end
        end
      end
    end
  endtask

  // idle cycle with garbage on every input
  task automatic idle_cycle();
    en      = 1'b0;
    z       = Z_W'($urandom);
    shift   = Z_W'($urandom);
    data_in = random_word();
    @(negedge clk_i);
    check_output("hold");
    holds++;
  endtask

  initial begin
    done_o         = 1'b0;
    errors_o       = 0;
    vectors        = 0;
    holds          = 0;
    expected_valid = 1'b0;
    en             = 1'b0;
    z              = '0;
    shift          = '0;
    data_in        = '0;
    expected       = '0;
    @(negedge clk_i);

    // every size with every shift
    for (int unsigned size = 2; size <= LANES; size++) begin
      for (int unsigned amount = 0; amount < size; amount++) begin
        en       = 1'b1;
        z        = Z_W'(size);
        shift    = Z_W'(amount);
        data_in  = random_word();
        expected = reference(data_in, size, amount);
        @(negedge clk_i);
        expected_valid = 1'b1;
        check_output("rotate");
        vectors++;

        if ($urandom_range(7) == 0) begin
          repeat ($urandom_range(3, 1)) idle_cycle();
        end
      end
    end

    // lanes at or above z must stay clear with every input lane set
    for (int unsigned size = 2; size <= LANES; size++) begin
      en       = 1'b1;
      z        = Z_W'(size);
      shift    = Z_W'($urandom_range(size - 1));
      data_in  = '1;
      expected = reference(data_in, size, 32'(shift));
      @(negedge clk_i);
      check_output("upper lanes");
      vectors++;
    end

    // back-to-back random operands
    repeat (2000) begin
      int unsigned size;
      size     = $urandom_range(LANES, 2);
      en       = 1'b1;
      z        = Z_W'(size);
      shift    = Z_W'($urandom_range(size - 1));
      data_in  = random_word();
      expected = reference(data_in, size, 32'(shift));
      @(negedge clk_i);
      check_output("random");
      vectors++;
      if ($urandom_range(3) == 0) begin
        idle_cycle();
      end
    end

    en = 1'b0;
    if (vectors == 0 || holds == 0) begin
      errors_o++;
      $display("%s: no vectors run", NAME);
    end
    $display("%s: %0d rotates, %0d hold cycles, %0d errors", NAME, vectors, holds, errors_o);
    done_o = 1'b1;
  end

endmodule
