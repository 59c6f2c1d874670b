# The shipped three LLR buffers, two partitions of 8 lanes and codes of up to 8 block columns.
# Allocation reads only the buffer states and the record queue holds one record per buffer,
# so the lane and column counts only change how long a frame takes to load. The proof is
# unbounded (k-induction). Every buffer held at once, a buffer allocated again after its free,
# a reject record behind a loaded frame and a full pool (three loaded buffers with their
# records queued and a reject frame being dropped) are reached by cover.

[tasks]
proof
cover

[options]
proof: mode prove
proof: depth 6
cover: mode cover
cover: depth 20

[engines]
proof: smtbmc yices
cover: smtbmc yices

[script]
read_verilog -lib syn/dj_tech_stubs.v
read_verilog dv/formal/cells/sg13g2_lgcp_1.v
read_slang -DSYNTHESIS -DFORMAL --top dj_fv_llrin_top -f rtl/dj_ldpc.f dv/formal/dj_fv_fifo.sv dv/formal/dj_fv_jobq.sv dv/formal/dj_fv_llrin.sv dv/formal/dj_fv_sched.sv dv/formal/dj_fv_out.sv dv/formal/dj_fv_bind.sv dv/formal/dj_fv_llrin_top.sv
prep -top dj_fv_llrin_top
flatten
formalff -declockgate
async2sync

[files]
rtl ../../rtl
syn/dj_tech_stubs.v ../../syn/dj_tech_stubs.v
dv/formal ../formal
