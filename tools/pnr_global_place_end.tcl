# UNIT PORTS
# The setting is cleared before the stage is written. Kept on, it also stops
# the pin swaps and rebuilds of the repair at clock tree synthesis, which then
# ends with less setup slack.
set_opt_config -keep_logic 0
