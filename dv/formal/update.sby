[tasks]
prove
drain
bmc
cover

[options]
prove: mode prove
prove: depth 3
drain: mode prove
drain: depth 3
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 16
timeout 240

[engines]
prove: smtbmc yices
drain: smtbmc yices
cover: smtbmc yices
bmc: smtbmc bitwuzla

[script]
prove: read_slang -G QueueDepth=4 -G ForceWait=6 -G NumTage=2 --top bkw_update_formal bkw_pkg.sv bkw_ref_rules_pkg.sv bkw_btb_train.sv bkw_bim_train.sv bkw_tage_train.sv bkw_train_fwd.sv bkw_update.sv bkw_update_formal.sv
drain: read_slang -G QueueDepth=4 -G ForceWait=3 -G NumTage=2 --top bkw_update_formal bkw_pkg.sv bkw_ref_rules_pkg.sv bkw_btb_train.sv bkw_bim_train.sv bkw_tage_train.sv bkw_train_fwd.sv bkw_update.sv bkw_update_formal.sv
bmc: read_slang -G QueueDepth=16 -G ForceWait=8 -G NumTage=1 -G Invariants=0 --top bkw_update_formal bkw_pkg.sv bkw_ref_rules_pkg.sv bkw_btb_train.sv bkw_bim_train.sv bkw_tage_train.sv bkw_train_fwd.sv bkw_update.sv bkw_update_formal.sv
cover: read_slang -G QueueDepth=4 -G ForceWait=6 -G NumTage=2 --top bkw_update_formal bkw_pkg.sv bkw_ref_rules_pkg.sv bkw_btb_train.sv bkw_bim_train.sv bkw_tage_train.sv bkw_train_fwd.sv bkw_update.sv bkw_update_formal.sv
prep -top bkw_update_formal
splitcells
opt -fast
opt_clean

[files]
../../rtl/bkw_pkg.sv
../tb/bkw_ref_rules_pkg.sv
cut/bkw_btb_train.sv
cut/bkw_bim_train.sv
cut/bkw_tage_train.sv
../../rtl/bkw_train_fwd.sv
../../rtl/bkw_update.sv
bkw_update_formal.sv
