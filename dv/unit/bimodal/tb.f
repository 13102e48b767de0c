-F ../../../rtl/macros/bkw_macros.f
../../../rtl/bkw_pkg.sv
../../tb/bkw_ref_rules_pkg.sv
../../../rtl/bkw_sram_1rw.sv
../../../rtl/bkw_bimodal.sv
../../../rtl/bkw_bim_train.sv
+incdir+../common
tb_bimodal.sv
