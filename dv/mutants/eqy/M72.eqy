# Entries whose valid slot or extra outcome has type BR_NONE are left out, because the FTQ never records them
[gold]
plugin -i slang
read_slang rtl/bkw_pkg.sv rtl/bkw_btb_train.sv dv/mutants/eqy/bkw_btb_train_legal.sv --top bkw_btb_train_legal
prep -flatten -top bkw_btb_train_legal

[gate]
plugin -i slang
read_slang build/mutants/M72/rtl/bkw_pkg.sv build/mutants/M72/rtl/bkw_btb_train.sv dv/mutants/eqy/bkw_btb_train_legal.sv --top bkw_btb_train_legal
prep -flatten -top bkw_btb_train_legal

[match *]
nodefault
gold-nomatch u_train.*_i
gold-nomatch u_train.*_o
gold-match *_q
gold-match *_i
gold-match *_o
gold-match u_train.same_branch
gold-match u_train.free
gold-match u_train.fits_short
gold-match u_train.way_entry
gold-match u_train.way_queued
gold-match u_train.place_entry
gold-match u_train.place_way
gold-match u_train.place_take
gold-match u_train.place_replace
gold-match u_train.place_move

[strategy sat]
use sat
depth 1
