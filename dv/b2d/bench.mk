# =============================================================================
# dv/b2d/bench.mk : in_trk half merge and b2d channel bench
# =============================================================================

TESTS   += test-b2d
BENCHES += test-b2d

B2D_SEEDS ?= 1 2
B2D_LOGS  := $(BUILD)/test/b2d

B2D_RC = $(foreach seed,$(B2D_SEEDS),$(B2D_LOGS)/seed$(seed).rc)

$(B2D_LOGS)/seed%.rc: FORCE
	$(call sim_run,$(B2D_LOGS)/seed$*.log,$(THC_ROOT),$(SIM) -f $(THC_ROOT)/dv/b2d/tb_b2d.f \
	  $(SIM_TOP) tb_b2d $(SIM_SEED) $*)

check-test-b2d: $(B2D_RC)
	@status=0; \
	for seed in $(B2D_SEEDS); do \
	  log=$(B2D_LOGS)/seed$$seed.log; \
	  rc=$$(cut -d' ' -f1 $(B2D_LOGS)/seed$$seed.rc 2>/dev/null); \
	  if [ "$$rc" != 0 ] || ! grep -q '^PASS b2d$$' $$log; then \
	    echo "FAIL test-b2d: seed $$seed, see $$log"; status=1; \
	  else \
	    grep '^case' $$log | sed "s/^/seed $$seed /"; \
	  fi; \
	done; \
	$(call bench_close,test-b2d,$(B2D_RC))
