[gold]
plugin -i slang
read_slang rtl/bkw_pkg.sv rtl/macros/fakeram_256x64.sv rtl/macros/fakeram_512x8.sv rtl/macros/fakeram7_256x34.sv rtl/bkw_sram_1rw.sv rtl/bkw_btb.sv --top bkw_btb
prep -top bkw_btb

[gate]
plugin -i slang
read_slang build/mutants/M128/rtl/bkw_pkg.sv build/mutants/M128/rtl/macros/fakeram_256x64.sv build/mutants/M128/rtl/macros/fakeram_512x8.sv build/mutants/M128/rtl/macros/fakeram7_256x34.sv build/mutants/M128/rtl/bkw_sram_1rw.sv build/mutants/M128/rtl/bkw_btb.sv --top bkw_btb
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
