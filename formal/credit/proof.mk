# =============================================================================
# formal/credit/proof.mk : link credit conservation over pack and unpack
# =============================================================================

PROOFS += formal-credit

CREDIT_PROOF_DIR := $(THC_ROOT)/build/credit

# The bounded check runs in CI. The unbounded task has not been decided yet
# and is kept as its own target.
.PHONY: formal-credit formal-credit-prove
formal-credit:
	@rm -rf $(CREDIT_PROOF_DIR)/run_bmc $(CREDIT_PROOF_DIR)/run_cover
	@mkdir -p $(CREDIT_PROOF_DIR)
	cd $(THC_ROOT)/formal/credit && sby -f -j 2 --prefix $(CREDIT_PROOF_DIR)/run credit.sby bmc cover
	@grep -q "^PASS" $(CREDIT_PROOF_DIR)/run_bmc/status || { echo "FAIL formal-credit: bmc"; exit 1; }
	@grep -q "^PASS" $(CREDIT_PROOF_DIR)/run_cover/status || { echo "FAIL formal-credit: cover"; exit 1; }
	@echo "PASS formal-credit (bounded, depth 8)"

formal-credit-prove:
	@rm -rf $(CREDIT_PROOF_DIR)/run_prove
	@mkdir -p $(CREDIT_PROOF_DIR)
	cd $(THC_ROOT)/formal/credit && sby -f --prefix $(CREDIT_PROOF_DIR)/run credit.sby prove
	@grep -q "^PASS" $(CREDIT_PROOF_DIR)/run_prove/status || { echo "FAIL formal-credit-prove"; exit 1; }
	@echo "PASS formal-credit-prove"
