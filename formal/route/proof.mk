# =============================================================================
# proof.mk : route handoff order and hold bounds
# =============================================================================

# make formal runs these tasks from formal/run/tasks; formal-route runs them alone.

ROUTE_PROOF_DIR := $(THC_ROOT)/build/formal/route

.PHONY: formal-route
formal-route:
	@rm -rf $(ROUTE_PROOF_DIR) && mkdir -p $(ROUTE_PROOF_DIR)
	cd $(THC_ROOT)/formal/route && timeout 600 sby -f --prefix $(ROUTE_PROOF_DIR)/run route.sby prove cover
	@test -e $(ROUTE_PROOF_DIR)/run_prove/PASS || { echo "FAIL formal-route: prove"; exit 1; }
	@test -e $(ROUTE_PROOF_DIR)/run_cover/PASS || { echo "FAIL formal-route: cover"; exit 1; }
	@echo "PASS formal-route"
