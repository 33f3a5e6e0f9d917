`verilator_config

// Assertions sample the reset in their disable clause, which Verilator counts as a synchronous use of an
// asynchronous reset. No logic uses the reset both ways.
lint_off -rule SYNCASYNCNET -file "*.sv" -match "Signal flopped as both synchronous and async: '*rst*n*'"

// The reduced configuration is only used by the proofs and the layout at reduced size.
lint_off -rule UNUSEDPARAM -file "*rtl/bk_pkg.sv" -match "Parameter is not used: 'BK_CFG_SMALL'"
