[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12
timeout 240

[engines]
smtbmc yices

[script]
read_slang bkw_pkg.sv bkw_ref_rules_pkg.sv bkw_pm.sv bkw_pm_formal.sv --top bkw_pm_formal
prep -top bkw_pm_formal
opt -fast
opt_clean

[files]
../../rtl/bkw_pkg.sv
../tb/bkw_ref_rules_pkg.sv
../../rtl/bkw_pm.sv
bkw_pm_formal.sv
