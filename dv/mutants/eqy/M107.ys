# The extra pass of the trigger loop writes a port past the two that exist, and the front
# end drops it, so both trees must give the same netlist.
plugin -i slang
read_slang rtl/bkw_pkg.sv rtl/bkw_ftq_patch.sv rtl/bkw_ftq_record.sv rtl/bkw_ftq_snoop.sv rtl/bkw_ftq.sv --top bkw_ftq
prep -flatten -top bkw_ftq
