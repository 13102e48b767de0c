[gold]
plugin -i slang
read_slang rtl/bkw_pkg.sv rtl/bkw_sc.sv --top bkw_sc
prep -top bkw_sc
memory_map

[gate]
plugin -i slang
read_slang build/mutants/M75/rtl/bkw_pkg.sv build/mutants/M75/rtl/bkw_sc.sv --top bkw_sc
prep -top bkw_sc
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
