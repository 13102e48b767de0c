../../../rtl/bkw_pkg.sv
../../../rtl/bkw_ftq.sv
tb_ftq.sv
