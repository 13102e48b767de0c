# RESET PINS
# Synthesis leaves the synchronized reset as one unbuffered net on every clear
# pin, so recovery and removal are not timed until placement has buffered it.
# Floorplan repair and timing-driven placement see data pins only.
set_false_path -to [all_registers -async_pins]

# UNIT PORTS
# The nets at the ports of the kept units are held while the floorplan removes
# dead logic, so every unit keeps the ports of its text, each with its driver,
# and can be proved alone. The drivers of ports that the other side never
# reads stay in the layout for that. The floorplan hook of the
# router releases the nets that have loads, so later repairs can buffer them.
# Nets without a load keep the hold, and so do their drivers, because
# placement and repair otherwise drop such drivers and leave unit outputs
# without a source.
set unit_cells [list]
foreach child [[[ord::get_db_block] getTopModule] getChildren] {
  lappend unit_cells [$child getName]
}
set ::unit_port_nets [get_nets -quiet -of_objects [get_pins -of_objects [get_cells $unit_cells]]]
set_dont_touch $::unit_port_nets

set ::unit_live_nets [list]
set unloaded_nets 0
foreach net $::unit_port_nets {
  set db_net [sta::sta_to_db_net $net]
  set loads [llength [$db_net getBTerms]]
  foreach iterm [$db_net getITerms] {
    if {[$iterm isInputSignal]} {
      incr loads
    }
  }
  if {$loads > 0} {
    lappend ::unit_live_nets $net
    continue
  }
  incr unloaded_nets
  foreach iterm [$db_net getITerms] {
    if {[$iterm isOutputSignal]} {
      [$iterm getInst] setDoNotTouch 1
    }
  }
}
puts "unit ports: [llength $::unit_port_nets] nets held, $unloaded_nets of them without a load"
