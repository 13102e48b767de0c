[gold]
plugin -i slang
read_slang rtl/bkw_pkg.sv rtl/bkw_ind.sv --top bkw_ind
prep -top bkw_ind
memory_map

[gate]
plugin -i slang
read_slang build/mutants/M59/rtl/bkw_pkg.sv build/mutants/M59/rtl/bkw_ind.sv --top bkw_ind
prep -top bkw_ind
memory_map

# Besides ports and registers, the final taken branch and the table words that training and
# S1 read are cut points. A training output cone from the ports and registers alone takes
# minutes. Each cut point is proved in a partition of its own, so the proof still covers
# all outputs and the next state.
[match *]
nodefault
gold-match *_q*
gold-match *_i
gold-match *_o
gold-match branch_*
gold-match train_en
gold-match old_*
gold-match rd_entry
gold-match base_rd
gold-match region_match

[strategy sat]
use sat
depth 1
