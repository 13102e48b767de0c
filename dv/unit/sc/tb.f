../../../rtl/bkw_pkg.sv
../../../rtl/bkw_sc.sv
+incdir+../common
tb_sc.sv
