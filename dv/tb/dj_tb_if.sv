interface dj_tb_if (
    input logic clk
);
  import dj_pkg::*;

  logic             rst_n;
  longint unsigned  cycle;

  dj_axil_req_t     axil_req;
  dj_axil_rsp_t     axil_rsp;
  logic             irq;

  dj_llr_axis_t     s_llr;
  logic             s_llr_ready;
  dj_out_axis_t     m_out;
  logic             m_out_ready;

  dj_enc_in_axis_t  s_enc;
  logic             s_enc_ready;
  dj_enc_out_axis_t m_enc;
  logic             m_enc_ready;

endinterface
