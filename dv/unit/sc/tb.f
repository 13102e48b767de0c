../../../rtl/bkw_pkg.sv
../../tb/bkw_ref_rules_pkg.sv
../../../rtl/bkw_sc.sv
+incdir+../common
tb_sc.sv
