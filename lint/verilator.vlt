`verilator_config

// Assertions sample the reset in their disable clause, which Verilator counts as a synchronous use of an
// asynchronous reset. No logic uses the reset both ways.
lint_off -rule SYNCASYNCNET -file "*.sv" -match "Signal flopped as both synchronous and async: '*rst*n*'"

// The reduced configurations are only used by the proofs, the layout at reduced size and their tests.
lint_off -rule UNUSEDPARAM -file "*rtl/bk_pkg.sv" -match "Parameter is not used: 'BK_CFG_SMALL'"
lint_off -rule UNUSEDPARAM -file "*rtl/bk_pkg.sv" -match "Parameter is not used: 'BK_CFG_REDUCED'"

// The home agent's package keeps constants of its specification and the small configuration of its
// tests, and its helper functions take a whole configuration or line to use part of it.
lint_off -rule UNUSEDPARAM -file "*rtl/bk_home_pkg.sv" -match "Parameter is not used: 'BKH_CFG_SMALL'"
lint_off -rule UNUSEDPARAM -file "*rtl/bk_home_pkg.sv" -match "Parameter is not used: 'BKH_SNOOPS_OUT'"
lint_off -rule UNUSEDPARAM -file "*rtl/bk_home_pkg.sv" -match "Parameter is not used: 'BKH_AXI_OKAY'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bk_home_pkg.sv" -match "Bits of function variable are not used: *"
