[gold]
read_verilog -lib gold/syn/dj_tech_stubs.v
read_verilog gold/dv/mutants/eqy/sg13g2_lgcp_1.v
read_slang -DSYNTHESIS --top dj_enc_in gold/rtl/dj_pkg.sv gold/rtl/dj_enc_pkg.sv gold/rtl/dj_clkgate.sv gold/rtl/dj_enc_in.sv
prep -top dj_enc_in
flatten
formalff -declockgate
async2sync
memory_map
opt_clean

[gate]
read_verilog -lib gate/syn/dj_tech_stubs.v
read_verilog gate/dv/mutants/eqy/sg13g2_lgcp_1.v
read_slang -DSYNTHESIS --top dj_enc_in gate/rtl/dj_pkg.sv gate/rtl/dj_enc_pkg.sv gate/rtl/dj_clkgate.sv gate/rtl/dj_enc_in.sv
prep -top dj_enc_in
flatten
formalff -declockgate
async2sync
memory_map
opt_clean

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
