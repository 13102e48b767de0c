-F ../../../rtl/macros/bkw_macros.f
../../../rtl/bkw_rf_1r1w.sv
../../../rtl/bkw_clock_gate.sv
../../../rtl/bkw_reset_sync.sv
tb_rf_case.sv
tb_wrappers.sv
