`verilator_config

// The package is shared by every build, and each build uses only part of it.
lint_off -rule UNUSEDPARAM -file "*/rtl/hx_pkg.sv"

// Assertions sample rst_ni in disable iff, which is not a synchronous use of the reset.
lint_off -rule SYNCASYNCNET -file "*/rtl/hx_qr*.sv"
