# SymbiYosys proofs of the queues, the order list, buffer ownership and the table write wait

.PHONY: formal

# A k-induction proof runs its base case and its induction step as two solver processes, so
# the proofs get two cores each, at most four at once. More at once on fewer cores would stretch
# the dj_out proof towards its time limit.
FORMAL_JOBS ?= $(shell n=$$(( $$(nproc) / 2 )); echo $$(( n < 1 ? 1 : n > 4 ? 4 : n )))

formal:
	@FORMAL_JOBS=$(FORMAL_JOBS) dv/formal/run.sh $(BUILD_DIR)/formal
