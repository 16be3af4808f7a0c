[options]
timeout 600
mode bmc
depth 16

[engines]
abc bmc3

[script]
read_slang --ignore-assertions hx_pkg.sv hx_sram_sp.sv hx_rf_1r1w.sv hx_fifo.sv hx_front_rawbuf.sv --top hx_front_rawbuf
read_slang -DFORMAL -DHX_FV_BMC hx_pkg.sv hx_front_rawbuf_fv.sv --top hx_front_rawbuf_fv
prep -top hx_front_rawbuf_fv

[files]
../../build/formal/raw4/hx_pkg.sv
../../rtl/hx_lib/hx_sram_sp.sv
../../rtl/hx_lib/hx_rf_1r1w.sv
../../rtl/hx_lib/hx_fifo.sv
../../rtl/hx_front_rawbuf.sv
hx_front_rawbuf_fv.sv
