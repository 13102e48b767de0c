-F ../../../rtl/macros/bkw_macros.f
../../../rtl/bkw_sram_1rw.sv
tb_sram_case.sv
tb_sram.sv
