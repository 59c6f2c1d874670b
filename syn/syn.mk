.PHONY: synth

synth:
	syn/synth.sh $(BUILD_DIR)/synth dj_ldpc
