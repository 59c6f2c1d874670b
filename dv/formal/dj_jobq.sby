# Queues of 3 and 2 entries fill and wrap within a short trace. The tracked descriptor and
# completion entry are picked by the solver, and the binding rules read only the named slot, so
# the depths change nothing but positions. The table keeps its 8 slots, because a descriptor's
# 3-bit slot field indexes them directly. The proof is unbounded (pdr).

[tasks]
proof
cover

[options]
proof: mode prove
cover: mode cover
cover: depth 16

[engines]
proof: abc pdr
cover: smtbmc yices

[script]
read_verilog -lib syn/dj_tech_stubs.v
read_verilog dv/formal/cells/sg13g2_lgcp_1.v
read_slang -DSYNTHESIS -DFORMAL --top dj_fv_jobq_top -f rtl/dj_ldpc.f dv/formal/dj_fv_fifo.sv dv/formal/dj_fv_jobq.sv dv/formal/dj_fv_llrin.sv dv/formal/dj_fv_sched.sv dv/formal/dj_fv_out.sv dv/formal/dj_fv_bind.sv dv/formal/dj_fv_jobq_top.sv
prep -top dj_fv_jobq_top
flatten
formalff -declockgate
async2sync

[files]
rtl ../../rtl
syn/dj_tech_stubs.v ../../syn/dj_tech_stubs.v
dv/formal ../formal
