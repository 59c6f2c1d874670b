# SymbiYosys proofs of the queues, the order list, buffer ownership and the table write wait, at
# most four at once

.PHONY: formal

formal:
	@dv/formal/run.sh $(BUILD_DIR)/formal
