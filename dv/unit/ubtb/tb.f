../../../rtl/bkw_pkg.sv
../../tb/bkw_ref_rules_pkg.sv
../../../rtl/bkw_ubtb.sv
+incdir+../common
tb_ubtb.sv
