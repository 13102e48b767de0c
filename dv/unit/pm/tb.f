../../../rtl/bkw_pkg.sv
../../../rtl/bkw_pm.sv
tb_pm.sv
