`verilator_config
// the netlist is generated, so the gate build lints only the testbench
lint_off -file "*/dj_ldpc_gate_flat.v"
