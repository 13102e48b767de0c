../../../rtl/bkw_pkg.sv
../../tb/bkw_ref_rules_pkg.sv
../../../rtl/bkw_btb_train.sv
bkw_bim_train.sv
bkw_tage_train.sv
../../../rtl/bkw_train_fwd.sv
../../../rtl/bkw_update.sv
+incdir+../common
tb_update_rule.sv
