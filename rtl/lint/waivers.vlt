`verilator_config

// Bound checkers sample asynchronous resets in disable iff, which Verilator counts as synchronous use
lint_off -rule SYNCASYNCNET

// The job queue scoreboard moves its model with blocking assignments, so
// that jobs leave before the pushes of the same cycle join, and it takes
// whole jobs and records of which it reads a few fields
lint_off -rule BLKSEQ -file "*/mnm_acqctl_queue_chk.sv"
lint_off -rule UNUSEDSIGNAL -file "*/mnm_acqctl_queue_chk.sv"
