module tb_dj_ram;

  localparam int unsigned COMBINATIONS = 7;
  localparam int unsigned WATCHDOG_CYCLES = 100_000;

  logic                           clk;
  logic                           rst_n;
  logic        [COMBINATIONS-1:0] done;
  int unsigned                    errors     [COMBINATIONS];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial begin
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  end

  // Every wrapper shape of the shipped build, with the instances below dj_build_top that use
  // it. The run script compares this list with an elaboration of the shipped build.
  dj_ram_1r1w_check #(
      .DEPTH     (288),
      .WIDTH     (168),
      .WRITE_MASK(1'b1),
      .USERS     ("u_ldpc.u_codetab_ram.u_shift_ram")
  ) u_1r1w_288x168 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  dj_ram_1r1w_check #(
      .DEPTH     (36),
      .WIDTH     (480),
      .WRITE_MASK(1'b0),
      .USERS     ({
        "u_ldpc.g_part[0].u_part.u_cnu.u_sign_ram u_ldpc.g_part[1].u_part.u_cnu.u_sign_ram ",
        "u_ldpc.g_part[2].u_part.u_cnu.u_sign_ram u_ldpc.g_part[3].u_part.u_cnu.u_sign_ram"
      })
  ) u_1r1w_36x480 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  dj_ram_1r1w_check #(
      .DEPTH     (54),
      .WIDTH     (400),
      .WRITE_MASK(1'b0),
      .USERS     ({
        "u_ldpc.u_llrin.g_ram[0].u_ram u_ldpc.u_llrin.g_ram[1].u_ram ",
        "u_ldpc.u_llrin.g_ram[2].u_ram u_ldpc.u_llrin.g_ram[3].u_ram"
      })
  ) u_1r1w_54x400 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[2]),
      .errors_o(errors[2])
  );

  dj_ram_1r1w_check #(
      .DEPTH     (72),
      .WIDTH     (80),
      .WRITE_MASK(1'b0),
      .USERS     ({
        "u_ldpc.u_out.g_hd[0].u_hd_ram u_ldpc.u_out.g_hd[1].u_hd_ram ",
        "u_ldpc.u_out.g_hd[2].u_hd_ram u_ldpc.u_out.g_hd[3].u_hd_ram"
      })
  ) u_1r1w_72x80 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[3]),
      .errors_o(errors[3])
  );

  dj_ram_1r1w_check #(
      .DEPTH     (213),
      .WIDTH     (80),
      .WRITE_MASK(1'b0),
      .USERS     ("u_ldpc.u_enc.u_out.u_info_ram")
  ) u_1r1w_213x80 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[4]),
      .errors_o(errors[4])
  );

  dj_ram_1rw_check #(
      .DEPTH(1280),
      .WIDTH(432),
      .USERS("u_ldpc.u_codetab_ram.u_gen_ram")
  ) u_1rw_1280x432 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[5]),
      .errors_o(errors[5])
  );

  dj_ram_1rw_check #(
      .DEPTH(128),
      .WIDTH(480),
      .USERS("u_ldpc.u_codetab_ram.u_dense_ram")
  ) u_1rw_128x480 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[6]),
      .errors_o(errors[6])
  );

  dj_unit_verdict #(
      .NAME           ("ram"),
      .ITEMS          ("combinations"),
      .COUNT          (COMBINATIONS),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES)
  ) u_verdict (
      .clk_i   (clk),
      .done_i  (done),
      .errors_i(errors)
  );

endmodule
