-F ../../rtl/macros/bkw_macros.f
-F ../../rtl/bkw_bpu.f
tb_bpu_reset.sv
