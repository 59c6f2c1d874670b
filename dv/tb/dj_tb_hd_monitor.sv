module dj_tb_hd_monitor
  import dj_pkg::*;
#(
    parameter int unsigned PARTS = 4,
    parameter int unsigned LANES = 80
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               adm_valid_i,
    input dj_adm_t                            adm_i,
    input logic                               adm_ready_i,
    input logic                               done_valid_i,
    input dj_done_t                           done_i,
    input logic     [PARTS-1:0]               hd_we_i,
    input logic     [PARTS-1:0][HD_BUF_W-1:0] hd_buf_i,
    input logic     [PARTS-1:0][   COL_W-1:0] hd_col_i,
    input logic     [PARTS-1:0][   LANES-1:0] hd_data_i
);
  import dj_tb_pkg::hd_monitor;
  import dj_tb_pkg::HD_WORD_W;

  // writes before the result, so a result in the cycle of a write sees it
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      if (hd_monitor != null) hd_monitor.reset();
    end else if (hd_monitor != null) begin
      for (int part = 0; part < int'(PARTS); part++) begin
        if (hd_we_i[part]) begin
          hd_monitor.write(part, int'(hd_buf_i[part]), int'(hd_col_i[part]),
                           HD_WORD_W'(hd_data_i[part]));
        end
      end
      if (adm_valid_i && adm_ready_i) hd_monitor.admit(adm_i);
      if (done_valid_i) hd_monitor.done(done_i);
    end
  end
endmodule

bind dj_out dj_tb_hd_monitor #(
    .PARTS(CFG.parts),
    .LANES(CFG.lanes)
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
