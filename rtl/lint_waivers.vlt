`verilator_config

// The disable iff of every assertion macro samples the reset on the clock.
// The linter counts that as a synchronous use of an asynchronous reset and
// names whichever alias of the reset net it picks (rst_ni, the synchronizer
// flop, or a ready output tied to reset in the rx4 build). The rule is off as
// a whole, so a synchronous use of a reset in the RTL is not flagged by it.
lint_off -rule SYNCASYNCNET

// Package constants serve every unit and the register header, and a single
// unit or a reduced build leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*/sgr_pkg.sv"

// An output connected as .name() is left open on purpose, for example the
// fill level of a FIFO whose parent has no use for it.
lint_off -rule PINCONNECTEMPTY
