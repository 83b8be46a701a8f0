# =============================================================================
# dv/intrk/bench.mk : in_trk and snp_retry unit bench
# =============================================================================

TESTS += test-intrk

INTRK_SEEDS         ?= 1 2 3
INTRK_REDUCED_SEEDS ?= 4 5
INTRK_LOGS          := $(THC_ROOT)/build/test/intrk

export THC_ROOT

# one run: $(call intrk_run,LOG_NAME,SEED,EXTRA_OPTIONS)
define intrk_run
log=$(INTRK_LOGS)/$(1).log; \
$(SIM) $(3) -f $(THC_ROOT)/dv/intrk/tb_intrk.f $(SIM_TOP) tb_intrk $(SIM_SEED) $(2) > $$log 2>&1; \
status=$$?; \
if [ $$status -ne 0 ] || ! grep -q '^PASS intrk$$' $$log; then \
  echo "FAIL test-intrk: $(1), see $$log"; \
  exit 1; \
fi; \
grep '^requests' $$log | sed "s/^/$(1) /"
endef

.PHONY: test-intrk
test-intrk:
	@mkdir -p $(INTRK_LOGS)
	@for seed in $(INTRK_SEEDS); do \
	  $(call intrk_run,seed$$seed,$$seed,); \
	done; \
	for seed in $(INTRK_REDUCED_SEEDS); do \
	  $(call intrk_run,reduced$$seed,$$seed,$(SIM_DEF)THC_REDUCED); \
	done; \
	echo "PASS test-intrk"
