-F ../../../rtl/macros/bkw_macros.f
../../../rtl/bkw_pkg.sv
../../tb/bkw_ref_rules_pkg.sv
../../../rtl/bkw_sram_1rw.sv
../../../rtl/bkw_btb.sv
../../../rtl/bkw_pred_form.sv
+incdir+../common
tb_btb.sv
