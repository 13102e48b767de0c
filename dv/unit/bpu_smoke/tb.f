-F ../../../rtl/macros/bkw_macros.f
-F ../../../rtl/bkw_bpu.f
../../tb/bkw_ref_rules_pkg.sv
tb_bpu_smoke.sv
