[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 16
prove: timeout 600
bmc: timeout 240
cover: timeout 240

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang bkw_pkg.sv bkw_ref_rules_pkg.sv bkw_ftq_patch.sv bkw_ftq_record.sv bkw_ftq_snoop.sv bkw_ftq.sv bkw_ftq_formal.sv --top bkw_ftq_formal
prep -top bkw_ftq_formal
splitcells
opt -fast
opt_clean

[files]
../../rtl/bkw_pkg.sv
../tb/bkw_ref_rules_pkg.sv
../../rtl/bkw_ftq_patch.sv
../../rtl/bkw_ftq_record.sv
../../rtl/bkw_ftq_snoop.sv
../../rtl/bkw_ftq.sv
bkw_ftq_formal.sv
