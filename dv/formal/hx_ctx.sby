[tasks]
ring
slot
bmc
cover

[options]
timeout 600
ring: mode prove
ring: depth 4
slot: mode prove
slot: depth 4
bmc: mode bmc
bmc: depth 64
cover: mode cover
cover: depth 48

[engines]
ring: smtbmc yices
slot: smtbmc yices
bmc: abc bmc3
cover: smtbmc yices

[script]
ring: read_slang -DFORMAL -DHX_FV_ACCEPTED -DHX_FV_RING hx_pkg.sv hx_sram_sp_cut.sv hx_fifo.sv hx_ctx.sv hx_ctx_fv.sv --top hx_ctx_fv
slot: read_slang -DFORMAL -DHX_FV_ACCEPTED -DHX_FV_SLOT hx_pkg.sv hx_sram_sp_cut.sv hx_fifo.sv hx_ctx.sv hx_ctx_fv.sv --top hx_ctx_fv
bmc: read_slang -DFORMAL hx_pkg.sv hx_sram_sp_cut.sv hx_fifo.sv hx_ctx.sv hx_ctx_fv.sv --top hx_ctx_fv
cover: read_slang -DFORMAL hx_pkg.sv hx_sram_sp_cut.sv hx_fifo.sv hx_ctx.sv hx_ctx_fv.sv --top hx_ctx_fv
prep -top hx_ctx_fv
ring: chformal -remove hx_ctx_fv/u_dut.u_dispatch.a_*

[files]
../../rtl/hx_pkg.sv
hx_sram_sp_cut.sv
../../rtl/hx_lib/hx_fifo.sv
../../rtl/hx_ctx.sv
hx_ctx_fv.sv
