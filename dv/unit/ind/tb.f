../../../rtl/bkw_pkg.sv
../../../rtl/bkw_ind.sv
tb_ind.sv
