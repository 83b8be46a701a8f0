# =============================================================================
# dv/route/bench.mk : route and report hold unit benches
# =============================================================================

TESTS   += test-route
BENCHES += test-route

ROUTE_SEEDS ?= 1 2 3
ROUTE_LOGS  := $(BUILD)/test/route

ROUTE_RC = $(foreach seed,$(ROUTE_SEEDS),$(ROUTE_LOGS)/route.$(seed).rc)

$(ROUTE_LOGS)/route.%.rc: FORCE
	$(call sim_run,$(ROUTE_LOGS)/route.$*.log,$(ROUTE_LOGS),$(SIM) -f $(THC_ROOT)/dv/route/tb_route.f \
	  $(SIM_TOP) tb_route $(SIM_SEED) $*)

check-test-route: $(ROUTE_RC)
	@status=0; \
	for seed in $(ROUTE_SEEDS); do \
	  log=$(ROUTE_LOGS)/route.$$seed.log; \
	  rc=$$(cut -d' ' -f1 $(ROUTE_LOGS)/route.$$seed.rc 2>/dev/null); \
	  [ "$$rc" = 0 ] && grep -q '^PASS route$$' $$log && ! grep -q 'assertion' $$log \
	    || { echo "seed $$seed: failed, see $$log"; status=1; }; \
	  log=$(ROUTE_LOGS)/report_hold.$$seed.log; \
	  (cd $(ROUTE_LOGS) && $(SIM) -f $(THC_ROOT)/dv/route/tb_report_hold.f $(SIM_TOP) tb_report_hold \
	    $(SIM_SEED) $$seed) > $$log 2>&1 && grep -q '^PASS report_hold$$' $$log \
	    && ! grep -q 'assertion' $$log \
	    || { echo "seed $$seed: report_hold failed, see $$log"; status=1; }; \
	done; \
	$(call bench_close,test-route,$(ROUTE_RC))
