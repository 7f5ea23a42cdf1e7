`verilator_config

// every module includes the shared definitions and uses only a few of them;
// a file waiver alone covers only the first inclusion, -match covers all
lint_off -rule UNUSEDPARAM -file "*rtl/include/*.vh" -match "*"

// checkers sample the reset in disable iff, the RTL uses it as an
// asynchronous reset; at the top the reset is the synchronizer output
lint_off -rule SYNCASYNCNET -file "*rtl/*" -match "*'rst_n'"
lint_off -rule SYNCASYNCNET -file "*rtl/lib/cvy_sync_reset.v" -match "*.u_sync_reset.sync_n'"

