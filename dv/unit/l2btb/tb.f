-F ../../../rtl/macros/bkw_macros.f
../../../rtl/bkw_pkg.sv
../../../rtl/bkw_sram_1rw.sv
../../../rtl/bkw_l2btb.sv
+incdir+../common
tb_l2btb.sv
