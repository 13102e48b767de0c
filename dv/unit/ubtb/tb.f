../../../rtl/bkw_pkg.sv
../../../rtl/bkw_ubtb.sv
tb_ubtb.sv
