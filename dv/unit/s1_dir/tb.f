../../../rtl/bkw_pkg.sv
../../tb/bkw_ref_rules_pkg.sv
../../../rtl/bkw_s1_dir.sv
+incdir+../common
tb_s1_dir.sv
