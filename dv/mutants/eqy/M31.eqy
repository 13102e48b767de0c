# The training bus between the two units is internal, so only their joint behaviour is compared
[gold]
plugin -i slang
read_slang rtl/bkw_pkg.sv rtl/bkw_pred_form.sv rtl/bkw_pred_pipe.sv rtl/bkw_ubtb.sv dv/mutants/eqy/bkw_pipe_ubtb.sv --top bkw_pipe_ubtb
prep -flatten -top bkw_pipe_ubtb

[gate]
plugin -i slang
read_slang build/mutants/M31/rtl/bkw_pkg.sv build/mutants/M31/rtl/bkw_pred_form.sv build/mutants/M31/rtl/bkw_pred_pipe.sv build/mutants/M31/rtl/bkw_ubtb.sv dv/mutants/eqy/bkw_pipe_ubtb.sv --top bkw_pipe_ubtb
prep -flatten -top bkw_pipe_ubtb

[match *]
nodefault
gold-nomatch u_pred_pipe.*_i
gold-nomatch u_pred_pipe.*_o
gold-nomatch u_ubtb.*_i
gold-nomatch u_ubtb.*_o
gold-match *_q
gold-match *_i
gold-match *_o

[strategy sat]
use sat
depth 1
