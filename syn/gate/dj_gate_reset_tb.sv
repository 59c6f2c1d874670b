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

  // a descriptor for slot 0, which has no valid bank after reset, so the job is a reject job
  localparam logic [15:0] TAG = 16'h5a3c;
  localparam logic [31:0] DESCRIPTOR = {TAG, 16'h0400};

  integer reset_cycles;
  integer check_cycles;
  integer cycle;
  integer unknown_ports;
  integer errors;
  integer first_unknown[`DJ_GATE_CONTROLS];
  reg [8*32-1:0] port_name[`DJ_GATE_CONTROLS];
  integer aw_cycle;
  integer w_cycle;
  integer ar_cycle;
  integer b_cycle;
  integer r_cycle;
  integer llr_cycle;
  integer out_cycle;
  integer out_beats;
  integer ended;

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

  task fail(input [8*80-1:0] message);
    begin
      if (errors < 20) $display("gate-reset: cycle %0d: %0s", cycle, message);
      errors = errors + 1;
    end
  endtask

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  // A transfer on a rising edge ends the cycle before it, because the loop below has already
  // counted the cycle that this edge starts.
  always @(posedge clk_i) begin
    ended = cycle - 1;
    if (rst_ni === 1'b1 && cycle >= 1) begin
      if (`DJ_GATE_AW_VALID === 1'b1 && `DJ_GATE_AW_READY === 1'b1 && aw_cycle < 0) begin
        aw_cycle = ended;
      end
      if (`DJ_GATE_W_VALID === 1'b1 && `DJ_GATE_W_READY === 1'b1 && w_cycle < 0) w_cycle = ended;
      if (`DJ_GATE_AR_VALID === 1'b1 && `DJ_GATE_AR_READY === 1'b1 && ar_cycle < 0) begin
        ar_cycle = ended;
      end
      if (`DJ_GATE_B_VALID === 1'b1 && `DJ_GATE_B_READY === 1'b1) begin
        if (b_cycle >= 0) fail("second write response");
        else if (`DJ_GATE_B_RESP !== 2'b00) fail("SQ_PUSH write response not OKAY");
        b_cycle = ended;
      end
      if (`DJ_GATE_R_VALID === 1'b1 && `DJ_GATE_R_READY === 1'b1) begin
        if (r_cycle >= 0) fail("second read response");
        else if (`DJ_GATE_R_RESP !== 2'b00) fail("ID read response not OKAY");
        else if (`DJ_GATE_R_DATA !== `DJ_GATE_ID) fail("ID read data wrong");
        r_cycle = ended;
      end
      if (`DJ_GATE_LLR_VALID === 1'b1 && s_llr_ready_o === 1'b1 && llr_cycle < 0) begin
        llr_cycle = ended;
      end
      if (`DJ_GATE_OUT_VALID === 1'b1 && m_out_ready_i === 1'b1) begin
        out_beats = out_beats + 1;
        if (out_cycle < 0) out_cycle = ended;
        if (`DJ_GATE_OUT_REJECT !== 1'b1) fail("output beat without reject status");
        if (`DJ_GATE_OUT_TAG !== TAG) fail("output beat with another tag");
        if (`DJ_GATE_OUT_LAST !== 1'b1) fail("reject beat without TLAST");
        if (`DJ_GATE_OUT_DATA !== '0) fail("reject beat with data");
      end
    end
  end

  // requests are withdrawn after their transfer
  always @(negedge clk_i) begin
    if (aw_cycle >= 0) `DJ_GATE_AW_VALID = 1'b0;
    if (w_cycle >= 0) `DJ_GATE_W_VALID = 1'b0;
    if (ar_cycle >= 0) `DJ_GATE_AR_VALID = 1'b0;
    if (llr_cycle >= 0) `DJ_GATE_LLR_VALID = 1'b0;
  end

  // inputs idle, everything inside the netlist left at x
  initial begin
    if (!$value$plusargs("RESET_CYCLES=%d", reset_cycles)) reset_cycles = 8;
    if (!$value$plusargs("CHECK_CYCLES=%d", check_cycles)) check_cycles = 60;
    for (cycle = 0; cycle < `DJ_GATE_CONTROLS; cycle = cycle + 1) first_unknown[cycle] = -1;
    cycle = -1;
    errors = 0;
    aw_cycle = -1;
    w_cycle = -1;
    ar_cycle = -1;
    b_cycle = -1;
    r_cycle = -1;
    llr_cycle = -1;
    out_cycle = -1;
    out_beats = 0;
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

    // cycle n runs from the nth rising edge after the release, so the block is still in
    // reset in cycle 1 and cycle 2 is the first cycle after reset
    for (cycle = 1; cycle <= check_cycles; cycle = cycle + 1) begin
      @(posedge clk_i);
      #1;
      if (cycle == 2) begin
        `DJ_GATE_AW_ADDR = `DJ_GATE_REG_SQ_PUSH;
        `DJ_GATE_AW_VALID = 1'b1;
        `DJ_GATE_W_DATA = DESCRIPTOR;
        `DJ_GATE_W_STRB = '1;
        `DJ_GATE_W_VALID = 1'b1;
        `DJ_GATE_B_READY = 1'b1;
        `DJ_GATE_AR_ADDR = `DJ_GATE_REG_ID;
        `DJ_GATE_AR_VALID = 1'b1;
        `DJ_GATE_R_READY = 1'b1;
        `DJ_GATE_LLR_USER = 1'b1;
        `DJ_GATE_LLR_LAST = 1'b1;
        `DJ_GATE_LLR_VALID = 1'b1;
        m_out_ready_i = 1'b1;
        m_enc_ready_i = 1'b1;
      end
      @(negedge clk_i);
      check_controls();
      if (cycle == 1 && (`DJ_GATE_AW_READY !== 1'b0 || `DJ_GATE_W_READY !== 1'b0
                         || `DJ_GATE_AR_READY !== 1'b0 || `DJ_GATE_B_VALID !== 1'b0
                         || `DJ_GATE_R_VALID !== 1'b0 || s_llr_ready_o !== 1'b0
                         || `DJ_GATE_OUT_VALID !== 1'b0 || s_enc_ready_o !== 1'b0)) begin
        fail("a READY or VALID output is not low before reset ends");
      end
      if (cycle == 2) begin
        if (`DJ_GATE_AW_READY !== 1'b1 || `DJ_GATE_W_READY !== 1'b1) begin
          fail("SQ_PUSH write not accepted in the first cycle after reset");
        end
        if (`DJ_GATE_AR_READY !== 1'b1) fail("ID read not accepted in the first cycle after reset");
        if (s_llr_ready_o !== 1'b0) fail("LLR TREADY high with the submission queue empty");
      end
      if (irq_o !== 1'b0) fail("irq_o not low with IRQ_EN cleared by reset");
    end

    unknown_ports = 0;
    for (cycle = 0; cycle < `DJ_GATE_CONTROLS; cycle = cycle + 1) begin
      if (first_unknown[cycle] >= 0) begin
        $display("gate-reset: %0s is x or z in cycle %0d after reset release", port_name[cycle],
                 first_unknown[cycle]);
        unknown_ports = unknown_ports + 1;
      end
    end
    cycle = check_cycles;
    if (aw_cycle != 2 || w_cycle != 2) fail("SQ_PUSH write not taken at the end of cycle 2");
    if (ar_cycle != 2) fail("ID read not taken at the end of cycle 2");
    if (b_cycle < 0) fail("no write response");
    if (r_cycle < 0) fail("no read response");
    if (llr_cycle < 0) fail("LLR beat of the reject job not taken");
    if (out_beats != 1) fail("not exactly one output beat for the reject job");
    $display("gate-reset: %0d control outputs checked over %0d cycles after %0d cycles of reset",
             `DJ_GATE_CONTROLS, check_cycles, reset_cycles);
    $display("gate-reset: transfers in cycle AW %0d W %0d AR %0d B %0d R %0d LLR %0d OUT %0d",
             aw_cycle, w_cycle, ar_cycle, b_cycle, r_cycle, llr_cycle, out_cycle);
    if (errors > 20) $display("gate-reset: %0d failures in all", errors);
    if (unknown_ports == 0 && errors == 0) $display("CHECK gate-reset PASS");
    else $display("CHECK gate-reset FAIL");
    $finish;
  end

endmodule
