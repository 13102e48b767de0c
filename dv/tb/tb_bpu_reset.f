-F ../../rtl/macros/bkw_macros.f
-F ../../rtl/bkw_bpu.f
bkw_ref_rules_pkg.sv
tb_bpu_reset.sv
