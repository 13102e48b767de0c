[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 16
timeout 600

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang bkw_pkg.sv bkw_sram_1rw.sv bkw_l2btb_region.sv bkw_l2btb.sv bkw_l2btb_formal.sv --top bkw_l2btb_formal
prep -top bkw_l2btb_formal
setundef -undriven -anyseq
splitcells
opt -fast
opt_clean

[files]
../../rtl/bkw_pkg.sv
cut/bkw_sram_1rw.sv
../../rtl/bkw_l2btb_region.sv
../../rtl/bkw_l2btb.sv
bkw_l2btb_formal.sv
