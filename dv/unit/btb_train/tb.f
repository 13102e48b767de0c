../../../rtl/bkw_pkg.sv
../../tb/bkw_ref_rules_pkg.sv
../../../rtl/bkw_btb_train.sv
+incdir+../common
tb_btb_train.sv
