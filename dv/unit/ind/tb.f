../../../rtl/bkw_pkg.sv
../../../rtl/bkw_ind.sv
+incdir+../common
tb_ind.sv
