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
read_slang --ignore-assertions hx_pkg.sv hx_cfg.sv --top hx_cfg
read_slang -DFORMAL hx_pkg.sv hx_cfg_fv.sv --top hx_cfg_fv
prep -top hx_cfg_fv

[files]
../../rtl/hx_pkg.sv
../../rtl/hx_cfg.sv
hx_cfg_fv.sv
