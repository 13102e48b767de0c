// FTQ with four entries for equivalence proofs of its rows.
module bkw_ftq_small
  import bkw_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  bkw_ftq_wr_t                       wr_i,
    output logic                              alloc_ready_o,
    output ftq_idx_t                          alloc_idx_o,
    output logic                              fetch_valid_o,
    input  logic                              fetch_ready_i,
    output bkw_fetch_t                        fetch_o,
    input  logic                [1:0]         resolve_valid_i,
    input  bkw_resolve_t        [1:0]         resolve_i,
    input  logic                [1:0]         commit_valid_i,
    input  bkw_commit_t         [1:0]         commit_i,
    output bkw_redirect_t                     redirect_o,
    output bkw_hist_upd_t                     repair_o,
    output bkw_l2_trig_t                      trig_o,
    input  epoch_t                            epoch_i,
    output logic                              train_valid_o,
    output bkw_ftq_entry_t                    train_entry_o,
    input  logic                              train_ready_i,
    input  bkw_btb_wr_t                       btb_wr_i,
    input  bkw_bim_wr_t                       bim_wr_i,
    input  bkw_tage_wr_t [BKW_CFG.tage_tables-1:0] tage_wr_i,
    input  bkw_sweep_t                        sweep_i,
    input  logic                              s0_fire_i,
    input  logic                              s1_fire_i,
    input  bkw_rd_req_t                       s1_blk_i,
    input  bkw_slot_t           [1:0]         s1_slot_i,
    output ftq_ptr_t                          commit_ptr_o,
    output ftq_ptr_t                          train_ptr_o,
    output ftq_ptr_t                          alloc_ptr_o
);

  function automatic bkw_cfg_t small_cfg();
    bkw_cfg_t cfg;
    cfg = BKW_CFG;
    cfg.ftq_entries = 4;
    return cfg;
  endfunction

  bkw_ftq #(
      .Cfg(small_cfg())
  ) u_ftq (
      .*
  );

endmodule
