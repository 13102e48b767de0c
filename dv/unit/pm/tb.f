../../../rtl/bkw_pkg.sv
../../tb/bkw_ref_rules_pkg.sv
../../../rtl/bkw_pm.sv
+incdir+../common
tb_pm.sv
