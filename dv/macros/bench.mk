# =============================================================================
# bench.mk : RAM wrappers in flops and on macro models
# =============================================================================

TESTS   += test-ram
BENCHES += test-ram

RAM_DIR   := $(BUILD)/test/macros
RAM_SEEDS ?= 1 2 3

# Every seed runs in both builds. Each run checks against its own reference,
# and the read data of the two builds must match word for word.
RAM_RC = $(foreach seed,$(RAM_SEEDS),$(RAM_DIR)/flops.$(seed).rc $(RAM_DIR)/macros.$(seed).rc)

$(RAM_DIR)/%.rc: FORCE
	$(call sim_run,$(RAM_DIR)/$*.log,$(RAM_DIR),$(SIM) -f $(THC_ROOT)/dv/macros/thc_ram_tb.f \
	  $(SIM_TOP) thc_ram_tb $(SIM_SEED) $(patsubst .%,%,$(suffix $*)) \
	  $(if $(filter macros,$(basename $*)),$(SIM_DEF)THC_ASAP7_MACROS) +trace=$*.trace)

check-test-ram: $(RAM_RC)
	@cd $(RAM_DIR) && status=0 && \
	for seed in $(RAM_SEEDS); do \
	  for build in flops macros; do \
	    rc=$$(cut -d' ' -f1 $$build.$$seed.rc 2>/dev/null); \
	    [ "$$rc" = 0 ] && grep -q '^PASS test-ram' $$build.$$seed.log \
	      || { echo "seed $$seed, $$build: failed, see $(RAM_DIR)/$$build.$$seed.log"; status=1; }; \
	  done; \
	  cmp -s flops.$$seed.trace macros.$$seed.trace \
	    || { echo "seed $$seed: read data differ between the builds"; status=1; }; \
	done; \
	$(call bench_close,test-ram,$(RAM_RC))
