../../../rtl/bkw_pkg.sv
../../tb/bkw_ref_rules_pkg.sv
../../tb/bkw_ref_pkg.sv
tb_ref_model.sv
