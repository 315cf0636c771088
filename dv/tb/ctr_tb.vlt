`verilator_config

// Testbench monitors update their queues and counters in order within one
// clock edge, so blocking assignments in edge-triggered blocks are intended.
lint_off -rule BLKSEQ -file "*dv/tb/*"

// Records, register words and scanned script fields are read in part, and
// task outputs that a test does not need are left unread.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/*"

// The testbench samples rst_ni on the clock to check the outputs in reset,
// while the models use it as their asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*dv/tb/ctr_tb.sv"
