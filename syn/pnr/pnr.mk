.PHONY: pnr

UNITS ?=

pnr:
	@syn/pnr/pnr.sh $(BUILD_DIR)/pnr $(UNITS)
