`timescale 1ns / 1ps

`include "dj_gate_widths.svh"

module dj_gate_reset_tb;

  logic                           clk_i;
  logic                           rst_ni;
  logic [`DJ_GATE_AXIL_REQ_W-1:0] axil_req_i;
  wire  [`DJ_GATE_AXIL_RSP_W-1:0] axil_rsp_o;
  wire                            irq_o;
  logic [     `DJ_GATE_LLR_W-1:0] s_llr_i;
  wire                            s_llr_ready_o;
  wire  [     `DJ_GATE_OUT_W-1:0] m_out_o;
  logic                           m_out_ready_i;
  logic [  `DJ_GATE_ENC_IN_W-1:0] s_enc_i;
  wire                            s_enc_ready_o;
  wire  [ `DJ_GATE_ENC_OUT_W-1:0] m_enc_o;
  logic                           m_enc_ready_i;

  dj_ldpc u_dut (
      .clk_i        (clk_i),
      .test_en_i    (1'b0),
      .rst_ni       (rst_ni),
      .axil_req_i   (axil_req_i),
      .axil_rsp_o   (axil_rsp_o),
      .irq_o        (irq_o),
      .s_llr_i      (s_llr_i),
      .s_llr_ready_o(s_llr_ready_o),
      .m_out_o      (m_out_o),
      .m_out_ready_i(m_out_ready_i),
      .s_enc_i      (s_enc_i),
      .s_enc_ready_o(s_enc_ready_o),
      .m_enc_o      (m_enc_o),
      .m_enc_ready_i(m_enc_ready_i)
  );

  integer reset_cycles;
  integer check_cycles;
  integer cycle;
  integer unknown_ports;
  integer first_unknown[`DJ_GATE_CONTROLS];
  reg [8*32-1:0] port_name[`DJ_GATE_CONTROLS];

  task check(input integer index, input [8*32-1:0] name, input value);
    begin
      port_name[index] = name;
      if (value !== 1'b0 && value !== 1'b1 && first_unknown[index] < 0) begin
        first_unknown[index] = cycle;
      end
    end
  endtask

  task check_controls;
    begin
      `include "dj_gate_controls.svh"
    end
  endtask

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  // inputs idle, everything inside the netlist left at x
  initial begin
    if (!$value$plusargs("RESET_CYCLES=%d", reset_cycles)) reset_cycles = 8;
    if (!$value$plusargs("CHECK_CYCLES=%d", check_cycles)) check_cycles = 20;
    for (cycle = 0; cycle < `DJ_GATE_CONTROLS; cycle = cycle + 1) first_unknown[cycle] = -1;
    // +SKIP_RESET leaves rst_ni high from time 0, which must fail the check
    rst_ni = $test$plusargs("SKIP_RESET") != 0;
    axil_req_i = '0;
    s_llr_i = '0;
    m_out_ready_i = 1'b0;
    s_enc_i = '0;
    m_enc_ready_i = 1'b0;

    repeat (reset_cycles) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;

    for (cycle = 0; cycle < check_cycles; cycle = cycle + 1) begin
      @(negedge clk_i);
      check_controls();
    end

    unknown_ports = 0;
    for (cycle = 0; cycle < `DJ_GATE_CONTROLS; cycle = cycle + 1) begin
      if (first_unknown[cycle] >= 0) begin
        $display("gate-reset: %0s is x or z at cycle %0d after reset release", port_name[cycle],
                 first_unknown[cycle] + 1);
        unknown_ports = unknown_ports + 1;
      end
    end
    $display("gate-reset: %0d control outputs checked over %0d cycles after %0d cycles of reset",
             `DJ_GATE_CONTROLS, check_cycles, reset_cycles);
    if (unknown_ports == 0) $display("CHECK gate-reset PASS");
    else $display("CHECK gate-reset FAIL");
    $finish;
  end

endmodule
