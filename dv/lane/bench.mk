# =============================================================================
# dv/lane/bench.mk : lane unit bench
# =============================================================================

TESTS += test-lane

LANE_SEEDS ?= 1 2 3
LANE_LOGS  := $(THC_ROOT)/build/test/lane

.PHONY: test-lane
test-lane:
	@mkdir -p $(LANE_LOGS)
	@for seed in $(LANE_SEEDS); do \
	  log=$(LANE_LOGS)/seed$$seed.log; \
	  $(SIM) -f $(THC_ROOT)/dv/lane/tb_lane.f $(SIM_TOP) tb_lane $(SIM_SEED) $$seed > $$log 2>&1; \
	  status=$$?; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS test-lane$$' $$log; then \
	    echo "FAIL test-lane: seed $$seed, see $$log"; \
	    exit 1; \
	  fi; \
	done; \
	echo "PASS test-lane"
