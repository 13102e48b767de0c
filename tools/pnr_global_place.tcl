# UNIT PORTS
# Global placement keeps the netlist's inverters. Its timing repair otherwise
# put an inverter on each side of input s1_upd_i[2] of bkw_hist in place of the
# one behind it, which -keep_module_ports let pass without LPN-0191, so the port
# carried the complement of its signal and the unit's own proof failed. The
# placer neither swaps pins nor rebuilds logic here, so only that move stops.
set_opt_config -keep_logic 1
