[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --ignore-assertions -G VecDepth=2 hx_pkg.sv hx_fifo.sv hx_out.sv --top hx_out
read_slang -DFORMAL hx_pkg.sv hx_out_fv.sv --top hx_out_fv
prep -top hx_out_fv

[files]
../../rtl/hx_pkg.sv
../../rtl/hx_lib/hx_fifo.sv
../../rtl/hx_out.sv
hx_out_fv.sv
