../../../rtl/bkw_pkg.sv
../../../rtl/bkw_ras.sv
tb_ras.sv
