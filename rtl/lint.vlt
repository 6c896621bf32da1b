`verilator_config

// The package holds the block's named widths, and not every unit uses every
// one of them.
lint_off -rule UNUSEDPARAM -file "*bdn_pkg.sv"

// The synchronized reset is produced by a flop with an asynchronous reset and
// then used as the asynchronous reset of the block. That is the purpose of the
// synchronizer.
lint_off -rule SYNCASYNCNET -file "*bdn_reset_sync.sv"
