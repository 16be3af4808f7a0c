rtl/hx_pkg.sv
rtl/hx_lib/hx_clkgate.sv
rtl/hx_lib/hx_fifo.sv
rtl/hx_lib/hx_rf_1r1w.sv
rtl/hx_lib/hx_rst_sync.sv
rtl/hx_lib/hx_sram_sp.sv
rtl/hx_detector.sv
