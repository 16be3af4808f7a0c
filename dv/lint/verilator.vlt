`verilator_config

// The package is shared by every build, and each build uses only part of it.
lint_off -rule UNUSEDPARAM -file "*rtl/hx_pkg.sv"

// The synchronizer's last stage is, by design, the asynchronous reset of the block, and its
// assertions sample rst_ni.
lint_off -rule SYNCASYNCNET -file "*rtl/hx_lib/hx_rst_sync.sv"

// In test mode the block's reset is rst_ni through a select, and the top's assertions sample
// it in their disable clauses, which is not a second reset style.
lint_off -rule SYNCASYNCNET -file "*rtl/hx_detector.sv"
