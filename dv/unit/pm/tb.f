../../../rtl/bkw_pkg.sv
../../../rtl/bkw_pm.sv
+incdir+../common
tb_pm.sv
