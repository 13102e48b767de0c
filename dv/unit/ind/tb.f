../../../rtl/bkw_pkg.sv
../../tb/bkw_ref_rules_pkg.sv
../../../rtl/bkw_ind.sv
+incdir+../common
tb_ind.sv
