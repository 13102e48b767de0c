# VIRTUAL CLOCK
# The port delays refer to clk_io, whose registers sit on a tree like ours.
# laypnr keeps its latency equal to our tree's arrival from here on, and the
# setting travels with the .odb to every later stage.
align_virtual_clocks -follow
