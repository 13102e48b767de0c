# The extra loop pass writes a trigger port past the two that exist, which elaboration drops.
# The pass does not depend on the depth, so the FTQ is compared at four entries.
[gold]
plugin -i slang
read_slang rtl/bkw_pkg.sv rtl/bkw_ftq_patch.sv rtl/bkw_ftq_record.sv rtl/bkw_ftq_snoop.sv rtl/bkw_ftq.sv dv/mutants/eqy/bkw_ftq_small.sv --top bkw_ftq_small
prep -flatten -top bkw_ftq_small
memory_map

[gate]
plugin -i slang
read_slang build/mutants/M107/rtl/bkw_pkg.sv build/mutants/M107/rtl/bkw_ftq_patch.sv build/mutants/M107/rtl/bkw_ftq_record.sv build/mutants/M107/rtl/bkw_ftq_snoop.sv build/mutants/M107/rtl/bkw_ftq.sv dv/mutants/eqy/bkw_ftq_small.sv --top bkw_ftq_small
prep -flatten -top bkw_ftq_small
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
