../../../rtl/bkw_pkg.sv
../../../rtl/bkw_hist_fold.sv
../../../rtl/bkw_hist.sv
tb_hist.sv
