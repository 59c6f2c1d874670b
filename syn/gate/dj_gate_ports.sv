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

  // one define per field of a port, naming its bit range
  `define DJ_GATE_FIELD(TYPE, FIELD, ONES, PORT, NAME) \
    begin \
      TYPE value; \
      int low; \
      int width; \
      value = '0; \
      value.FIELD = ONES; \
      low = -1; \
      width = 0; \
      for (int index = 0; index < $bits(TYPE); index++) begin \
        if (value[index]) begin \
          if (low < 0) low = index; \
          width++; \
        end \
      end \
      $fdisplay(file, "`define DJ_GATE_%s %s[%0d +: %0d]", NAME, PORT, low, width); \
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
    $fdisplay(file, "`define DJ_GATE_ID 32'h%08x", DJ_ID);
    $fdisplay(file, "`define DJ_GATE_REG_ID %0d", REG_ID);
    $fdisplay(file, "`define DJ_GATE_REG_SQ_PUSH %0d", REG_SQ_PUSH);
    `DJ_GATE_FIELD(dj_axil_req_t, aw.addr, '1, "axil_req_i", "AW_ADDR")
    `DJ_GATE_FIELD(dj_axil_req_t, aw_valid, '1, "axil_req_i", "AW_VALID")
    `DJ_GATE_FIELD(dj_axil_req_t, w.data, '1, "axil_req_i", "W_DATA")
    `DJ_GATE_FIELD(dj_axil_req_t, w.strb, '1, "axil_req_i", "W_STRB")
    `DJ_GATE_FIELD(dj_axil_req_t, w_valid, '1, "axil_req_i", "W_VALID")
    `DJ_GATE_FIELD(dj_axil_req_t, b_ready, '1, "axil_req_i", "B_READY")
    `DJ_GATE_FIELD(dj_axil_req_t, ar.addr, '1, "axil_req_i", "AR_ADDR")
    `DJ_GATE_FIELD(dj_axil_req_t, ar_valid, '1, "axil_req_i", "AR_VALID")
    `DJ_GATE_FIELD(dj_axil_req_t, r_ready, '1, "axil_req_i", "R_READY")
    `DJ_GATE_FIELD(dj_axil_rsp_t, aw_ready, '1, "axil_rsp_o", "AW_READY")
    `DJ_GATE_FIELD(dj_axil_rsp_t, w_ready, '1, "axil_rsp_o", "W_READY")
    `DJ_GATE_FIELD(dj_axil_rsp_t, b_resp, dj_axil_resp_e'('1), "axil_rsp_o", "B_RESP")
    `DJ_GATE_FIELD(dj_axil_rsp_t, b_valid, '1, "axil_rsp_o", "B_VALID")
    `DJ_GATE_FIELD(dj_axil_rsp_t, ar_ready, '1, "axil_rsp_o", "AR_READY")
    `DJ_GATE_FIELD(dj_axil_rsp_t, r_data, '1, "axil_rsp_o", "R_DATA")
    `DJ_GATE_FIELD(dj_axil_rsp_t, r_resp, dj_axil_resp_e'('1), "axil_rsp_o", "R_RESP")
    `DJ_GATE_FIELD(dj_axil_rsp_t, r_valid, '1, "axil_rsp_o", "R_VALID")
    `DJ_GATE_FIELD(dj_llr_axis_t, tvalid, '1, "s_llr_i", "LLR_VALID")
    `DJ_GATE_FIELD(dj_llr_axis_t, tuser, '1, "s_llr_i", "LLR_USER")
    `DJ_GATE_FIELD(dj_llr_axis_t, tlast, '1, "s_llr_i", "LLR_LAST")
    `DJ_GATE_FIELD(dj_out_axis_t, tvalid, '1, "m_out_o", "OUT_VALID")
    `DJ_GATE_FIELD(dj_out_axis_t, tdata, '1, "m_out_o", "OUT_DATA")
    `DJ_GATE_FIELD(dj_out_axis_t, tuser, '1, "m_out_o", "OUT_USER")
    `DJ_GATE_FIELD(dj_out_axis_t, tuser.reject, '1, "m_out_o", "OUT_REJECT")
    `DJ_GATE_FIELD(dj_out_axis_t, tuser.tag, '1, "m_out_o", "OUT_TAG")
    `DJ_GATE_FIELD(dj_out_axis_t, tlast, '1, "m_out_o", "OUT_LAST")
    $fclose(file);
    $finish;
  end

endmodule
