# =============================================================================
# dv/lane/bench.mk : lane unit benches
# =============================================================================

TESTS   += test-lane
BENCHES += test-lane test-lane-sweep

LANE_SEEDS  ?= 1 2 3
LANE_LOGS   := $(THC_ROOT)/build/test/lane
LANE_BENCHS := tb_lane:test-lane tb_lane_pair:test-lane-pair

LANE_RC = $(foreach bench,$(LANE_BENCHS),$(foreach seed,$(LANE_SEEDS),\
            $(LANE_LOGS)/$(firstword $(subst :, ,$(bench))).seed$(seed).rc))

$(LANE_LOGS)/%.rc: FORCE
	$(call sim_run,$(LANE_LOGS)/$*.log,$(THC_ROOT),$(SIM) -f $(THC_ROOT)/dv/lane/$(basename $*).f \
	  $(SIM_TOP) $(basename $*) $(SIM_SEED) $(patsubst .seed%,%,$(suffix $*)))

check-test-lane: $(LANE_RC)
	@status=0; \
	for bench in $(LANE_BENCHS); do \
	  top=$${bench%%:*}; name=$${bench#*:}; \
	  for seed in $(LANE_SEEDS); do \
	    log=$(LANE_LOGS)/$$top.seed$$seed.log; \
	    rc=$$(cut -d' ' -f1 $(LANE_LOGS)/$$top.seed$$seed.rc 2>/dev/null); \
	    if [ "$$rc" != 0 ] || ! grep -q "^PASS $$name\$$" $$log; then \
	      echo "FAIL test-lane: $$top seed $$seed, see $$log"; status=1; \
	    fi; \
	  done; \
	done; \
	$(call bench_close,test-lane,$(LANE_RC))

# -----------------------------------------------------------------------------
# Single-lane sweep: every code lane, each fault kind, at 1% and every flit
# -----------------------------------------------------------------------------

# A flip-ones lane on every flit leaves no clean copy to compare, so that case
# is left to training and runs on the link bench (ones100).
LANE_SWEEPS ?= ones:1 trans:1 trans:100
LANE_SWEEP_SEED ?= 1

LANE_SWEEP_RC = $(foreach sweep,$(LANE_SWEEPS),$(LANE_LOGS)/sweep.$(subst :,_,$(sweep)).rc)

$(LANE_LOGS)/sweep.%.rc: FORCE
	$(call sim_run,$(LANE_LOGS)/sweep.$*.log,$(THC_ROOT),$(SIM) -f $(THC_ROOT)/dv/lane/tb_lane_pair.f \
	  $(SIM_TOP) tb_lane_pair $(SIM_SEED) $(LANE_SWEEP_SEED) +sweep=$(subst _,:,$*))

check-test-lane-sweep: $(LANE_SWEEP_RC)
	@status=0; \
	for sweep in $(LANE_SWEEPS); do \
	  log=$(LANE_LOGS)/sweep.$$(echo $$sweep | tr : _).log; \
	  rc=$$(cut -d' ' -f1 $(LANE_LOGS)/sweep.$$(echo $$sweep | tr : _).rc 2>/dev/null); \
	  if [ "$$rc" = 0 ] && grep -q "^PASS test-lane-sweep$$" $$log; then \
	    echo "PASS sweep $$sweep ($$(grep -c ': spared after' $$log) lanes)"; \
	  else \
	    echo "FAIL sweep $$sweep, see $$log"; status=1; \
	  fi; \
	done; \
	$(call bench_close,test-lane-sweep,$(LANE_SWEEP_RC))
