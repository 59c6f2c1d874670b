# SymbiYosys proofs of the queues, the order list, buffer ownership and the table write wait

.PHONY: formal

# One run per core, at most four at once. More runs than cores would stretch the dj_out proof
# towards its time limit.
FORMAL_JOBS ?= $(shell n=$$(nproc); echo $$(( n > 4 ? 4 : n )))

formal:
	@FORMAL_JOBS=$(FORMAL_JOBS) dv/formal/run.sh $(BUILD_DIR)/formal
