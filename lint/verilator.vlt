`verilator_config

// assertions end with disable iff on the asynchronous reset, which Verilator
// counts as a synchronous use of the reset net
lint_off -rule SYNCASYNCNET -file "*rtl/*" -match "*'rst_ni'*"

// the configuration of the dual-core build, which the ue build does not read
lint_off -rule UNUSEDPARAM -file "*rtl/ff_pkg.sv" -match "*'CfgUe2'*"
