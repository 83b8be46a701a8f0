# =============================================================================
# dv/intrk/bench.mk : in_trk and snp_retry unit bench
# =============================================================================

TESTS   += test-intrk
BENCHES += test-intrk

INTRK_SEEDS         ?= 1 2 3
INTRK_REDUCED_SEEDS ?= 4 5
# both units start from random two-state values before reset
INTRK_RANDOM_SEEDS  ?= 6
INTRK_LOGS          := $(THC_ROOT)/build/test/intrk

export THC_ROOT

INTRK_RC = $(foreach seed,$(INTRK_SEEDS),$(INTRK_LOGS)/seed$(seed).rc) \
           $(foreach seed,$(INTRK_REDUCED_SEEDS),$(INTRK_LOGS)/reduced$(seed).rc) \
           $(foreach seed,$(INTRK_RANDOM_SEEDS),$(INTRK_LOGS)/random$(seed).rc)

$(INTRK_LOGS)/seed%.rc: FORCE
	$(call sim_run,$(INTRK_LOGS)/seed$*.log,$(THC_ROOT),$(SIM) -f $(THC_ROOT)/dv/intrk/tb_intrk.f \
	  $(SIM_TOP) tb_intrk $(SIM_SEED) $*)

$(INTRK_LOGS)/reduced%.rc: FORCE
	$(call sim_run,$(INTRK_LOGS)/reduced$*.log,$(THC_ROOT),$(SIM) $(SIM_DEF)THC_REDUCED \
	  -f $(THC_ROOT)/dv/intrk/tb_intrk.f $(SIM_TOP) tb_intrk $(SIM_SEED) $*)

$(INTRK_LOGS)/random%.rc: FORCE
	$(call sim_run,$(INTRK_LOGS)/random$*.log,$(THC_ROOT),$(SIM) $(SIM_RANDOM_START)$* \
	  $(SIM_RANDOM_MODULE) thc_in_trk $(SIM_RANDOM_MODULE) thc_snp_retry \
	  -f $(THC_ROOT)/dv/intrk/tb_intrk.f $(SIM_TOP) tb_intrk $(SIM_SEED) $*)

check-test-intrk: $(INTRK_RC)
	@status=0; \
	for name in $(addprefix seed,$(INTRK_SEEDS)) $(addprefix reduced,$(INTRK_REDUCED_SEEDS)) \
	  $(addprefix random,$(INTRK_RANDOM_SEEDS)); do \
	  log=$(INTRK_LOGS)/$$name.log; \
	  rc=$$(cut -d' ' -f1 $(INTRK_LOGS)/$$name.rc 2>/dev/null); \
	  if [ "$$rc" != 0 ] || ! grep -q '^PASS intrk$$' $$log; then \
	    echo "FAIL test-intrk: $$name, see $$log"; status=1; \
	  else \
	    grep '^requests' $$log | sed "s/^/$$name /"; \
	  fi; \
	done; \
	$(call bench_close,test-intrk,$(INTRK_RC))
