# Depths of 3 and 4 cover a pointer that wraps below a power of two and one that wraps at it.
# The solver picks the tracked pushes and their data, so no entry or value is special and a
# deeper queue adds nothing but positions. The proof is unbounded (k-induction).

[tasks]
prove3 depth3 prove
prove4 depth4 prove
cover3 depth3 cover
cover4 depth4 cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_verilog -lib syn/dj_tech_stubs.v
read_verilog dv/formal/cells/sg13g2_lgcp_1.v
depth3: read_slang -G DEPTH=3 -DSYNTHESIS -DFORMAL --top dj_fv_fifo_top -f rtl/dj_ldpc.f dv/formal/dj_fv_fifo.sv dv/formal/dj_fv_jobq.sv dv/formal/dj_fv_llrin.sv dv/formal/dj_fv_sched.sv dv/formal/dj_fv_out.sv dv/formal/dj_fv_bind.sv dv/formal/dj_fv_fifo_top.sv
depth4: read_slang -G DEPTH=4 -DSYNTHESIS -DFORMAL --top dj_fv_fifo_top -f rtl/dj_ldpc.f dv/formal/dj_fv_fifo.sv dv/formal/dj_fv_jobq.sv dv/formal/dj_fv_llrin.sv dv/formal/dj_fv_sched.sv dv/formal/dj_fv_out.sv dv/formal/dj_fv_bind.sv dv/formal/dj_fv_fifo_top.sv
prep -top dj_fv_fifo_top
flatten
formalff -declockgate
async2sync

[files]
rtl ../../rtl
syn/dj_tech_stubs.v ../../syn/dj_tech_stubs.v
dv/formal ../formal
