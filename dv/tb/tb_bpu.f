+incdir+.
-F ../../rtl/macros/bkw_macros.f
-F ../../rtl/bkw_bpu.f
bkw_ref_rules_pkg.sv
bkw_ref_pkg.sv
bkw_tb_monitor.sv
bkw_tb_pkg.sv
bkw_tb_macro_watch.sv
bkw_tb_cover.sv
tb_bpu.sv
