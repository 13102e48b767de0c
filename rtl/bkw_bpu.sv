// Branch prediction unit top level, wiring only.
module bkw_bpu
  import bkw_pkg::*;
#(
    parameter bkw_cfg_t Cfg = BKW_CFG,
    parameter type fetch_t = bkw_fetch_t,
    parameter type resolve_t = bkw_resolve_t,
    parameter type commit_t = bkw_commit_t,
    parameter type maint_req_t = bkw_maint_req_t,
    parameter type ctx_t = bkw_ctx_t
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             test_en_i,
    output logic             fetch_valid_o,
    input  logic             fetch_ready_i,
    output fetch_t           fetch_o,
    input  logic       [1:0] resolve_valid_i,
    input  resolve_t   [1:0] resolve_i,
    input  logic       [1:0] commit_valid_i,
    input  commit_t    [1:0] commit_i,
    input  logic             maint_valid_i,
    output logic             maint_ready_o,
    input  maint_req_t       maint_i,
    output logic             maint_done_o,
    input  ctx_t             ctx_i,
    input  logic             pwr_req_i,
    output logic             pwr_ack_o
);

  // RESET AND CLOCKS
  logic rst_n;
  logic btb_clk;
  logic bim_clk;
  logic tage_clk;
  logic sc_clk;
  logic ind_clk;
  logic l2_clk;

  bkw_reset_sync u_reset_sync (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .test_en_i(test_en_i),
      .rst_no   (rst_n)
  );

  logic [NumGroups-1:0] clk_en;
  logic [NumGroups-1:0] group_busy;

  bkw_clock_gate u_btb_clock_gate (
      .clk_i    (clk_i),
      .en_i     (clk_en[GRP_BTB]),
      .test_en_i(test_en_i),
      .clk_o    (btb_clk)
  );

  bkw_clock_gate u_bim_clock_gate (
      .clk_i    (clk_i),
      .en_i     (clk_en[GRP_BIM]),
      .test_en_i(test_en_i),
      .clk_o    (bim_clk)
  );

  bkw_clock_gate u_tage_clock_gate (
      .clk_i    (clk_i),
      .en_i     (clk_en[GRP_TAGE]),
      .test_en_i(test_en_i),
      .clk_o    (tage_clk)
  );

  bkw_clock_gate u_sc_clock_gate (
      .clk_i    (clk_i),
      .en_i     (clk_en[GRP_SC]),
      .test_en_i(test_en_i),
      .clk_o    (sc_clk)
  );

  bkw_clock_gate u_ind_clock_gate (
      .clk_i    (clk_i),
      .en_i     (clk_en[GRP_IND]),
      .test_en_i(test_en_i),
      .clk_o    (ind_clk)
  );

  bkw_clock_gate u_l2_clock_gate (
      .clk_i    (clk_i),
      .en_i     (clk_en[GRP_L2]),
      .test_en_i(test_en_i),
      .clk_o    (l2_clk)
  );

  // PREDICTION NETS
  bkw_rd_req_t                           s0_blk;
  bkw_rd_req_t                           s1_blk;
  bkw_rd_req_t                           early_rd;
  bkw_rd_req_t                           bim_rd;
  bkw_rd_req_t                           late_rd;
  bkw_rd_req_t                           ubtb_lookup;
  bkw_ubtb_resp_t                        ubtb_resp;
  bkw_ubtb_train_t                       ubtb_train;
  bkw_s1_dir_rd_t                        s1_dir_rd;
  bkw_s1_dir_resp_t                      s1_dir_resp;
  bkw_s1_dir_wr_t                        s1_dir_wr;
  bkw_s1_dir_rd_t                        veto_rd;
  bkw_s1_dir_resp_t                      veto_resp;
  bkw_btb_resp_t                         btb_resp;
  bkw_bim_row_t                          bim_read_row;
  bkw_hist_upd_t                         hist_other;
  bkw_hist_upd_t                         hist_s1;
  bkw_hist_upd_t                         ras_upd;  // the final update, for the return stack
  bkw_spec_t                             hist_spec;
  bkw_spec_t                             spec;  // history state with the return-stack fields
  path_t                                 path_reg;
  imli_t                                 imli_reg;
  bkw_leave_t                            leave;
  logic                                  s1_redirect;
  logic                                  s2_redirect;
  logic                                  s0_fire;
  logic                                  s1_fire;
  logic                                  s2_tage;

  // TAGE NETS
  bkw_tage_req_t                         tage_req;
  bkw_bank_use_t   [Cfg.tage_tables-1:0] tage_bank;
  logic            [                1:0] tage_base_dir;
  tage_use_alt_t                         tage_use_alt;
  bkw_tage_meta_t                        tage_meta;
  bkw_tage_wr_t    [Cfg.tage_tables-1:0] tage_wr;
  logic                                  tage_busy;
  logic                                  tage_pwr_off;

  // CORRECTOR NETS
  bkw_sc_rd_t                            sc_rd;
  bkw_sc_s1_t                            sc_s1;
  bkw_sc_opts_t    [                1:0] sc_opts;
  logic            [    OhPositions-1:0] imli_oh;
  bkw_ftq_entry_t                        rule_entry;
  logic                                  sc_train;
  logic                                  rule_valid;
  logic                                  ind_train;
  bkw_sc_wr_t                            sc_wr;
  bkw_imli_wr_t                          imli_wr;
  logic                                  sc_busy;
  logic                                  imli_busy;

  // INDIRECT AND RETURN-STACK NETS
  bkw_ind_req_t                          ind_rd;
  bkw_ind_resp_t                         ind_base;
  bkw_ind_resp_t                         ind_s1;
  bkw_ind_wr_t                           ind_wr;
  logic                                  ind_busy;
  bkw_ras_ckpt_t                         ras_spec;
  bkw_ras_ckpt_t                         ras_s1_snap;
  bkw_ras_ckpt_t                         ras_s2_snap;
  bkw_upd_src_t                          ras_upd_src;
  vaddr_t                                ras_s0_addr;
  vaddr_t                                ras_s1_addr;
  bkw_ras_train_t                        ras_train;

  // L2 AND VICTIM NETS
  logic                                  l2_hold;
  logic                                  l2_pwr_off;
  logic                                  l2_trig;
  logic                                  l2_load;
  bkw_l2_resp_t                          l2_resp;
  bkw_l2_rd_t                            l2_rd;
  bkw_vic_rd_t                           vic_rd;
  bkw_btb_row_t                          side_row;
  bkw_btb_row_t                          s1_row;
  bkw_l2_victim_t                        l2_vic;
  logic            [   Cfg.btb_ways-1:0] vic_lost;
  bkw_l2_wr_t                            l2_wr;
  logic            [   Cfg.btb_ways-1:0] l2_vic_drop;
  logic                                  l2_busy;

  // QUEUE AND TRAINING NETS
  bkw_ftq_wr_t                           ftq_wr;
  logic                                  alloc_ready;
  ftq_idx_t                              alloc_idx;
  bkw_redirect_t                         be_redirect;
  bkw_hist_upd_t                         be_repair;
  logic                                  train_valid;
  logic                                  train_ready;
  bkw_ftq_entry_t                        train_entry;
  bkw_btb_wr_t                           btb_wr;
  bkw_bim_wr_t                           bim_wr;
  logic                                  stall_early;
  logic                                  stall_late;
  bkw_sweep_t                            sweep;
  ftq_ptr_t                              commit_ptr;
  ftq_ptr_t                              train_ptr;
  ftq_ptr_t                              alloc_ptr;
  logic                                  btb_busy;
  logic                                  bim_busy;
  logic                                  update_busy;
  logic            [      NumGroups-1:0] update_group_busy;

  // PREDICTION PIPELINE
  bkw_pred_pipe #(
      .Cfg  (Cfg),
      .ctx_t(ctx_t)
  ) u_pred_pipe (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .ctx_i          (ctx_i),
      .sweep_i        (sweep),
      .s0_blk_o       (s0_blk),
      .s1_blk_o       (s1_blk),
      .early_rd_o     (early_rd),
      .bim_rd_o       (bim_rd),
      .late_rd_o      (late_rd),
      .ubtb_lookup_o  (ubtb_lookup),
      .ubtb_resp_i    (ubtb_resp),
      .ubtb_train_o   (ubtb_train),
      .s1_dir_rd_o    (s1_dir_rd),
      .s1_dir_resp_i  (s1_dir_resp),
      .s1_dir_wr_o    (s1_dir_wr),
      .veto_rd_o      (veto_rd),
      .veto_resp_i    (veto_resp),
      .btb_resp_i     (btb_resp),
      .bim_row_i      (bim_read_row),
      .spec_i         (spec),
      .path_reg_i     (path_reg),
      .imli_reg_i     (imli_reg),
      .leave_i        (leave),
      .hist_other_o   (hist_other),
      .hist_s1_o      (hist_s1),
      .ras_upd_src_o  (ras_upd_src),
      .alloc_ready_i  (alloc_ready),
      .alloc_idx_i    (alloc_idx),
      .ftq_wr_o       (ftq_wr),
      .be_redirect_i  (be_redirect),
      .stall_early_i  (stall_early),
      .stall_late_i   (stall_late),
      .tage_req_o     (tage_req),
      .tage_base_dir_o(tage_base_dir),
      .tage_meta_i    (tage_meta),
      .sc_rd_o        (sc_rd),
      .sc_s1_o        (sc_s1),
      .sc_opts_i      (sc_opts),
      .imli_oh_i      (imli_oh),
      .ind_rd_o       (ind_rd),
      .ind_base_i     (ind_base),
      .ind_s1_i       (ind_s1),
      .ras_s0_addr_i  (ras_s0_addr),
      .ras_s1_snap_o  (ras_s1_snap),
      .ras_s1_addr_i  (ras_s1_addr),
      .ras_s2_snap_o  (ras_s2_snap),
      .s1_redirect_o  (s1_redirect),
      .s2_redirect_o  (s2_redirect),
      .s0_fire_o      (s0_fire),
      .s1_fire_o      (s1_fire),
      .s2_tage_o      (s2_tage)
  );

  bkw_ubtb #(
      .Cfg(Cfg)
  ) u_ubtb (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .lookup_i(ubtb_lookup),
      .resp_o  (ubtb_resp),
      .train_i (ubtb_train),
      .sweep_i (sweep)
  );

  bkw_s1_dir #(
      .Cfg(Cfg)
  ) u_s1_dir (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .rd_i       (s1_dir_rd),
      .resp_o     (s1_dir_resp),
      .veto_rd_i  (veto_rd),
      .veto_resp_o(veto_resp),
      .wr_i       (s1_dir_wr),
      .sweep_i    (sweep)
  );

  bkw_hist #(
      .Cfg(Cfg)
  ) u_hist (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .repair_i  (be_repair),
      .upd_i     (hist_other),
      .s1_upd_i  (hist_s1),
      .spec_o    (hist_spec),
      .path_reg_o(path_reg),
      .imli_reg_o(imli_reg),
      .leave_o   (leave)
  );

  // The stack reads the valid bit, the operation and its own fields of the base. The rest
  // stays zero, which keeps a second copy of the whole update select out of the netlist.
  always_comb begin
    ras_upd = '0;
    ras_upd.valid = hist_s1.valid || hist_other.valid;
    if (hist_s1.valid) begin
      ras_upd.op = hist_s1.op;
      ras_upd.base.ras = hist_s1.base.ras;
    end else begin
      ras_upd.op = hist_other.op;
      ras_upd.base.ras = hist_other.base.ras;
    end
  end

  bkw_ras #(
      .Cfg(Cfg)
  ) u_ras (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .repair_i (be_repair),
      .upd_i    (ras_upd),
      .upd_src_i(ras_upd_src),
      .spec_o   (ras_spec),
      .s0_addr_o(ras_s0_addr),
      .s1_snap_i(ras_s1_snap),
      .s1_addr_o(ras_s1_addr),
      .s2_snap_i(ras_s2_snap),
      .train_i  (rule_valid),
      .entry_i  (rule_entry),
      .train_o  (ras_train)
  );

  always_comb begin
    spec     = hist_spec;
    spec.ras = ras_spec;
  end

  // EARLY TABLES
  bkw_btb #(
      .Cfg(Cfg)
  ) u_btb (
      .clk_i     (btb_clk),
      .rst_ni    (rst_n),
      .rd_i      (early_rd),
      .resp_o    (btb_resp),
      .wr_i      (btb_wr),
      .sweep_i   (sweep),
      .l2_i      (l2_resp),
      .l2_load_o (l2_load),
      .vic_rd_i  (vic_rd),
      .side_row_o(side_row),
      .s1_row_o  (s1_row),
      .busy_o    (btb_busy)
  );

  bkw_bimodal #(
      .Cfg(Cfg)
  ) u_bimodal (
      .clk_i  (bim_clk),
      .rst_ni (rst_n),
      .rd_i   (bim_rd),
      .row_o  (bim_read_row),
      .wr_i   (bim_wr),
      .sweep_i(sweep),
      .busy_o (bim_busy)
  );

  // L2 BTB
  bkw_l2btb #(
      .Cfg(Cfg)
  ) u_l2btb (
      .clk_i     (l2_clk),
      .rst_ni    (rst_n),
      .rd_i      (early_rd),
      .s0_fire_i (s0_fire),
      .trig_i    (l2_trig),
      .load_i    (l2_load),
      .hold_i    (l2_hold),
      .sweep_i   (sweep),
      .pwr_off_i (l2_pwr_off),
      .victim_i  (l2_vic),
      .resp_o    (l2_resp),
      .rd_o      (l2_rd),
      .wr_o      (l2_wr),
      .vic_drop_o(l2_vic_drop),
      .busy_o    (l2_busy)
  );

  // LATE TABLES
  bkw_tage #(
      .Cfg(Cfg)
  ) u_tage (
      .clk_i     (tage_clk),
      .rst_ni    (rst_n),
      .s1_i      (tage_req),
      .bank_o    (tage_bank),
      .rd_i      (late_rd.valid),
      .base_dir_i(tage_base_dir),
      .use_alt_i (tage_use_alt),
      .meta_o    (tage_meta),
      .wr_i      (tage_wr),
      .sweep_i   (sweep),
      .pwr_off_i (tage_pwr_off),
      .busy_o    (tage_busy)
  );

  // CORRECTOR AND IMLI OUTCOME HISTORY
  bkw_sc #(
      .Cfg(Cfg)
  ) u_sc (
      .clk_i  (sc_clk),
      .rst_ni (rst_n),
      .rd_i   (sc_rd),
      .s1_i   (sc_s1),
      .s1_o   (sc_opts),
      .train_i(sc_train),
      .entry_i(rule_entry),
      .wr_o   (sc_wr),
      .sweep_i(sweep),
      .busy_o (sc_busy)
  );

  bkw_imli #(
      .Cfg(Cfg)
  ) u_imli (
      .clk_i    (sc_clk),
      .rst_ni   (rst_n),
      .rd_pc_i  (s0_blk.pc),
      .rd_imli_i(spec.imli),
      .oh_o     (imli_oh),
      .train_i  (sc_train),
      .entry_i  (rule_entry),
      .wr_o     (imli_wr),
      .sweep_i  (sweep),
      .busy_o   (imli_busy)
  );

  // INDIRECT PREDICTOR
  bkw_ind #(
      .Cfg(Cfg)
  ) u_ind (
      .clk_i  (ind_clk),
      .rst_ni (rst_n),
      .rd_i   (ind_rd),
      .base_o (ind_base),
      .s1_o   (ind_s1),
      .train_i(ind_train),
      .entry_i(rule_entry),
      .wr_o   (ind_wr),
      .sweep_i(sweep),
      .busy_o (ind_busy)
  );

  // FETCH TARGET QUEUE
  bkw_ftq #(
      .Cfg(Cfg)
  ) u_ftq (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .wr_i           (ftq_wr),
      .alloc_ready_o  (alloc_ready),
      .alloc_idx_o    (alloc_idx),
      .fetch_valid_o  (fetch_valid_o),
      .fetch_ready_i  (fetch_ready_i),
      .fetch_o        (fetch_o),
      .resolve_valid_i(resolve_valid_i),
      .resolve_i      (resolve_i),
      .commit_valid_i (commit_valid_i),
      .commit_i       (commit_i),
      .redirect_o     (be_redirect),
      .repair_o       (be_repair),
      .trig_o         (l2_trig),
      .train_valid_o  (train_valid),
      .train_entry_o  (train_entry),
      .train_ready_i  (train_ready),
      .btb_wr_i       (btb_wr),
      .bim_wr_i       (bim_wr),
      .tage_wr_i      (tage_wr),
      .sweep_i        (sweep),
      .s0_fire_i      (s0_fire),
      .s1_fire_i      (s1_fire),
      .s1_blk_i       (s1_blk),
      .s1_slot_i      (btb_resp.slot),
      .commit_ptr_o   (commit_ptr),
      .train_ptr_o    (train_ptr),
      .alloc_ptr_o    (alloc_ptr)
  );

  // TRAINING
  bkw_update #(
      .Cfg(Cfg)
  ) u_update (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .vic_rd_o     (vic_rd),
      .side_row_i   (side_row),
      .s1_row_i     (s1_row),
      .l2_vic_o     (l2_vic),
      .vic_lost_o   (vic_lost),
      .train_valid_i(train_valid),
      .train_entry_i(train_entry),
      .train_ready_o(train_ready),
      .s0_blk_i     (s0_blk),
      .s1_blk_i     (s1_blk),
      .tage_bank_i  (tage_bank),
      .sweep_i      (sweep),
      .be_redirect_i(be_redirect.valid),
      .s0_fire_i    (s0_fire),
      .stall_early_o(stall_early),
      .stall_late_o (stall_late),
      .btb_wr_o     (btb_wr),
      .bim_wr_o     (bim_wr),
      .tage_wr_o    (tage_wr),
      .use_alt_o    (tage_use_alt),
      .rule_entry_o (rule_entry),
      .rule_valid_o (rule_valid),
      .sc_train_o   (sc_train),
      .ind_train_o  (ind_train),
      .group_busy_o (update_group_busy),
      .busy_o       (update_busy)
  );

  // SWEEPS, MAINTENANCE AND POWER
  always_comb begin
    group_busy           = update_group_busy;
    group_busy[GRP_BTB]  = group_busy[GRP_BTB] || btb_busy;
    group_busy[GRP_BIM]  = group_busy[GRP_BIM] || bim_busy;
    group_busy[GRP_TAGE] = group_busy[GRP_TAGE] || tage_busy;
    group_busy[GRP_SC]   = group_busy[GRP_SC] || sc_busy || imli_busy;
    group_busy[GRP_IND]  = group_busy[GRP_IND] || ind_busy;
    group_busy[GRP_L2]   = group_busy[GRP_L2] || l2_busy;
  end

  bkw_pm #(
      .Cfg        (Cfg),
      .maint_req_t(maint_req_t)
  ) u_pm (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .maint_valid_i (maint_valid_i),
      .maint_ready_o (maint_ready_o),
      .maint_i       (maint_i),
      .maint_done_o  (maint_done_o),
      .pwr_req_i     (pwr_req_i),
      .pwr_ack_o     (pwr_ack_o),
      .commit_ptr_i  (commit_ptr),
      .train_ptr_i   (train_ptr),
      .alloc_ptr_i   (alloc_ptr),
      .s2_tage_i     (s2_tage),
      .group_busy_i  (group_busy),
      .sweep_o       (sweep),
      .tage_pwr_off_o(tage_pwr_off),
      .l2_pwr_off_o  (l2_pwr_off),
      .l2_hold_o     (l2_hold),
      .clk_en_o      (clk_en)
  );

  // The return stack belongs to no clock group. The overrides, the summary busy flag, the
  // rule-stage writes and the L2 reads, writes and counters are left for the testbench.
  logic unused_nets;

  assign unused_nets = ^{late_rd, s1_redirect, s2_redirect, clk_en, update_busy, sc_wr, imli_wr,
                        ind_wr, ras_train, vic_lost, l2_wr, l2_rd, l2_vic_drop};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_read_in_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    sweep.active[GRP_BTB] || sweep.active[GRP_BIM] |-> !early_rd.valid);

  a_no_bim_read_in_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    sweep.active[GRP_BIM] |-> !bim_rd.valid);

  a_bim_read_with_early :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    early_rd.valid |-> bim_rd.valid);

  a_no_tage_read_in_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    sweep.active[GRP_TAGE] |-> !late_rd.valid && !tage_req.valid);

  a_late_read_bank_free :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    late_rd.valid |-> (tage_req.valid && !stall_late));

  // S1 is empty in the cycle after a back-end redirect, so only the early tables need the
  // update engine's restart rule. A second redirect in that cycle discards the block, and a
  // stall there costs nothing.
  a_restart_no_stall :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    be_redirect.valid ##1 !be_redirect.valid |-> !stall_early && !stall_late);

  a_write_at_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_n) ftq_wr.valid |-> ftq_wr.idx == alloc_idx);

  a_one_override :
  assert property (@(posedge clk_i) disable iff (!rst_n) $onehot0(
      {be_redirect.valid, s2_redirect, s1_redirect}
  ));

  a_train_handshake :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    train_valid && !train_ready |=> train_valid);
`endif

endmodule
