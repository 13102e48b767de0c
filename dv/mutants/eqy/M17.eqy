[gold]
plugin -i slang
read_slang rtl/bkw_pkg.sv rtl/bkw_pred_form.sv --top bkw_pred_form
prep -top bkw_pred_form

[gate]
plugin -i slang
read_slang build/mutants/M17/rtl/bkw_pkg.sv build/mutants/M17/rtl/bkw_pred_form.sv --top bkw_pred_form
prep -top bkw_pred_form

# Ports and registers are the only cut points, so each partition is one output cone
[match *]
nodefault
gold-match *_q
gold-match *_i
gold-match *_o

[strategy sat]
use sat
depth 1
