# =============================================================================
# proof.mk : per-plane exactly-once delivery across a plane failover
# =============================================================================

# make formal runs these tasks from formal/run/tasks; formal-handoff runs them alone.

HANDOFF_PROOF_DIR := $(THC_ROOT)/build/formal/handoff
HANDOFF_DEPTH     := $(shell sed -n 's/^bmc: depth //p' $(THC_ROOT)/formal/handoff/handoff.sby)
HANDOFF_TASKS     := bmc cover cover_deep cover_nested

# Bounded: the unbounded task (prove) has no invariants, and the depth does
# not reach a wrap of the sequence space (Proofs and equivalence, section 6).
.PHONY: formal-handoff
formal-handoff:
	@rm -rf $(HANDOFF_PROOF_DIR) && mkdir -p $(HANDOFF_PROOF_DIR)
	@test -n "$(HANDOFF_DEPTH)" || { echo "FAIL formal-handoff: no bmc depth in handoff.sby"; exit 1; }
	cd $(THC_ROOT)/formal/handoff && sby -j 2 -f --prefix $(HANDOFF_PROOF_DIR)/run handoff.sby $(HANDOFF_TASKS)
	@for task in $(HANDOFF_TASKS); do \
	  test -e $(HANDOFF_PROOF_DIR)/run_$$task/PASS || { echo "FAIL formal-handoff: $$task"; exit 1; }; \
	done
	@echo "PASS formal-handoff (bounded, depth $(HANDOFF_DEPTH))"
