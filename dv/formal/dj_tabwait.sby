# The register file, the two code-table units and the encoder, with two partitions of 16 lanes,
# codes of up to 8 block columns and the fixed list of up to eight dense rows. With at most two
# parity columns every code has two or more information columns, as every code of the shipped
# build does, and the one_column tasks allow three parity columns and so codes of one information
# column, as builds of two partitions do. The generator and dense-row data, the commit check and
# the list of differing dense rows are free values, so the proof holds for any table contents. In
# the proof tasks dj_enc_out is replaced by its handshake rules. The proof is unbounded
# (k-induction over 16 cycles). The window is shorter than the longest wait (22 cycles at Z = 16,
# 32 with codes of one column), so the invariants in the property module carry it. The longest
# wait behind dense rows and behind the rows of a long code, and with codes of one column a wait
# past the bound of longer codes, are reached by cover with dj_enc_out in place.

[tasks]
proof
cover
proof1 proof one_column
cover1 cover one_column

[options]
proof: mode prove
proof: depth 16
cover: mode cover
cover: depth 36

[engines]
proof: smtbmc yices
cover: smtbmc yices

[script]
read_verilog -lib syn/dj_tech_stubs.v
read_verilog dv/formal/cells/sg13g2_lgcp_1.v
~one_column: read_slang -DSYNTHESIS -DFORMAL --top dj_fv_tabwait_top -f rtl/dj_ldpc.f dv/formal/dj_fv_tabwait.sv dv/formal/dj_fv_tabwait_top.sv
one_column: read_slang -DSYNTHESIS -DFORMAL -DDJ_FV_ONE_COLUMN --top dj_fv_tabwait_top -f rtl/dj_ldpc.f dv/formal/dj_fv_tabwait.sv dv/formal/dj_fv_tabwait_top.sv
prep -top dj_fv_tabwait_top
flatten
cutpoint -blackbox
cutpoint w:gen_rd_data w:dense_rd_data w:u_codetab.commit_ok w:u_enc.u_core.differ
proof: cutpoint w:u_enc.par_ready w:u_enc.par_free
formalff -declockgate
async2sync

[files]
rtl ../../rtl
syn/dj_tech_stubs.v ../../syn/dj_tech_stubs.v
dv/formal ../formal
