# Two partitions, codes of 4 to 8 block columns (passes of 2 to 4 columns) and two
# hard-decision buffers. The partitions are replaced by their fixed latency from the last
# column of a pass to its syndrome result. Buffer ownership is decided by the admission and
# free handshakes, and the iteration bound is linear in the pass lengths, so the small codes
# keep the first iterations of both slots, with one slot held back by the other, within reach
# of the cover depth. The proof is unbounded (k-induction). The induction length of 24 exceeds
# the longest iteration bound (18 cycles with passes of four columns), so a slot that waits
# for a result no run would deliver breaks the bound inside the window. Invariants in the
# property module tie the buffer tracking, the last pass and the pass lengths to the
# scheduler's state. At 16 cycles the induction fails on the iteration bound.

[tasks]
proof
cover

[options]
proof: mode prove
proof: depth 24
cover: mode cover
cover: depth 30

[engines]
proof: smtbmc yices
cover: smtbmc yices

[script]
read_verilog -lib syn/dj_tech_stubs.v
read_verilog dv/formal/cells/sg13g2_lgcp_1.v
read_slang -DSYNTHESIS -DFORMAL --top dj_fv_sched_top -f rtl/dj_ldpc.f dv/formal/dj_fv_fifo.sv dv/formal/dj_fv_jobq.sv dv/formal/dj_fv_llrin.sv dv/formal/dj_fv_sched.sv dv/formal/dj_fv_out.sv dv/formal/dj_fv_bind.sv dv/formal/dj_fv_sched_top.sv
prep -top dj_fv_sched_top
flatten
formalff -declockgate
async2sync

[files]
rtl ../../rtl
syn/dj_tech_stubs.v ../../syn/dj_tech_stubs.v
dv/formal ../formal
