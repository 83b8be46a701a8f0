# =============================================================================
# dv/pack/bench.mk : pack and unpack unit bench
# =============================================================================

TESTS += test-pack

PACK_SEEDS         ?= 1 2 3
PACK_REDUCED_SEEDS ?= 4
PACK_LOGS          := $(THC_ROOT)/build/test/pack

export THC_ROOT

# one run: $(call pack_run,LOG_NAME,SEED,EXTRA_OPTIONS)
define pack_run
log=$(PACK_LOGS)/$(1).log; \
$(SIM) $(3) -f $(THC_ROOT)/dv/pack/tb_pack.f $(SIM_TOP) tb_pack $(SIM_SEED) $(2) > $$log 2>&1; \
status=$$?; \
if [ $$status -ne 0 ] || ! grep -q '^PASS pack$$' $$log; then \
  echo "FAIL test-pack: $(1), see $$log"; \
  exit 1; \
fi; \
grep -E '^(occupancy|delivery)' $$log | sed "s/^/$(1) /"
endef

.PHONY: test-pack
test-pack:
	@mkdir -p $(PACK_LOGS)
	@for seed in $(PACK_SEEDS); do \
	  $(call pack_run,seed$$seed,$$seed,); \
	done; \
	for seed in $(PACK_REDUCED_SEEDS); do \
	  $(call pack_run,reduced$$seed,$$seed,$(SIM_DEF)THC_REDUCED); \
	done; \
	echo "PASS test-pack"
