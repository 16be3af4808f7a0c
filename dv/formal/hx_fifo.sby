[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 8

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DFORMAL hx_pkg.sv hx_fifo.sv hx_fifo_fv.sv --top hx_fifo_fv
prep -top hx_fifo_fv

[files]
../../rtl/hx_pkg.sv
../../rtl/hx_lib/hx_fifo.sv
hx_fifo_fv.sv
