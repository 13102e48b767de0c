# RESET PINS
# Placement has buffered the reset net, so the clear pins are timed again from
# the clock tree on.
unset_path_exceptions -to [all_registers -async_pins]
