[gold]
plugin -i slang
read_slang rtl/bkw_pkg.sv rtl/bkw_bim_train.sv --top bkw_bim_train
prep -top bkw_bim_train

[gate]
plugin -i slang
read_slang build/mutants/M34/rtl/bkw_pkg.sv build/mutants/M34/rtl/bkw_bim_train.sv --top bkw_bim_train
prep -top bkw_bim_train

# Ports and registers are the only cut points, so each partition is one output cone
[match *]
nodefault
gold-match *_q
gold-match *_i
gold-match *_o

[strategy sat]
use sat
depth 1
