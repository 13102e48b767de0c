[tasks]
prove
bound
cover

[options]
prove: mode prove
prove: depth 3
bound: mode prove
bound: depth 3
cover: mode cover
cover: depth 20
timeout 600

[engines]
prove: smtbmc yices
bound: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang bkw_pkg.sv bkw_sram_1rw.sv bkw_l2btb.sv bkw_l2btb_formal.sv --top bkw_l2btb_formal
bound: read_slang -G CheckBound=1 bkw_pkg.sv bkw_sram_1rw.sv bkw_l2btb.sv bkw_l2btb_formal.sv --top bkw_l2btb_formal
cover: read_slang bkw_pkg.sv bkw_sram_1rw.sv bkw_l2btb.sv bkw_l2btb_formal.sv --top bkw_l2btb_formal
prep -top bkw_l2btb_formal
setundef -undriven -anyseq
splitcells
opt -fast
opt_clean

[files]
../../rtl/bkw_pkg.sv
cut/bkw_sram_1rw.sv
../../rtl/bkw_l2btb.sv
bkw_l2btb_formal.sv
