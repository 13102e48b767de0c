../../../rtl/bkw_pkg.sv
../../../rtl/bkw_sc.sv
tb_sc.sv
