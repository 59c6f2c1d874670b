[gold]
read_verilog -lib gold/syn/dj_tech_stubs.v
read_slang -DSYNTHESIS --top dj_tab_pair gold/rtl/dj_pkg.sv gold/rtl/dj_ram_1r1w.sv gold/rtl/dj_ram_1rw.sv gold/rtl/dj_regs.sv gold/rtl/dj_codetab.sv gold/dv/mutants/eqy/dj_tab_pair.sv
prep -top dj_tab_pair
flatten
async2sync
memory_map
opt_clean

[gate]
read_verilog -lib gate/syn/dj_tech_stubs.v
read_slang -DSYNTHESIS --top dj_tab_pair gate/rtl/dj_pkg.sv gate/rtl/dj_ram_1r1w.sv gate/rtl/dj_ram_1rw.sv gate/rtl/dj_regs.sv gate/rtl/dj_codetab.sv gate/dv/mutants/eqy/dj_tab_pair.sv
prep -top dj_tab_pair
flatten
async2sync
memory_map
opt_clean

# The ready differs while no request is pending, so it is no match point. The request valid
# and its decodes stay inside every partition that reads the ready, so that the proof sees
# the ready only together with the valid it answers.
[match *]
gold-nomatch *tab_req_ready*
gate-nomatch *tab_req_ready*

[collect *]
join *
bind *tab_req_valid*,*req_commit,*req_write

# identical logic on both sides merges when the partition is read as one AIG, which keeps
# the solver's memory small
[strategy pdr]
use sby
engine abc pdr
