`verilator_config

// Bound checkers sample asynchronous resets in disable iff, which Verilator counts as synchronous use
lint_off -rule SYNCASYNCNET
