../../../rtl/bkw_pkg.sv
../../../rtl/bkw_ubtb.sv
+incdir+../common
tb_ubtb.sv
