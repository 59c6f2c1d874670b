# Two partitions of 16 lanes, codes of up to 12 block columns and two hard-decision buffers.
# Order and buffer release are decided by the order list, the result flags and the last beat,
# which do not depend on the lane or buffer count. Jobs of one and of two beats, reject jobs, a
# full list and a job that finishes before the one ahead of it are all reached by cover.
# The proof is unbounded (pdr).

[tasks]
proof
cover

[options]
proof: mode prove
cover: mode cover
cover: depth 20

[engines]
proof: abc pdr
cover: smtbmc yices

[script]
read_verilog -lib syn/dj_tech_stubs.v
read_verilog dv/formal/cells/sg13g2_lgcp_1.v
read_slang -DSYNTHESIS -DFORMAL --top dj_fv_out_top -f rtl/dj_ldpc.f dv/formal/dj_fv_fifo.sv dv/formal/dj_fv_jobq.sv dv/formal/dj_fv_llrin.sv dv/formal/dj_fv_sched.sv dv/formal/dj_fv_out.sv dv/formal/dj_fv_bind.sv dv/formal/dj_fv_out_top.sv
prep -top dj_fv_out_top
flatten
formalff -declockgate
async2sync

[files]
rtl ../../rtl
syn/dj_tech_stubs.v ../../syn/dj_tech_stubs.v
dv/formal ../formal
