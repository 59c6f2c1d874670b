`ifndef DJ_BUILD_CFG
`define DJ_BUILD_CFG DJ_CFG_SHIP
`endif

module dj_build_top
  import dj_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             test_en_i,
    input  dj_axil_req_t     axil_req_i,
    output dj_axil_rsp_t     axil_rsp_o,
    output logic             irq_o,
    input  dj_llr_axis_t     s_llr_i,
    output logic             s_llr_ready_o,
    output dj_out_axis_t     m_out_o,
    input  logic             m_out_ready_i,
    input  dj_enc_in_axis_t  s_enc_i,
    output logic             s_enc_ready_o,
    output dj_enc_out_axis_t m_enc_o,
    input  logic             m_enc_ready_i
);

  dj_ldpc #(
      .CFG(`DJ_BUILD_CFG)
  ) u_ldpc (
      .clk_i        (clk_i),
      .test_en_i    (test_en_i),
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

endmodule
