// Prediction pipeline joined to the micro-BTB as in the top level.
module bkw_pipe_ubtb
  import bkw_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  bkw_ctx_t      ctx_i,
    input  bkw_sweep_t    sweep_i,
    output bkw_rd_req_t   s0_blk_o,
    output bkw_rd_req_t   s1_blk_o,
    output bkw_rd_req_t   early_rd_o,
    output bkw_rd_req_t   late_rd_o,
    input  bkw_btb_resp_t btb_resp_i,
    input  bkw_bim_row_t  bim_row_i,
    input  bkw_spec_t     spec_i,
    input  bkw_leave_t    leave_i,
    output bkw_hist_upd_t hist_upd_o,
    input  logic          alloc_ready_i,
    input  ftq_idx_t      alloc_idx_i,
    output bkw_ftq_wr_t   ftq_wr_o,
    input  bkw_redirect_t be_redirect_i,
    input  logic          stall_early_i,
    input  logic          stall_late_i,
    output logic          s1_redirect_o,
    output logic          s2_redirect_o
);

  bkw_rd_req_t     ubtb_lookup;
  bkw_ubtb_resp_t  ubtb_resp;
  bkw_ubtb_train_t ubtb_train;

  bkw_pred_pipe u_pred_pipe (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ctx_i        (ctx_i),
      .sweep_i      (sweep_i),
      .s0_blk_o     (s0_blk_o),
      .s1_blk_o     (s1_blk_o),
      .early_rd_o   (early_rd_o),
      .late_rd_o    (late_rd_o),
      .ubtb_lookup_o(ubtb_lookup),
      .ubtb_resp_i  (ubtb_resp),
      .ubtb_train_o (ubtb_train),
      .btb_resp_i   (btb_resp_i),
      .bim_row_i    (bim_row_i),
      .spec_i       (spec_i),
      .leave_i      (leave_i),
      .hist_upd_o   (hist_upd_o),
      .alloc_ready_i(alloc_ready_i),
      .alloc_idx_i  (alloc_idx_i),
      .ftq_wr_o     (ftq_wr_o),
      .be_redirect_i(be_redirect_i),
      .stall_early_i(stall_early_i),
      .stall_late_i (stall_late_i),
      .s1_redirect_o(s1_redirect_o),
      .s2_redirect_o(s2_redirect_o)
  );

  bkw_ubtb u_ubtb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .lookup_i(ubtb_lookup),
      .resp_o  (ubtb_resp),
      .train_i (ubtb_train),
      .sweep_i (sweep_i)
  );

endmodule
