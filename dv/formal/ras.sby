[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 12
timeout 240

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang bkw_pkg.sv bkw_ref_rules_pkg.sv bkw_ras.sv bkw_ras_formal.sv --top bkw_ras_formal
prep -top bkw_ras_formal
opt -fast
opt_clean

[files]
bkw_pkg.sv ${BKW_FORMAL_GEN}/bkw_pkg.sv
../tb/bkw_ref_rules_pkg.sv
../../rtl/bkw_ras.sv
bkw_ras_formal.sv
