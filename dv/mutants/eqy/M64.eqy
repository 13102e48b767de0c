[gold]
plugin -i slang
read_slang rtl/bkw_pkg.sv rtl/bkw_ras.sv --top bkw_ras
prep -top bkw_ras

[gate]
plugin -i slang
read_slang build/mutants/M64/rtl/bkw_pkg.sv build/mutants/M64/rtl/bkw_ras.sv --top bkw_ras
prep -top bkw_ras

# Ports and registers are the only cut points. The speculative stack alone forms about a
# thousand cones, so its three arrays are merged into one partition.
[match *]
nodefault
gold-match *_q
gold-match *_i
gold-match *_o

[partition *]
merge stack_*

[strategy sat]
use sat
depth 1
