[gold]
plugin -i slang
read_slang rtl/bkw_pkg.sv rtl/bkw_btb_train.sv --top bkw_btb_train
prep -top bkw_btb_train

[gate]
plugin -i slang
read_slang build/mutants/M24/rtl/bkw_pkg.sv build/mutants/M24/rtl/bkw_btb_train.sv --top bkw_btb_train
prep -top bkw_btb_train

# Ports and registers are the only cut points, so each partition is one output cone
[match *]
nodefault
gold-match *_q
gold-match *_i
gold-match *_o

[strategy sat]
use sat
depth 1
