# RESET PINS
# Synthesis leaves the synchronized reset as one unbuffered net on every clear
# pin, so recovery and removal are not timed until placement has buffered it.
# Floorplan repair and timing-driven placement see data pins only.
set_false_path -to [all_registers -async_pins]
