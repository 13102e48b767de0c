// Ports the monitor does not read yet stay so that the testbench connects every
// DUT port. The sampling process is testbench code and uses blocking assignments.
// tage_wr_i may be left open while the design has no tagged tables. The model
// then checks TAGE only when +tage is given. sc_wr_i works the same way for the
// corrector, with +sc, and ras_train_i for the return stack and the indirect
// predictor, with +tgt.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */
module bkw_tb_monitor
  import bkw_pkg::bkw_fetch_t, bkw_pkg::bkw_resolve_t, bkw_pkg::bkw_commit_t,
      bkw_pkg::bkw_maint_req_t, bkw_pkg::bkw_ctx_t, bkw_pkg::bkw_spec_t, bkw_pkg::bkw_ftq_entry_t,
      bkw_pkg::bkw_btb_wr_t, bkw_pkg::bkw_vic_rd_t, bkw_pkg::bkw_l2_victim_t, bkw_pkg::bkw_l2_wr_t,
      bkw_pkg::bkw_l2_rd_t, bkw_pkg::bkw_bim_wr_t,
      bkw_pkg::bkw_tage_wr_t, bkw_pkg::bkw_imli_wr_t, bkw_pkg::bkw_ind_wr_t, bkw_pkg::bkw_ind_req_t,
      bkw_pkg::bkw_ras_train_t, bkw_pkg::bkw_rd_req_t, bkw_pkg::bkw_ftq_wr_t,
      bkw_pkg::bkw_redirect_t, bkw_pkg::bkw_sweep_t, bkw_pkg::vaddr_t, bkw_pkg::bkw_sc_wr_t;
  import bkw_ref_rules_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // DUT top-level ports
    input  logic                 test_en_i,
    input  logic                 fetch_valid_i,
    input  logic                 fetch_ready_i,
    input  bkw_fetch_t           fetch_i,
    input  logic           [1:0] resolve_valid_i,
    input  bkw_resolve_t   [1:0] resolve_i,
    input  logic           [1:0] commit_valid_i,
    input  bkw_commit_t    [1:0] commit_i,
    input  logic                 maint_valid_i,
    input  logic                 maint_ready_i,
    input  bkw_maint_req_t       maint_i,
    input  logic                 maint_done_i,
    input  bkw_ctx_t             ctx_i,
    input  logic                 pwr_req_i,
    input  logic                 pwr_ack_i,
    // Observation nets inside bkw_bpu
    input  bkw_rd_req_t          early_rd_i,
    input  bkw_rd_req_t          bim_rd_i,
    input  bkw_rd_req_t          late_rd_i,
    input  logic                 s1_redirect_i,
    input  logic                 s2_redirect_i,
    input  bkw_redirect_t        be_redirect_i,
    input  bkw_ftq_wr_t          ftq_wr_i,
    input  bkw_btb_wr_t          btb_wr_i,
    input  bkw_bim_wr_t          bim_wr_i,
    input  bkw_tage_wr_t   [7:0] tage_wr_i,
    input  bkw_sc_wr_t           sc_wr_i,
    input  bkw_imli_wr_t         imli_wr_i,
    input  bkw_spec_t            spec_i,
    input  bkw_ind_req_t         ind_rd_i,
    input  bkw_ind_wr_t          ind_wr_i,
    input  bkw_ras_train_t       ras_train_i,
    input  logic                 rule_valid_i,
    input  vaddr_t               ras_s0_addr_i,
    input  logic                 train_valid_i,
    input  logic                 train_ready_i,
    input  bkw_ftq_entry_t       train_entry_i,
    input  bkw_sweep_t           sweep_i,
    input  logic                 l2_hold_i,
    input  logic                 l2_trig_i,
    input  logic                 l2_load_i,
    input  bkw_vic_rd_t          vic_rd_i,
    input  bkw_l2_victim_t       l2_vic_i,
    input  logic           [3:0] vic_lost_i,
    input  bkw_l2_wr_t           l2_wr_i,
    input  logic           [3:0] l2_vic_drop_i,
    input  bkw_l2_rd_t           l2_rd_i,
    output int unsigned          mismatches_o
);
  import bkw_ref_pkg::*;

  bkw_ref_model    model;
  int unsigned     predictions_compared;
  int unsigned     writes_compared;
  int unsigned     mismatches;
  longint          cycle;
  bit              boot_seen;
  bit              tage_decided;

  // TAGE metrics
  int unsigned     tage_reads_no_cond;  // target 0
  longint unsigned tage_columns;
  longint unsigned cond_trained;

  initial begin
    model = new();
    predictions_compared = 0;
    writes_compared = 0;
    mismatches = 0;
    cycle = 0;
    tage_decided = 1'b0;
    tage_reads_no_cond = 0;
    tage_columns = 0;
    cond_trained = 0;
  end

  function automatic logic [7:0] tage_valid();
    logic [7:0] valid;
    for (int t = 0; t < TageTables; t++) valid[t] = tage_wr_i[t].valid;
    return valid;
  endfunction

  // Tagged write columns per trained conditional branch
  function automatic real tage_write_rate();
    return model.tage_write_rate();
  endfunction

  assign mismatches_o = mismatches;

  // Inputs are sampled at the rising edge, so every net holds its value from the
  // cycle that ends there. DUT inputs must change away from that edge.
  always @(posedge clk_i) begin
    cycle++;
    model.cycle = cycle;

    if (!rst_ni) begin
      model.reset();
      model.next_pc = ctx_i.boot_addr;
      boot_seen = 1'b0;
    end else begin
      if (!boot_seen) model.next_pc = ctx_i.boot_addr;

      // An open tage_wr_i reads as unknown
      if (!tage_decided) begin
        tage_decided  = 1'b1;
        model.tage_on = $test$plusargs("tage") || !$isunknown(tage_valid());
        model.sc_on   = $test$plusargs("sc") || !$isunknown(sc_wr_i);
        model.tgt_on  = $test$plusargs("tgt") || !$isunknown(ras_train_i.valid);
        model.l2_on   = $test$plusargs("l2") || !$isunknown(l2_rd_i.valid);
      end

      // SWEEPS AND MAINTENANCE
      model.sweep(sweep_i);
      model.tgt_sweep(sweep_i);
      if (maint_valid_i && maint_ready_i) model.maint_accept(maint_i);
      model.l2_hold_check(l2_hold_i);
      if (maint_done_i) model.maint_done();

      // FETCH PORT
      model.fetch_port(fetch_valid_i, fetch_ready_i, fetch_i);

      // S1 FIRE, FROM THE READS AND THE S2 WRITE
      model.s1_step(late_rd_i.valid === 1'b1, ftq_wr_i.valid === 1'b1 && !be_redirect_i.valid);
      if (s1_redirect_i && !be_redirect_i.valid) model.tgt_s1_redirect();

      // LATE, EARLY AND BIMODAL READS
      if (late_rd_i.valid) model.late_read(late_rd_i);
      model.bim_read_check(early_rd_i, bim_rd_i);
      if (early_rd_i.valid) begin
        model.early_read(early_rd_i);
        model.tgt_early_read(ras_s0_addr_i, !$isunknown(ras_s0_addr_i));
      end else if (bim_rd_i.valid) begin
        model.bim_read(bim_rd_i);
      end else if (!be_redirect_i.valid) begin
        // A second redirect discards S0's block and sets a check of its own
        model.early_read_missing();
      end
      model.tgt_ind_read(ind_rd_i, early_rd_i.valid === 1'b1);
      model.tgt_redirect_check(spec_i.ras, early_rd_i.valid, ras_s0_addr_i, !$isunknown(
                               ras_s0_addr_i));

      // TABLE WRITES
      model.l2_vic_now = l2_vic_i;
      model.vic_lost_now = vic_lost_i;
      if (btb_wr_i.valid) model.btb_write(btb_wr_i);
      if (bim_wr_i.valid) model.bim_write(bim_wr_i);
      if (model.tage_on)
        for (int t = 0; t < TageTables; t++)
        if (tage_wr_i[t].valid === 1'b1) model.tage_write(t, tage_wr_i[t]);
      if (model.sc_on) model.sc_rule_stage(sc_wr_i, imli_wr_i);
      if (model.tgt_on) model.tgt_rule_stage(rule_valid_i, ind_wr_i, ras_train_i);

      // L2 BTB
      model.l2_step(l2_hold_i, l2_trig_i, l2_load_i, l2_rd_i, vic_rd_i, l2_vic_i, vic_lost_i,
                    l2_wr_i, l2_vic_drop_i, early_rd_i, early_rd_i.valid || bim_rd_i.valid);

      // RESOLVE, COMMIT AND S2 WRITE
      void'(model.resolve(resolve_valid_i, resolve_i, be_redirect_i));
      model.commit(commit_valid_i, commit_i);
      if (be_redirect_i.valid) begin
        model.squash_all();
      end else begin
        model.s2_redirect_now = s2_redirect_i;
        if (ftq_wr_i.valid) model.ftq_write(ftq_wr_i);
        if (s2_redirect_i) model.squash_all();
        else if (s1_redirect_i) model.s1_squash(early_rd_i.valid || bim_rd_i.valid);
      end

      if (early_rd_i.valid || ftq_wr_i.valid) boot_seen = 1'b1;

      // TRAINING
      if (train_valid_i) model.train_offer();
      if (train_valid_i && train_ready_i) model.train(train_entry_i);
      model.write_deadlines();
    end

    predictions_compared = model.predictions;
    writes_compared = model.writes;
    mismatches = model.mismatches;
    tage_reads_no_cond = model.tage_reads_no_cond;
    tage_columns = model.tage_columns;
    cond_trained = model.cond_trained;
  end

  function automatic void report();
    model.final_check();
    mismatches = model.mismatches;
    model.report();
    model.report_corrector();
    model.report_targets();
  endfunction

  final report();

endmodule
/* verilator lint_on BLKSEQ */
/* verilator lint_on UNUSEDSIGNAL */
