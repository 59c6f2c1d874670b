[gold]
read_verilog -lib gold/syn/dj_tech_stubs.v
read_verilog gold/dv/mutants/eqy/sg13g2_lgcp_1.v
read_slang -DSYNTHESIS --top dj_llrin gold/rtl/dj_pkg.sv gold/rtl/dj_clkgate.sv gold/rtl/dj_ram_1r1w.sv gold/rtl/dj_fifo.sv gold/rtl/dj_llrin.sv
prep -top dj_llrin
flatten
formalff -declockgate
async2sync
memory_map
opt_clean

[gate]
read_verilog -lib gate/syn/dj_tech_stubs.v
read_verilog gate/dv/mutants/eqy/sg13g2_lgcp_1.v
read_slang -DSYNTHESIS --top dj_llrin gate/rtl/dj_pkg.sv gate/rtl/dj_clkgate.sv gate/rtl/dj_ram_1r1w.sv gate/rtl/dj_fifo.sv gate/rtl/dj_llrin.sv
prep -top dj_llrin
flatten
formalff -declockgate
async2sync
memory_map
opt_clean

# Gearbox entries at or above the count differ between the two designs. The count and every
# net between it and the gearbox are kept inside the gearbox partition, so that the proof can
# relate the entries to the count, which a free cut point would not allow.
[match *]
gold-nomatch gear_q,gear_next,shifted,window,lifted
gate-nomatch gear_q,gear_next,shifted,window,lifted

[collect *]
join *
bind count_q,count_next,base,take,pop,append,window_valid,lifted_valid

# The gearbox needs an invariant over many cycles, which the pdr engine finds. Identical
# logic on both sides merges when a partition is read as one AIG, which keeps the solver's
# memory small.
[strategy pdr]
use sby
engine abc pdr
