`verilator_config

// The package is shared by every build, and each build uses only part of it.
lint_off -rule UNUSEDPARAM -file "*rtl/hx_pkg.sv"
