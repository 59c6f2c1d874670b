`verilator_config
// the lint target checks the RTL on its own top, so the testbench build reports only its own files
lint_off -file "rtl/*"
