# =============================================================================
# dv/outtrk/bench.mk : fab_port and out_trk unit bench
# =============================================================================

TESTS   += test-outtrk
BENCHES += test-outtrk

OUTTRK_SEEDS ?= 1 2 3
OUTTRK_LOGS  := $(BUILD)/test/outtrk

# Every seed runs the reduced and the full tracker size.
OUTTRK_RC = $(foreach seed,$(OUTTRK_SEEDS),$(OUTTRK_LOGS)/reduced.$(seed).rc $(OUTTRK_LOGS)/full.$(seed).rc)

$(OUTTRK_LOGS)/reduced.%.rc: FORCE
	$(call sim_run,$(OUTTRK_LOGS)/reduced.$*.log,$(THC_ROOT),$(SIM) -f $(THC_ROOT)/dv/outtrk/tb_outtrk.f \
	  $(SIM_TOP) tb_outtrk $(SIM_SEED) $* $(SIM_DEF)THC_REDUCED)

$(OUTTRK_LOGS)/full.%.rc: FORCE
	$(call sim_run,$(OUTTRK_LOGS)/full.$*.log,$(THC_ROOT),$(SIM) -f $(THC_ROOT)/dv/outtrk/tb_outtrk.f \
	  $(SIM_TOP) tb_outtrk $(SIM_SEED) $*)

check-test-outtrk: $(OUTTRK_RC)
	@status=0; \
	for seed in $(OUTTRK_SEEDS); do \
	  for size in reduced full; do \
	    log=$(OUTTRK_LOGS)/$$size.$$seed.log; \
	    rc=$$(cut -d' ' -f1 $(OUTTRK_LOGS)/$$size.$$seed.rc 2>/dev/null); \
	    [ "$$rc" = 0 ] && grep -q '^PASS outtrk$$' $$log \
	      || { echo "seed $$seed, $$size: failed, see $$log"; status=1; }; \
	  done; \
	done; \
	$(call bench_close,test-outtrk,$(OUTTRK_RC))
