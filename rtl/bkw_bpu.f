bkw_pkg.sv
bkw_reset_sync.sv
bkw_clock_gate.sv
bkw_sram_1rw.sv
bkw_rf_1r1w.sv
bkw_hist_fold.sv
bkw_hist.sv
bkw_ubtb.sv
bkw_s1_dir.sv
bkw_btb.sv
bkw_btb_train.sv
bkw_l2btb.sv
bkw_bimodal.sv
bkw_bim_train.sv
bkw_tage.sv
bkw_tage_train.sv
bkw_sc.sv
bkw_ind.sv
bkw_imli.sv
bkw_ftq_patch.sv
bkw_ftq_record.sv
bkw_ftq_snoop.sv
bkw_ftq.sv
bkw_train_fwd.sv
bkw_update.sv
bkw_pm.sv
bkw_ras.sv
bkw_pred_form.sv
bkw_pred_options.sv
bkw_pred_dir.sv
bkw_pred_pipe.sv
bkw_bpu.sv
