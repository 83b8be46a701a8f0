# =============================================================================
# dv/lane/bench.mk : lane unit benches
# =============================================================================

TESTS += test-lane

LANE_SEEDS  ?= 1 2 3
LANE_LOGS   := $(THC_ROOT)/build/test/lane
LANE_BENCHS := tb_lane:test-lane tb_lane_pair:test-lane-pair

.PHONY: test-lane
test-lane:
	@mkdir -p $(LANE_LOGS)
	@for bench in $(LANE_BENCHS); do \
	  top=$${bench%%:*}; name=$${bench#*:}; \
	  for seed in $(LANE_SEEDS); do \
	    log=$(LANE_LOGS)/$$top.seed$$seed.log; \
	    $(SIM) -f $(THC_ROOT)/dv/lane/$$top.f $(SIM_TOP) $$top $(SIM_SEED) $$seed > $$log 2>&1; \
	    status=$$?; \
	    if [ $$status -ne 0 ] || ! grep -q "^PASS $$name\$$" $$log; then \
	      echo "FAIL test-lane: $$top seed $$seed, see $$log"; \
	      exit 1; \
	    fi; \
	  done; \
	done; \
	echo "PASS test-lane"

# -----------------------------------------------------------------------------
# Single-lane sweep: every code lane, each fault kind, at 1% and every flit
# -----------------------------------------------------------------------------

# A flip-ones lane on every flit leaves no clean copy to compare, so that case
# is left to training and runs on the link bench (ones100).
LANE_SWEEPS ?= ones:1 trans:1 trans:100
LANE_SWEEP_SEED ?= 1

.PHONY: test-lane-sweep
test-lane-sweep:
	@mkdir -p $(LANE_LOGS)
	@status=0; \
	for sweep in $(LANE_SWEEPS); do \
	  log=$(LANE_LOGS)/sweep.$$(echo $$sweep | tr : _).log; \
	  $(SIM) -f $(THC_ROOT)/dv/lane/tb_lane_pair.f $(SIM_TOP) tb_lane_pair $(SIM_SEED) $(LANE_SWEEP_SEED) \
	    +sweep=$$sweep > $$log 2>&1; \
	  rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q "^PASS test-lane-sweep$$" $$log; then \
	    echo "PASS sweep $$sweep ($$(grep -c ': spared after' $$log) lanes)"; \
	  else \
	    echo "FAIL sweep $$sweep, see $$log"; status=1; \
	  fi; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS test-lane-sweep"; else echo "FAIL test-lane-sweep"; fi; \
	exit $$status
