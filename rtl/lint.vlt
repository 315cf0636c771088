`verilator_config

// The package holds the block's shared constants, and a build need not use
// every one of them
lint_off -rule UNUSEDPARAM -file "*/ctr_pkg.sv"
