../../../rtl/bkw_pkg.sv
../../../rtl/bkw_s1_dir.sv
+incdir+../common
tb_s1_dir.sv
