`verilator_config

// Bound checkers disable their assertions on the synchronized reset, which Verilator counts as a
// synchronous use of an asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*/amp_reset_sync.sv" -match "*second_q*"
