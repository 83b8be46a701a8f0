# =============================================================================
# formal/credit/proof.mk : link credit conservation over pack and unpack
# =============================================================================

# make formal runs these tasks from formal/run/tasks; formal-credit runs them alone.

CREDIT_PROOF_DIR := $(THC_ROOT)/build/credit
CREDIT_DEPTH     := $(shell sed -n 's/^prove: depth //p' $(THC_ROOT)/formal/credit/credit.sby)

# The prove task is k-induction, so only its PASS is a proof, and an unbounded
# one. A failed step, a time-out or an engine error fails the target. The
# narrowed cover tasks show a request's credit and a write line's credit
# making the round trip.
.PHONY: formal-credit formal-credit-cover
formal-credit:
	@rm -rf $(CREDIT_PROOF_DIR)/run_prove
	@mkdir -p $(CREDIT_PROOF_DIR)
	-cd $(THC_ROOT)/formal/credit && sby -f --prefix $(CREDIT_PROOF_DIR)/run credit.sby prove
	@grep -q "^PASS" $(CREDIT_PROOF_DIR)/run_prove/status 2>/dev/null || \
	  { echo "FAIL formal-credit (no proof: $$(cat $(CREDIT_PROOF_DIR)/run_prove/status 2>/dev/null || echo no status))"; exit 1; }
	@echo "PASS formal-credit (unbounded, k-induction of depth $(CREDIT_DEPTH))"

formal-credit-cover:
	@rm -rf $(CREDIT_PROOF_DIR)/run_cover_narrow $(CREDIT_PROOF_DIR)/run_cover_line
	@mkdir -p $(CREDIT_PROOF_DIR)
	-cd $(THC_ROOT)/formal/credit && sby -f --prefix $(CREDIT_PROOF_DIR)/run credit.sby cover_narrow cover_line
	@status=0; \
	for task in cover_narrow cover_line; do \
	  if grep -q "^PASS" $(CREDIT_PROOF_DIR)/run_$$task/status 2>/dev/null; then \
	    echo "PASS formal-credit-cover $$task"; \
	  else \
	    echo "FAIL formal-credit-cover $$task"; status=1; \
	  fi; \
	done; \
	exit $$status
