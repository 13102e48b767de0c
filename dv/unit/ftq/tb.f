../../../rtl/bkw_pkg.sv
../../tb/bkw_ref_rules_pkg.sv
../../../rtl/bkw_ftq_patch.sv
../../../rtl/bkw_ftq_record.sv
../../../rtl/bkw_ftq_snoop.sv
../../../rtl/bkw_ftq.sv
+incdir+../common
tb_ftq.sv
