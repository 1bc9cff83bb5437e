`verilator_config
// Assertions name the reset in disable iff, which the linter counts as a
// synchronous use of an asynchronous reset.
lint_off -rule SYNCASYNCNET
