# =============================================================================
# bench.mk : RAM wrappers in flops and on macro models
# =============================================================================

TESTS += test-ram

RAM_DIR   := $(BUILD)/test/macros
RAM_SEEDS ?= 1 2 3

# Every seed runs in both builds. Each run checks against its own reference,
# and the read data of the two builds must match word for word.
test-ram:
	@rm -rf $(RAM_DIR) && mkdir -p $(RAM_DIR)
	@cd $(RAM_DIR) && status=0 && \
	for seed in $(RAM_SEEDS); do \
	  for build in flops macros; do \
	    define=$$([ $$build = macros ] && echo $(SIM_DEF)THC_ASAP7_MACROS || true); \
	    $(SIM) -f $(THC_ROOT)/dv/macros/thc_ram_tb.f $(SIM_TOP) thc_ram_tb \
	      $(SIM_SEED) $$seed $$define +trace=$$build.$$seed.trace > $$build.$$seed.log 2>&1 \
	      && grep -q '^PASS test-ram' $$build.$$seed.log \
	      || { echo "seed $$seed, $$build: failed, see $(RAM_DIR)/$$build.$$seed.log"; status=1; }; \
	  done; \
	  cmp -s flops.$$seed.trace macros.$$seed.trace \
	    || { echo "seed $$seed: read data differ between the builds"; status=1; }; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS test-ram"; else echo "FAIL test-ram: see $(RAM_DIR)"; fi; \
	exit $$status
