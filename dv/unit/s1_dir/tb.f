../../../rtl/bkw_pkg.sv
../../../rtl/bkw_s1_dir.sv
tb_s1_dir.sv
