[gold]
plugin -i slang
read_slang rtl/bkw_pkg.sv rtl/bkw_ind.sv --top bkw_ind
prep -top bkw_ind
memory_map

[gate]
plugin -i slang
read_slang build/mutants/M83/rtl/bkw_pkg.sv build/mutants/M83/rtl/bkw_ind.sv --top bkw_ind
prep -top bkw_ind
memory_map

# Ports and registers are the only cut points, so each partition is one output cone
[match *]
nodefault
gold-match *_q*
gold-match *_i
gold-match *_o

[strategy sat]
use sat
depth 1
