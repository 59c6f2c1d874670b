
module dj_tb_top;
  import dj_pkg::*;
  import dj_tb_pkg::*;

`ifdef DJ_CFG_P2
  localparam dj_cfg_t CFG = DJ_CFG_P2;
`elsif DJ_CFG_Z64
  localparam dj_cfg_t CFG = DJ_CFG_Z64;
`elsif DJ_CFG_M4
  localparam dj_cfg_t CFG = DJ_CFG_M4;
`elsif DJ_CFG_M6
  localparam dj_cfg_t CFG = DJ_CFG_M6;
`elsif DJ_CFG_GATE
  localparam dj_cfg_t CFG = DJ_CFG_GATE;
`else
  localparam dj_cfg_t CFG = DJ_CFG_SHIP;
`endif

  logic clk;
  dj_tb_if tb_if (.clk(clk));

`ifdef DJ_GATE
  dj_ldpc u_dut (
`else
  dj_ldpc #(
      .CFG(CFG)
  ) u_dut (
`endif
      .clk_i        (clk),
      .rst_ni       (tb_if.rst_n),
      .test_en_i    (1'b0),
      .axil_req_i   (tb_if.axil_req),
      .axil_rsp_o   (tb_if.axil_rsp),
      .irq_o        (tb_if.irq),
      .s_llr_i      (tb_if.s_llr),
      .s_llr_ready_o(tb_if.s_llr_ready),
      .m_out_o      (tb_if.m_out),
      .m_out_ready_i(tb_if.m_out_ready),
      .s_enc_i      (tb_if.s_enc),
      .s_enc_ready_o(tb_if.s_enc_ready),
      .m_enc_o      (tb_if.m_enc),
      .m_enc_ready_i(tb_if.m_enc_ready)
  );

  dj_env env;
  dj_tests tests;
  bit running;
  int unsigned edges_out_of_reset;
  longint last_activity;
  longint unsigned idle_cycles;

  // 96 MHz is not needed for behaviour, so a 10 ns period keeps the numbers round
  initial begin
    clk = 0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) tb_if.cycle <= tb_if.cycle + 1;

  always @(posedge clk) begin
    if (!tb_if.rst_n) edges_out_of_reset <= 0;
    else if (edges_out_of_reset < 3) edges_out_of_reset <= edges_out_of_reset + 1;
  end

  // every READY and VALID output low until the block leaves reset
  always @(negedge clk) begin
    if (running && (!tb_if.rst_n || edges_out_of_reset < 2)) begin
      if (tb_if.axil_rsp.aw_ready || tb_if.axil_rsp.w_ready || tb_if.axil_rsp.ar_ready
          || tb_if.axil_rsp.b_valid || tb_if.axil_rsp.r_valid || tb_if.s_llr_ready
          || tb_if.m_out.tvalid || tb_if.s_enc_ready || tb_if.m_enc.tvalid || tb_if.irq) begin
        tb_fail($sformatf("a READY, VALID or irq output is high in reset at cycle %0d",
                          tb_if.cycle));
      end
    end
  end

  // Port trace for the gate-level comparison, one line per cycle at the falling edge, where
  // every input has been driven and every output has settled. Output payloads are written as
  // zero while their VALID is low, because they come from flops without reset.
  int trace_file;

  initial begin
    string path;
    if ($value$plusargs("PORT_TRACE=%s", path)) begin
      trace_file = $fopen(path, "w");
      if (trace_file == 0) tb_fail({"cannot open the port trace ", path});
    end
  end

  always @(negedge clk) begin
    dj_axil_rsp_t axil_rsp;
    dj_out_axis_t m_out;
    dj_enc_out_axis_t m_enc;
    if (trace_file != 0) begin
      axil_rsp = tb_if.axil_rsp;
      if (!axil_rsp.b_valid) axil_rsp.b_resp = RESP_OKAY;
      if (!axil_rsp.r_valid) begin
        axil_rsp.r_data = '0;
        axil_rsp.r_resp = RESP_OKAY;
      end
      m_out = tb_if.m_out.tvalid ? tb_if.m_out : '0;
      m_enc = tb_if.m_enc.tvalid ? tb_if.m_enc : '0;
      $fdisplay(trace_file, "%0d %h %h %h %h %h %h %h %h %h %h %h %h", tb_if.cycle, tb_if.rst_n,
                tb_if.axil_req, axil_rsp, tb_if.irq, tb_if.s_llr, tb_if.s_llr_ready, m_out,
                tb_if.m_out_ready, tb_if.s_enc, tb_if.s_enc_ready, m_enc, tb_if.m_enc_ready);
    end
  end

  final if (trace_file != 0) $fclose(trace_file);

`ifndef DJ_GATE
  // no enable while idle; host accesses and the cycles right after them are excluded
  always @(negedge clk) begin
    longint total;
    bit encoder_idle;
    total = dj_act_total();
    encoder_idle = enc_env == null || enc_env.idle();
    if (running && env != null && tb_if.rst_n && !env.in_reset
        && tb_if.cycle > env.reset_end_cycle + 4 && env.sb.outstanding() == 0
        && env.driver.pending() == 0 && encoder_idle && !env.host.busy
        && tb_if.cycle > env.host.last_busy_cycle + 4
        && tb_if.cycle > env.sink.last_beat_cycle + 2) begin
      idle_cycles++;
      if (total != last_activity) begin
        tb_fail($sformatf("%0d enable bits while idle at cycle %0d", total - last_activity,
                          tb_if.cycle));
      end
    end
    last_activity = total;
  end
`endif

  initial begin
    string name;
    int unsigned seed;
    int unsigned max_cycles;
    // A falling edge before the first clock edge, so the asynchronous reset acts at once. A
    // flop whose reset net starts low from random initial state sees no edge in simulation and is
    // only reset at the first clock edge, so assertions start after that edge.
    $assertoff;
    tb_if.rst_n = 1;
    tb_if.cycle = 0;
    tb_if.axil_req = '0;
    tb_if.s_llr = '0;
    tb_if.m_out_ready = 0;
    tb_if.s_enc = '0;
    tb_if.m_enc_ready = 0;
    if (!$value$plusargs("TEST=%s", name)) name = "clean";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 400000;
    test_name = name;
    #1 tb_if.rst_n = 0;
    void'($urandom(seed));
    tb_seed(seed);
    env = new(tb_if, CFG);
    env.seed = seed;
    tests = new(env);
    env.start_model();
    env.start();
    fork
      begin
        repeat (max_cycles) @(posedge clk);
        tb_fail($sformatf("watchdog after %0d cycles", max_cycles));
      end
    join_none
    running = 1;
    fork
      begin
        @(posedge clk);
        @(negedge clk);
        $asserton;
      end
    join_none
    env.reset_block(4);
    tests.run(name);
    env.wait_done(100000, "end of test");
    $display("STATS %s seed %0d cycles %0d jobs %0d decoded %0d fails %0d rejects %0d", name, seed,
             tb_if.cycle, env.sb.outputs, env.sb.decoded, env.sb.fails, env.sb.rejects);
    $display("CHECKS latency %0d codeword %0d clean %0d idle_cycles %0d activity %0d",
             env.sb.latency_checks, env.sb.codeword_checks, env.sb.clean_checks, idle_cycles,
             dj_act_total());
    $display("CHECKS hard_decisions pass %0d info %0d results %0d", hd_monitor.pass_checks,
             hd_monitor.info_checks, hd_monitor.done_count);
    tb_pass();
  end

endmodule

`ifdef DJ_GATE
// The netlist keeps dj_out as a module of its own with the RTL port names, so the monitor is
// bound to those ports and sized from them.
bind dj_out_gate dj_tb_hd_monitor #(
    .PARTS($bits(hd_we_i)),
    .LANES($bits(hd_data_i) / $bits(hd_we_i))
) u_hd_monitor (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .adm_valid_i (adm_valid_i),
    .adm_i       (adm_i),
    .adm_ready_i (adm_ready_o),
    .done_valid_i(done_valid_i),
    .done_i      (done_i),
    .hd_we_i     (hd_we_i),
    .hd_buf_i    (hd_buf_i),
    .hd_col_i    (hd_col_i),
    .hd_data_i   (hd_data_i)
);
`endif
