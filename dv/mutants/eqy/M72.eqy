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

# The bits of the registered write and of the registered victims share their cones, so they
# are proved as one partition
[partition *]
merge wr_q vic_q

[strategy sat]
use sat
depth 1
