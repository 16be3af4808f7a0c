[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 20

# The helper invariants of hx_out_fv.sv make the properties inductive in two steps, so
# k-induction at depth 3 proves them in seconds; PDR runs alongside as a second engine, and
# the first to finish decides.
[engines]
prove: smtbmc yices
prove: abc pdr
cover: smtbmc yices

# The harness reads the formatter's state through probe ports, which are connected here to
# the flattened formatter and then made internal.
[script]
read_slang --ignore-assertions -G VecDepth=2 hx_pkg.sv hx_fifo.sv hx_out.sv --top hx_out
read_slang -DFORMAL -G VecDepth=2 hx_pkg.sv hx_out_fv.sv --top hx_out_fv
prep -top hx_out_fv
flatten
memory_map -formal
connect -set dut_active u_dut.active_q
connect -set dut_is_status u_dut.is_status_q
connect -set dut_is_report u_dut.is_report_q
connect -set dut_report_due u_dut.report_due_q
connect -set dut_in_packet u_dut.in_packet_q
connect -set dut_beat u_dut.beat_q
connect -set dut_closed u_dut.closed_q
connect -set dut_started u_dut.started_q
connect -set dut_count u_dut.u_fifo.count_q
connect -set dut_rd_ptr u_dut.u_fifo.rd_ptr_q
connect -set dut_wr_ptr u_dut.u_fifo.wr_ptr_q
connect -set dut_mem[661:0] u_dut.u_fifo.mem_q[0]
connect -set dut_mem[1323:662] u_dut.u_fifo.mem_q[1]
delete -port hx_out_fv/dut_*

[files]
../../rtl/hx_pkg.sv
../../rtl/hx_lib/hx_fifo.sv
../../rtl/hx_out.sv
hx_out_fv.sv
