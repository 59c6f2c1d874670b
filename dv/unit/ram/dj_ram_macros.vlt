`verilator_config

// The kit's SRAM models are linked from the installed PDK unchanged, so their own style
// warnings are waived here, rule by rule.

// generated files without a final newline, and cores whose modules are named SRAM_*
lint_off -rule EOFNEWLINE -file "*/sg13g2_sram/verilog/RM_IHPSG13_*.v"
lint_off -rule DECLFILENAME -file "*/sg13g2_sram/verilog/RM_IHPSG13_*.v"

// the cores stamp $realtime into a real with a blocking assignment in the clocked process
lint_off -rule BLKSEQ -file "*/sg13g2_sram/verilog/RM_IHPSG13_*.v"

// the cores' error-injection parameters are unused, and one has a 40-bit default
lint_off -rule WIDTHTRUNC -file "*/sg13g2_sram/verilog/RM_IHPSG13_*.v"
lint_off -rule UNUSEDPARAM -file "*/sg13g2_sram/verilog/RM_IHPSG13_*.v"

// delay selects, time stamps and an undriven mask net of the cores
lint_off -rule UNUSEDSIGNAL -file "*/sg13g2_sram/verilog/RM_IHPSG13_*.v"

// The 64-word macro has no bit mask, so a full-word tiling of dj_ram_1r1w leaves the padded
// mask unused. Synthesis removes it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dj_ram_1r1w.sv" -match "*Signal is not used: 'wmask'*"
