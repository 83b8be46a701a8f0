# =============================================================================
# dv/pack/bench.mk : pack and unpack unit bench
# =============================================================================

TESTS   += test-pack
BENCHES += test-pack

PACK_SEEDS         ?= 1 2 3
PACK_REDUCED_SEEDS ?= 4
PACK_LOGS          := $(THC_ROOT)/build/test/pack

export THC_ROOT

PACK_RC = $(foreach seed,$(PACK_SEEDS),$(PACK_LOGS)/seed$(seed).rc) \
          $(foreach seed,$(PACK_REDUCED_SEEDS),$(PACK_LOGS)/reduced$(seed).rc)

$(PACK_LOGS)/seed%.rc: FORCE
	$(call sim_run,$(PACK_LOGS)/seed$*.log,$(THC_ROOT),$(SIM) -f $(THC_ROOT)/dv/pack/tb_pack.f \
	  $(SIM_TOP) tb_pack $(SIM_SEED) $*)

$(PACK_LOGS)/reduced%.rc: FORCE
	$(call sim_run,$(PACK_LOGS)/reduced$*.log,$(THC_ROOT),$(SIM) $(SIM_DEF)THC_REDUCED \
	  -f $(THC_ROOT)/dv/pack/tb_pack.f $(SIM_TOP) tb_pack $(SIM_SEED) $*)

check-test-pack: $(PACK_RC)
	@status=0; \
	for name in $(addprefix seed,$(PACK_SEEDS)) $(addprefix reduced,$(PACK_REDUCED_SEEDS)); do \
	  log=$(PACK_LOGS)/$$name.log; \
	  rc=$$(cut -d' ' -f1 $(PACK_LOGS)/$$name.rc 2>/dev/null); \
	  if [ "$$rc" != 0 ] || ! grep -q '^PASS pack$$' $$log; then \
	    echo "FAIL test-pack: $$name, see $$log"; status=1; \
	  else \
	    grep -E '^(occupancy|delivery)' $$log | sed "s/^/$$name /"; \
	  fi; \
	done; \
	$(call bench_close,test-pack,$(PACK_RC))
