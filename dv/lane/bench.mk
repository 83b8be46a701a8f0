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
