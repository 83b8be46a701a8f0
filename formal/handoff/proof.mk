# =============================================================================
# proof.mk : per-plane exactly-once delivery across a plane failover
# =============================================================================

# make formal runs these tasks from formal/run/tasks; formal-handoff runs them alone.

HANDOFF_PROOF_DIR := $(THC_ROOT)/build/formal/handoff
HANDOFF_DEPTH     := $(shell sed -n 's/^bmc: depth //p' $(THC_ROOT)/formal/handoff/handoff.sby)

# Bounded: the unbounded task (prove) has no invariants, and abc pdr alone
# was stopped after 38 minutes at frame 16 without a result.
.PHONY: formal-handoff
formal-handoff:
	@rm -rf $(HANDOFF_PROOF_DIR) && mkdir -p $(HANDOFF_PROOF_DIR)
	@test -n "$(HANDOFF_DEPTH)" || { echo "FAIL formal-handoff: no bmc depth in handoff.sby"; exit 1; }
	cd $(THC_ROOT)/formal/handoff && sby -f --prefix $(HANDOFF_PROOF_DIR)/run handoff.sby bmc cover
	@test -e $(HANDOFF_PROOF_DIR)/run_bmc/PASS || { echo "FAIL formal-handoff: bmc"; exit 1; }
	@test -e $(HANDOFF_PROOF_DIR)/run_cover/PASS || { echo "FAIL formal-handoff: cover"; exit 1; }
	@echo "PASS formal-handoff (bounded, depth $(HANDOFF_DEPTH))"
