module dj_gate_ports;
  import dj_pkg::*;

  int file;
  int controls;

  // one check line per bit of a control output
  `define DJ_GATE_CONTROL(TYPE, FIELD, PORT) \
    begin \
      TYPE value; \
      value = '0; \
      value.FIELD = 1'b1; \
      for (int index = 0; index < $bits(TYPE); index++) begin \
        if (value[index]) begin \
          $fdisplay(file, "    check(%0d, \"%s.%s\", %s[%0d]);", controls, PORT, `"FIELD`", \
                    PORT, index); \
          controls++; \
        end \
      end \
    end

  `define DJ_GATE_SINGLE(PORT) \
    begin \
      $fdisplay(file, "    check(%0d, \"%s\", %s);", controls, PORT, PORT); \
      controls++; \
    end

  initial begin
    string widths_path;
    string checks_path;
    if (!$value$plusargs("WIDTHS=%s", widths_path)) $fatal(1, "+WIDTHS= is needed");
    if (!$value$plusargs("CHECKS=%s", checks_path)) $fatal(1, "+CHECKS= is needed");

    file = $fopen(checks_path, "w");
    `DJ_GATE_CONTROL(dj_axil_rsp_t, aw_ready, "axil_rsp_o")
    `DJ_GATE_CONTROL(dj_axil_rsp_t, w_ready, "axil_rsp_o")
    `DJ_GATE_CONTROL(dj_axil_rsp_t, b_valid, "axil_rsp_o")
    `DJ_GATE_CONTROL(dj_axil_rsp_t, ar_ready, "axil_rsp_o")
    `DJ_GATE_CONTROL(dj_axil_rsp_t, r_valid, "axil_rsp_o")
    `DJ_GATE_SINGLE("irq_o")
    `DJ_GATE_SINGLE("s_llr_ready_o")
    `DJ_GATE_CONTROL(dj_out_axis_t, tvalid, "m_out_o")
    `DJ_GATE_SINGLE("s_enc_ready_o")
    `DJ_GATE_CONTROL(dj_enc_out_axis_t, tvalid, "m_enc_o")
    $fclose(file);

    file = $fopen(widths_path, "w");
    $fdisplay(file, "`define DJ_GATE_CONTROLS %0d", controls);
    $fdisplay(file, "`define DJ_GATE_AXIL_REQ_W %0d", $bits(dj_axil_req_t));
    $fdisplay(file, "`define DJ_GATE_AXIL_RSP_W %0d", $bits(dj_axil_rsp_t));
    $fdisplay(file, "`define DJ_GATE_LLR_W %0d", $bits(dj_llr_axis_t));
    $fdisplay(file, "`define DJ_GATE_OUT_W %0d", $bits(dj_out_axis_t));
    $fdisplay(file, "`define DJ_GATE_ENC_IN_W %0d", $bits(dj_enc_in_axis_t));
    $fdisplay(file, "`define DJ_GATE_ENC_OUT_W %0d", $bits(dj_enc_out_axis_t));
    $fclose(file);
    $finish;
  end

endmodule
