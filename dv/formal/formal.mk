# SymbiYosys proofs of the queues, the order list and buffer ownership, at most four at once

.PHONY: formal

formal:
	@dv/formal/run.sh $(BUILD_DIR)/formal
