`verilator_config

// The packages are shared with the rest of the design, and this unit uses only part of them.
lint_off -rule UNUSEDPARAM -file "*rtl/hx_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/hx_qr_pkg.sv"

// Assertions sample rst_ni in disable iff, which is not a synchronous use of the reset.
lint_off -rule SYNCASYNCNET -file "*rtl/hx_qr_gparam*.sv"
