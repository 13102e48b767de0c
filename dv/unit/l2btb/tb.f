-F ../../../rtl/macros/bkw_macros.f
../../../rtl/bkw_pkg.sv
../../tb/bkw_ref_rules_pkg.sv
../../../rtl/bkw_sram_1rw.sv
../../../rtl/bkw_l2btb_region.sv
../../../rtl/bkw_l2btb.sv
+incdir+../common
tb_l2btb.sv
