`verilator_config

// Assertions are disabled by the asynchronous reset (disable iff), which
// counts as a synchronous use of the reset net.
lint_off -rule SYNCASYNCNET

// The package holds sizes and helpers for every unit, and the helpers take a
// whole address but use only some of its bits.
lint_off -rule UNUSEDPARAM -file "*/bkw_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/bkw_pkg.sv"
