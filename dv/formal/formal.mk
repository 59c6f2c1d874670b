# SymbiYosys proofs of the queues, the order list, buffer ownership and the table write wait

.PHONY: formal

# One proof per core, at most four at once. With four on two cores the dj_out proof would come
# close to its time limit.
FORMAL_JOBS ?= $(shell n=$$(nproc); echo $$(( n > 4 ? 4 : n )))

formal:
	@FORMAL_JOBS=$(FORMAL_JOBS) dv/formal/run.sh $(BUILD_DIR)/formal
