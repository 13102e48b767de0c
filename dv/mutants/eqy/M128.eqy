# The RAM wrapper holds memories, which the SAT strategy cannot take, so a stand-in with free
# registers replaces it on both sides
[gold]
plugin -i slang
read_slang rtl/bkw_pkg.sv dv/mutants/eqy/bkw_sram_1rw_free.sv rtl/bkw_btb.sv --top bkw_btb
prep -top bkw_btb

[gate]
plugin -i slang
read_slang build/mutants/M128/rtl/bkw_pkg.sv dv/mutants/eqy/bkw_sram_1rw_free.sv build/mutants/M128/rtl/bkw_btb.sv --top bkw_btb
prep -top bkw_btb

# Ports and registers are the only cut points, so each partition is one output cone
[match *]
nodefault
gold-match *_q
gold-match *_i
gold-match *_o

[strategy sat]
use sat
depth 1
