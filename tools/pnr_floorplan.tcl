# VIRTUAL CLOCK
# The port delays refer to clk_io, whose registers sit on a tree like ours.
# laypnr keeps its latency equal to our tree's arrival from here on, and the
# setting travels with the .odb to every later stage.
align_virtual_clocks -follow

# UNIT PORTS
# The kept units get no new ports and their ports keep their own signals, so
# each routed unit can be proved against its text. The flow variable
# PNR_KEEP_MODULES=1 did not reach the stock flow's steps, and placement gave
# the units 892 new ports, so the setting is stored in the design here, before
# placement, and travels with the .odb. It does not stop the floorplan's
# removal of dead logic, so syn/pre_floorplan.tcl holds the port nets until
# here.
set_opt_config -keep_module_ports 1
if {![info exists ::unit_live_nets]} {
  error "pnr_floorplan.tcl: the pre-floorplan hook did not hold the unit port nets"
}
unset_dont_touch $::unit_live_nets
