../../../rtl/bkw_pkg.sv
../../tb/bkw_ref_rules_pkg.sv
../../../rtl/bkw_hist_fold.sv
../../../rtl/bkw_hist.sv
tb_hist.sv
