# =============================================================================
# dv/outtrk/bench.mk : fab_port and out_trk unit bench
# =============================================================================

TESTS += test-outtrk

OUTTRK_SEEDS ?= 1 2 3
OUTTRK_LOGS  := $(BUILD)/test/outtrk

# Every seed runs the reduced and the full tracker size.
.PHONY: test-outtrk
test-outtrk:
	@mkdir -p $(OUTTRK_LOGS)
	@status=0; \
	for seed in $(OUTTRK_SEEDS); do \
	  for size in reduced full; do \
	    log=$(OUTTRK_LOGS)/$$size.$$seed.log; \
	    define=$$([ $$size = reduced ] && echo $(SIM_DEF)THC_REDUCED || true); \
	    $(SIM) -f $(THC_ROOT)/dv/outtrk/tb_outtrk.f $(SIM_TOP) tb_outtrk $(SIM_SEED) $$seed \
	      $$define > $$log 2>&1 && grep -q '^PASS outtrk$$' $$log \
	      || { echo "seed $$seed, $$size: failed, see $$log"; status=1; }; \
	  done; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS test-outtrk"; else echo "FAIL test-outtrk: see $(OUTTRK_LOGS)"; fi; \
	exit $$status
