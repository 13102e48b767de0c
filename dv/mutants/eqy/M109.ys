# The extra pass of the duplicate-offset loop writes a keep flag past the branches that
# exist, and the front end drops it, so both trees must give the same netlist.
plugin -i slang
read_slang rtl/bkw_pkg.sv rtl/bkw_pf_buf.sv --top bkw_pf_buf
prep -flatten -top bkw_pf_buf
