# =============================================================================
# dv/route/bench.mk : route and report hold unit benches
# =============================================================================

TESTS += test-route

ROUTE_SEEDS ?= 1 2 3
ROUTE_LOGS  := $(BUILD)/test/route

.PHONY: test-route
test-route:
	@mkdir -p $(ROUTE_LOGS)
	@status=0; \
	for seed in $(ROUTE_SEEDS); do \
	  log=$(ROUTE_LOGS)/route.$$seed.log; \
	  (cd $(ROUTE_LOGS) && $(SIM) -f $(THC_ROOT)/dv/route/tb_route.f $(SIM_TOP) tb_route \
	    $(SIM_SEED) $$seed) > $$log 2>&1 && grep -q '^PASS route$$' $$log \
	    && ! grep -q 'assertion' $$log \
	    || { echo "seed $$seed: failed, see $$log"; status=1; }; \
	  log=$(ROUTE_LOGS)/report_hold.$$seed.log; \
	  (cd $(ROUTE_LOGS) && $(SIM) -f $(THC_ROOT)/dv/route/tb_report_hold.f $(SIM_TOP) tb_report_hold \
	    $(SIM_SEED) $$seed) > $$log 2>&1 && grep -q '^PASS report_hold$$' $$log \
	    && ! grep -q 'assertion' $$log \
	    || { echo "seed $$seed: report_hold failed, see $$log"; status=1; }; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS test-route"; else echo "FAIL test-route: see $(ROUTE_LOGS)"; fi; \
	exit $$status
