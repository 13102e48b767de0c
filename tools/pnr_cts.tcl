# CLOCK TREE
# This hook stands in for syn/pre_cts.tcl and runs it first. The timing repair
# of this stage then rebuilds no cones of logic, but still swaps pins, sizes and
# buffers. A rebuild here can take a unit's logic from a net beyond a kept port
# with no LPN-0191 line, which the unit proofs of the routed netlist refuse. The
# repair after global routing still rebuilds, because setup at WC is not met
# without it.
source [file join [file dirname [info script]] .. syn pre_cts.tcl]

rename repair_timing_helper bkw_stock_repair_timing_helper
proc repair_timing_helper {args} {
  bkw_stock_repair_timing_helper {*}$args -skip_remap
}
