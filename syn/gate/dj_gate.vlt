`verilator_config
// the netlist and the cell models are generated, so the gate build lints only the testbench
lint_off -file "*/dj_ldpc_gate.v"
lint_off -file "*/sg13g2_stdcell_functional.v"
lint_off -file "*/sg13g2_udp.v"
lint_off -file "*/tb/lib/*"
