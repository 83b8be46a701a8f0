# =============================================================================
# proof.mk : exactly-once in-order delivery of the link retry
# =============================================================================

# make formal runs these tasks from formal/run/tasks; formal-llr runs them alone.

LLR_PROOF_DIR := $(THC_ROOT)/build/formal/llr

.PHONY: formal-llr
formal-llr:
	@rm -rf $(LLR_PROOF_DIR) && mkdir -p $(LLR_PROOF_DIR)
	cd $(THC_ROOT)/formal/llr && sby -f --prefix $(LLR_PROOF_DIR)/run llr.sby prove cover
	@test -e $(LLR_PROOF_DIR)/run_prove/PASS || { echo "FAIL formal-llr: prove"; exit 1; }
	@test -e $(LLR_PROOF_DIR)/run_cover/PASS || { echo "FAIL formal-llr: cover"; exit 1; }
	@echo "PASS formal-llr"
