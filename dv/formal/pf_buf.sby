[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12
timeout 600

[engines]
smtbmc yices

[script]
read_slang bkw_pkg.sv bkw_ref_rules_pkg.sv bkw_pf_buf.sv bkw_maint_formal.sv bkw_pf_buf_formal.sv --top bkw_pf_buf_formal
prep -top bkw_pf_buf_formal
splitcells
opt -fast
opt_clean

[files]
../../rtl/bkw_pkg.sv
../tb/bkw_ref_rules_pkg.sv
../../rtl/bkw_pf_buf.sv
bkw_maint_formal.sv
bkw_pf_buf_formal.sv
