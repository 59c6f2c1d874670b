# Two partitions, codes of 4 to 8 block columns (passes of 2 to 4 columns) and two
# hard-decision buffers. The partitions are replaced by their fixed latency from the last
# column of a pass to its syndrome result. Buffer ownership is decided by the admission and
# free handshakes, and the iteration bound is linear in the pass lengths, so the small codes
# keep the first iterations of both slots, with one slot held back by the other, within the
# depth. Bounded proof, depth 24 cycles from reset.

[tasks]
proof
cover

[options]
proof: mode bmc
proof: depth 24
cover: mode cover
cover: depth 30

[engines]
proof: smtbmc yices
cover: smtbmc yices

[script]
read_verilog -lib syn/dj_tech_stubs.v
read_verilog dv/mutants/eqy/sg13g2_lgcp_1.v
read_slang -DSYNTHESIS -DFORMAL --top dj_fv_sched_top -f rtl/dj_ldpc.f dv/formal/dj_fv_fifo.sv dv/formal/dj_fv_jobq.sv dv/formal/dj_fv_llrin.sv dv/formal/dj_fv_sched.sv dv/formal/dj_fv_out.sv dv/formal/dj_fv_bind.sv dv/formal/dj_fv_sched_top.sv
prep -top dj_fv_sched_top
flatten
formalff -declockgate
async2sync

[files]
rtl ../../rtl
syn/dj_tech_stubs.v ../../syn/dj_tech_stubs.v
dv/mutants/eqy/sg13g2_lgcp_1.v ../mutants/eqy/sg13g2_lgcp_1.v
dv/formal ../formal
