[tasks]
prove
induct
cover

[options]
timeout 600
prove: mode prove
induct: mode prove
induct: depth 1
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
induct: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang --ignore-assertions hx_pkg.sv hx_sram_sp.sv hx_rf_1r1w.sv hx_fifo.sv hx_front_rawbuf.sv --top hx_front_rawbuf
prove: read_slang -DFORMAL -DHX_FV_PLAIN hx_pkg.sv hx_front_rawbuf_fv.sv --top hx_front_rawbuf_fv
induct: read_slang --ignore-assertions hx_pkg.sv hx_sram_sp.sv hx_rf_1r1w.sv hx_fifo.sv hx_front_rawbuf.sv hx_front_rawbuf_probe.sv --top hx_front_rawbuf_probe
induct: read_slang -DFORMAL -DHX_FV_ORDER -DHX_FV_INDUCT hx_pkg.sv hx_front_rawbuf_fv.sv --top hx_front_rawbuf_fv
cover: read_slang --ignore-assertions hx_pkg.sv hx_sram_sp.sv hx_rf_1r1w.sv hx_fifo.sv hx_front_rawbuf.sv --top hx_front_rawbuf
cover: read_slang -DFORMAL hx_pkg.sv hx_front_rawbuf_fv.sv --top hx_front_rawbuf_fv
prep -top hx_front_rawbuf_fv

[files]
../../build/formal/raw8/hx_pkg.sv
../../rtl/hx_lib/hx_sram_sp.sv
../../rtl/hx_lib/hx_rf_1r1w.sv
../../rtl/hx_lib/hx_fifo.sv
../../rtl/hx_front_rawbuf.sv
hx_front_rawbuf_probe.sv
hx_front_rawbuf_fv.sv
