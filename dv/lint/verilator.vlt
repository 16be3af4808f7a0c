`verilator_config

// The package is shared by every build, and each build uses only part of it.
lint_off -rule UNUSEDPARAM -file "*rtl/hx_pkg.sv"

// The synchronizer's last stage is a flop and, by design, the asynchronous reset of the block.
lint_off -rule SYNCASYNCNET -file "*rtl/hx_lib/hx_rst_sync.sv"
